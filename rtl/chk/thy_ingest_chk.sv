// Ingest checker

module thy_ingest_chk
  import thy_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    s_axis_tready,
    input logic                                    show,
    input logic [        SLOT_W-1:0]               show_slot,
    input logic                                    open_new,
    input logic                                    open_handoff,
    input logic [        SLOT_W-1:0]               open_slot,
    input logic [  QUEUE_EVENTS-1:0]               slot_busy,
    input logic                                    beat_valid,
    input logic                                    beat_first,
    input logic                                    beat_last,
    input logic [        SLOT_W-1:0]               beat_slot,
    input logic                                    verdict_valid,
    input logic                                    verdict_accept,
    input logic [        SLOT_W-1:0]               verdict_slot,
    input logic                                    head_valid,
    input logic                                    head_take,
    input logic [          N_CH-1:0][CHARGE_W-1:0] head_charge,
    input logic [          N_CH-1:0]               head_mask,
    input logic [        ESUM_W-1:0]               head_energy,
    input logic [      SATCNT_W-1:0]               head_sat_count,
    input logic [       KCODE_W-1:0]               head_kcode,
    input logic                                    launch_valid,
    input logic                                    launch_release,
    input logic                                    reject_release,
    input logic                                    awaiting_launch,
    input logic                                    order_push,
    input logic                                    order_pop,
    input logic                                    order_empty,
    input logic                                    order_full,
    input logic [       LEVEL_W-1:0]               order_count,
    input logic                                    cnt_accepted,
    input logic                                    cnt_drop_full,
    input logic [COUNTER_STEP_W-1:0]               cnt_drop_load,
    input logic                                    cnt_drop_disabled,
    input logic                                    cnt_err_length,
    input logic [COUNTER_STEP_W-1:0]               cnt_err_trunc,
    input logic                                    cnt_err_order,
    input logic [       LEVEL_W-1:0]               level,
    input logic                                    table_req,
    input logic                                    table_we
);

  logic [31:0] balance_q;
  logic [31:0] outcomes;
  logic [LEVEL_W-1:0] busy_count;
  logic [LAT_CAL-1:0][SLOT_W-1:0] slot_delay_q;
  logic [N_CH*(CHARGE_W+1)+ESUM_W+SATCNT_W+KCODE_W-1:0] head_word;
  logic [N_CH*(CHARGE_W+1)+ESUM_W+SATCNT_W+KCODE_W-1:0] head_word_q;

  // Count busy slots independently
  always_comb begin
    busy_count = '0;
    for (int slot = 0; slot < QUEUE_EVENTS; slot++) begin
      busy_count = busy_count + LEVEL_W'(slot_busy[slot]);
    end
  end

  // Delay the beat slot by the calibration latency
  always_ff @(posedge clk) begin
    slot_delay_q <= {slot_delay_q[LAT_CAL-2:0], show_slot};
  end

  // Keep the previous head for the stability check
  assign head_word = {head_charge, head_mask, head_energy, head_sat_count, head_kcode};

  always_ff @(posedge clk) begin
    head_word_q <= head_word;
  end

  // Track frames accepted but not yet resolved
  assign outcomes = 32'(cnt_drop_full) + 32'(cnt_drop_load) + 32'(cnt_drop_disabled) +
      32'(cnt_err_length) + 32'(cnt_err_trunc) + 32'(cnt_err_order) + 32'(reject_release) +
      32'(launch_release);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      balance_q <= '0;
    end else begin
      balance_q <= balance_q + 32'(cnt_accepted) - outcomes;
    end
  end

  // Reset behaviour of the stream
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);
  a_ready_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !s_axis_tready);
  a_ready_running :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> s_axis_tready);

  // Slot claims
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_new && !open_handoff |-> !slot_busy[open_slot]);
  a_handoff_busy :
  assert property (@(posedge clk) disable iff (!rst_n) open_handoff |-> slot_busy[open_slot]);
  a_claim_slot :
  assert property (@(posedge clk) disable iff (!rst_n) open_new |=> slot_busy[$past(open_slot)]);

  // Slot count consistency
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) level == busy_count);
  a_order_within_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      LEVEL_W'(order_count) + LEVEL_W'(awaiting_launch) <= level);
  a_verdict_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> slot_busy[verdict_slot]);

  // Every frame gets exactly one outcome
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) balance_q == 32'(level));

  // Calibration latency
  a_cal_latency :
  assert property (@(posedge clk) disable iff (!rst_n) show |-> ##(LAT_CAL) beat_valid);
  a_cal_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_slot == slot_delay_q[LAT_CAL-1]);
  a_cal_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> $past(show, LAT_CAL));
  a_first_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (beat_first || beat_last) |-> beat_valid);

  // Order FIFO
  a_push_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_push == (verdict_valid && verdict_accept));
  a_release_on_reject :
  assert property (@(posedge clk) disable iff (!rst_n)
      reject_release == (verdict_valid && !verdict_accept));
  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> !order_full);
  a_order_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) order_pop |-> !order_empty);

  // Head handshake
  a_take_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_take |-> head_valid);
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !head_take |=> head_valid && (head_word == head_word_q));
  a_head_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_push && order_empty && !head_valid |=> !head_valid ##1 head_valid);
  a_head_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_take && (order_count > LEVEL_W'(1) || order_push) |=> !head_valid ##1 head_valid);
  a_head_gap :
  assert property (@(posedge clk) disable iff (!rst_n) head_take |=> !head_valid);

  // Launch follows a take
  a_launch_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) launch_valid |-> awaiting_launch);
  a_one_awaiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_take |-> !awaiting_launch || launch_valid);

  // Table bus and beat lookup never share the channel table
  a_chan_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(table_req && table_we && show));

endmodule

bind thy_ingest thy_ingest_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_tready    (s_axis_tready),
    .show             (show),
    .show_slot        (show_slot),
    .open_new         (open_new),
    .open_handoff     (open_handoff),
    .open_slot        (open_slot),
    .slot_busy        (slot_busy),
    .beat_valid       (beat.valid),
    .beat_first       (beat.first),
    .beat_last        (beat.last),
    .beat_slot        (beat.slot),
    .verdict_valid    (verdict.valid),
    .verdict_accept   (verdict.accept),
    .verdict_slot     (verdict.slot),
    .head_valid       (head.valid),
    .head_take        (head.take),
    .head_charge      (head.charge),
    .head_mask        (head.mask),
    .head_energy      (head.energy),
    .head_sat_count   (head.sat_count),
    .head_kcode       (head.kcode),
    .launch_valid     (launch.valid),
    .launch_release   (launch_release),
    .reject_release   (reject_release),
    .awaiting_launch  (awaiting_launch),
    .order_push       (order_push),
    .order_pop        (order_pop),
    .order_empty      (order_empty),
    .order_full       (order_full),
    .order_count      (order_count),
    .cnt_accepted     (count.accepted),
    .cnt_drop_full    (count.drop_full),
    .cnt_drop_load    (count.drop_load),
    .cnt_drop_disabled(count.drop_disabled),
    .cnt_err_length   (count.err_length),
    .cnt_err_trunc    (count.err_trunc),
    .cnt_err_order    (count.err_order),
    .level            (count.level),
    .table_req        (tbl.req),
    .table_we         (tbl.we)
);
