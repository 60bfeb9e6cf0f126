// Ingest slot accounting proof

module thy_ingest_frame_prop
  import thy_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               beat_take,
    input logic [CHNUM_W-1:0] beat_channel,
    input logic               beat_tlast,
    input logic               enable,
    input logic               load_gate,
    input logic               reject_request,
    input logic [ SLOT_W-1:0] reject_slot,
    input logic               launch_request,
    input logic [ SLOT_W-1:0] launch_slot
);

  localparam int unsigned BALANCE_W = LEVEL_W + 2;

  // Yosys cannot name an enum member across the hierarchy, so the open state
  // code is repeated here and must follow thy_ingest_frame
  localparam logic [1:0] FRAME_OPEN = 2'd1;

  logic                    reject_release;
  logic                    launch_release;
  logic                    open_new;
  logic                    open_handoff;
  logic [      SLOT_W-1:0] open_slot;
  logic [QUEUE_EVENTS-1:0] slot_busy;
  logic [     LEVEL_W-1:0] level;
  logic                    cnt_accepted;
  logic                    cnt_drop_full;
  logic [             1:0] cnt_drop_load;
  logic                    cnt_drop_disabled;
  logic                    cnt_err_length;
  logic [             1:0] cnt_err_trunc;
  logic                    cnt_err_order;

  // Look inside for the open frame
  logic                    frame_open;
  logic [      SLOT_W-1:0] frame_slot;
  logic [      BEAT_W-1:0] frame_beat;

  assign frame_open = (u_dut.state_q == FRAME_OPEN);
  assign frame_slot = u_dut.slot_q;
  assign frame_beat = u_dut.beat_q;

  // Release only a completed frame, and each slot once
  assign reject_release = reject_request && slot_busy[reject_slot] &&
      !(frame_open && reject_slot == frame_slot);
  assign launch_release = launch_request && slot_busy[launch_slot] &&
      !(frame_open && launch_slot == frame_slot) &&
      !(reject_release && launch_slot == reject_slot);

  thy_ingest_frame u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .beat_take        (beat_take),
      .beat_channel     (beat_channel),
      .beat_tlast       (beat_tlast),
      .enable           (enable),
      .load_gate        (load_gate),
      .reject_release   (reject_release),
      .reject_slot      (reject_slot),
      .launch_release   (launch_release),
      .launch_slot      (launch_slot),
      .show             (),
      .show_first       (),
      .show_last        (),
      .show_beat        (),
      .show_slot        (),
      .open_new         (open_new),
      .open_handoff     (open_handoff),
      .open_slot        (open_slot),
      .slot_busy        (slot_busy),
      .level            (level),
      .cnt_accepted     (cnt_accepted),
      .cnt_drop_full    (cnt_drop_full),
      .cnt_drop_load    (cnt_drop_load),
      .cnt_drop_disabled(cnt_drop_disabled),
      .cnt_err_length   (cnt_err_length),
      .cnt_err_trunc    (cnt_err_trunc),
      .cnt_err_order    (cnt_err_order)
  );

  // Count the busy slots
  logic [LEVEL_W-1:0] busy_count;

  always_comb begin
    busy_count = '0;
    for (int slot = 0; slot < QUEUE_EVENTS; slot++) begin
      busy_count = busy_count + LEVEL_W'(slot_busy[slot]);
    end
  end

  // Expected truncation and load drops
  logic       first_beat;
  logic       later_beat;
  logic       frame_cut;
  logic       short_first;
  logic       short_later;
  logic [1:0] expected_trunc;
  logic [1:0] expected_load;

  assign first_beat = beat_take && beat_channel == '0;
  assign later_beat = beat_take && beat_channel == CHNUM_W'(frame_beat * LANES) &&
      beat_channel != '0 && frame_open && !load_gate;
  assign frame_cut = first_beat && frame_open && !load_gate;
  assign short_first = first_beat && beat_tlast && (BEATS > 1) && enable && !load_gate &&
      (frame_open || !(&slot_busy));
  assign short_later = later_beat && beat_tlast && frame_beat != BEAT_W'(BEATS - 1);
  assign expected_trunc = 2'(frame_cut) + 2'(short_first) + 2'(short_later);
  assign expected_load = 2'(frame_open && load_gate) + 2'(first_beat && enable && load_gate);

  // Accepted frames less outcomes
  logic [BALANCE_W-1:0] outcomes;
  logic [BALANCE_W-1:0] balance;

  assign outcomes = BALANCE_W'(cnt_drop_full) + BALANCE_W'(cnt_drop_load) +
      BALANCE_W'(cnt_drop_disabled) + BALANCE_W'(cnt_err_length) + BALANCE_W'(cnt_err_trunc) +
      BALANCE_W'(cnt_err_order) + BALANCE_W'(reject_release) + BALANCE_W'(launch_release);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      balance <= '0;
    end else begin
      balance <= balance + BALANCE_W'(cnt_accepted) - outcomes;
    end
  end

`ifdef FORMAL

  logic reset_seen = 1'b0;

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    if (!reset_seen) begin
      assume (!rst_n);
    end
  end

  // Slot bitmap
  always_comb begin
    if (reset_seen && rst_n) begin
      p_level : assert (level == busy_count);
      p_open_holds : assert (!frame_open || slot_busy[frame_slot]);
      p_claim_free : assert (!(open_new && !open_handoff) || !slot_busy[open_slot]);
      p_handoff : assert (!open_handoff || (frame_open && open_slot == frame_slot));
    end
  end

  // Frame outcomes
  always_comb begin
    if (reset_seen && rst_n) begin
      p_balance : assert (balance == BALANCE_W'(level));
      p_trunc_count : assert (cnt_err_trunc == expected_trunc);
      p_load_count : assert (cnt_drop_load == expected_load);
    end
  end

`else

  // Slot bitmap
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) level == busy_count);

  a_open_holds :
  assert property (@(posedge clk) disable iff (!rst_n) frame_open |-> slot_busy[frame_slot]);

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_new && !open_handoff |-> !slot_busy[open_slot]);

  a_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_handoff |-> frame_open && open_slot == frame_slot);

  // Frame outcomes
  a_balance :
  assert property (@(posedge clk) disable iff (!rst_n) balance == BALANCE_W'(level));

  a_trunc_count :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_err_trunc == expected_trunc);

  a_load_count :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_drop_load == expected_load);

  // Reach the interesting cases
  c_handoff :
  cover property (@(posedge clk) disable iff (!rst_n) open_handoff);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_drop_full);

`endif

endmodule
