// Pair unit checker

module thy_coin_pairs_chk
  import thy_coin_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  group_valid,
    input logic                  group_ready,
    input logic [  MEMBER_W-1:0] group_size,
    input logic [   GROUP_W-1:0] group_count,
    input logic                  record_valid,
    input logic                  record_ready,
    input logic [AXIS_OUT_W-1:0] record_data,
    input logic                  refused,
    input logic                  busy
);

  localparam int unsigned SIDE_SPARE_W = REC_SIDE_W - PAYLOAD_W;
  localparam int unsigned LOW_SPARE_LSB = REC_SIZE_LSB + SIZE_W;
  localparam int unsigned LOW_SPARE_W = REC_A_LSB - LOW_SPARE_LSB;
  localparam int unsigned HIGH_SPARE_LSB = REC_B_LSB + REC_SIDE_W;
  localparam int unsigned HIGH_SPARE_W = AXIS_OUT_W - HIGH_SPARE_LSB;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Offered groups
  a_group_count :
  assert property (group_valid |->
      (group_count >= GROUP_W'(2)) && (group_count <= GROUP_W'(MAX_GROUP))
      && (MEMBER_W'(group_count) <= group_size))
  else $error("closed group with a kept count outside 2 to MAX_GROUP or above its size");

  a_group_kept :
  assert property (group_valid && (group_size <= MEMBER_W'(MAX_GROUP)) |->
      MEMBER_W'(group_count) == group_size)
  else $error("closed group of at most MAX_GROUP members does not keep them all");

  // Record handshake
  a_record_stable :
  assert property (record_valid && !record_ready |=> record_valid && $stable(record_data))
  else $error("record dropped or changed while it waits for ready");

  // Record fields
  a_module_order :
  assert property (record_valid |->
      record_data[REC_MODULE_A_LSB+:MODULE_W] <= record_data[REC_MODULE_B_LSB+:MODULE_W])
  else $error("record with MODULE_A above MODULE_B");

  if (N_STREAMS < 2 ** MODULE_W) begin : g_module_range
    a_module_range :
    assert property (record_valid |->
        record_data[REC_MODULE_B_LSB+:MODULE_W] < MODULE_W'(N_STREAMS))
    else $error("record with a module number out of range");
  end

  a_record_size :
  assert property (record_valid |-> record_data[REC_SIZE_LSB+:SIZE_W] >= SIZE_W'(2))
  else $error("record from a group of fewer than two singles");

  a_reserved :
  assert property (record_valid |->
      (record_data[LOW_SPARE_LSB+:LOW_SPARE_W] == '0)
      && (record_data[HIGH_SPARE_LSB+:HIGH_SPARE_W] == '0)
      && (record_data[REC_A_LSB+PAYLOAD_W+:SIDE_SPARE_W] == '0)
      && (record_data[REC_B_LSB+PAYLOAD_W+:SIDE_SPARE_W] == '0))
  else $error("reserved record bits not zero");

  // Activity
  a_busy :
  assert property (record_valid || refused || !group_ready |-> busy)
  else $error("pair unit holds a group or record but is not busy");

endmodule

bind thy_coin_pairs thy_coin_pairs_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .group_valid (group.valid),
    .group_ready (group.ready),
    .group_size  (group.size),
    .group_count (group.count),
    .record_valid(record.valid),
    .record_ready(record.ready),
    .record_data (record.data),
    .refused     (refused),
    .busy        (busy)
);
