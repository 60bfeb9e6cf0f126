// Ingest unit

module thy_ingest
  import thy_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            s_axis_tvalid,
    output logic                            s_axis_tready,
    input  logic              [ AXIS_W-1:0] s_axis_tdata,
    input  logic              [TUSER_W-1:0] s_axis_tuser,
    input  logic                            s_axis_tlast,
           thy_cfg_if.dst                   cfg,
           thy_beat_if.src                  beat,
           thy_verdict_if.dst               verdict,
           thy_head_if.src                  head,
           thy_launch_if.mon                launch,
           thy_table_if.owner               tbl,
           thy_count_if.src                 count
);

  logic ready_q;
  logic beat_take;
  logic [CHNUM_W-1:0] beat_channel;
  thy_evcfg_t live_cfg;

  logic show;
  logic show_first;
  logic show_last;
  logic [BEAT_W-1:0] show_beat;
  logic [SLOT_W-1:0] show_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by the bound checker
  logic open_new;
  logic open_handoff;
  logic [SLOT_W-1:0] open_slot;
  logic [QUEUE_EVENTS-1:0] slot_busy;

  logic reject_release;
  logic [SLOT_W-1:0] reject_slot;
  logic launch_release;
  logic [SLOT_W-1:0] launch_slot;
  logic awaiting_launch;
  logic order_push;
  logic order_pop;
  logic order_empty;
  logic order_full;
  logic [LEVEL_W-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold off the stream for one cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // The reset term keeps tready low in the first reset cycle, before the flop has cleared.
  assign s_axis_tready = ready_q && rst_n;
  assign beat_take = s_axis_tvalid && s_axis_tready;
  assign beat_channel = s_axis_tuser[TUSER_W-1-:CHNUM_W];

  assign live_cfg.kcode = cfg.kcode;
  assign live_cfg.e_low = cfg.e_low;
  assign live_cfg.e_high = cfg.e_high;

  // Framing and slots
  thy_ingest_frame u_frame (
      .clk              (clk),
      .rst_n            (rst_n),
      .beat_take        (beat_take),
      .beat_channel     (beat_channel),
      .beat_tlast       (s_axis_tlast),
      .enable           (cfg.enable),
      .load_gate        (cfg.load_gate),
      .reject_release   (reject_release),
      .reject_slot      (reject_slot),
      .launch_release   (launch_release),
      .launch_slot      (launch_slot),
      .show             (show),
      .show_first       (show_first),
      .show_last        (show_last),
      .show_beat        (show_beat),
      .show_slot        (show_slot),
      .open_new         (open_new),
      .open_handoff     (open_handoff),
      .open_slot        (open_slot),
      .slot_busy        (slot_busy),
      .level            (count.level),
      .cnt_accepted     (count.accepted),
      .cnt_drop_full    (count.drop_full),
      .cnt_drop_load    (count.drop_load),
      .cnt_drop_disabled(count.drop_disabled),
      .cnt_err_length   (count.err_length),
      .cnt_err_trunc    (count.err_trunc),
      .cnt_err_order    (count.err_order)
  );

  // Calibration
  thy_ingest_cal u_cal (
      .clk         (clk),
      .rst_n       (rst_n),
      .show        (show),
      .show_first  (show_first),
      .show_last   (show_last),
      .show_beat   (show_beat),
      .show_slot   (show_slot),
      .tdata       (s_axis_tdata),
      .tuser_hit   (s_axis_tuser[LANES-1:0]),
      .live_cfg    (live_cfg),
      .beat_valid  (beat.valid),
      .beat_first  (beat.first),
      .beat_last   (beat.last),
      .beat_index  (beat.beat),
      .beat_slot   (beat.slot),
      .beat_charge (beat.charge),
      .beat_sat    (beat.sat),
      .beat_stamp  (beat.stamp),
      .beat_hit    (beat.hit),
      .beat_cfg    (beat.cfg),
      .channel_mask(head.mask),
      .table_req   (tbl.req),
      .table_we    (tbl.we),
      .table_index (tbl.index),
      .table_wdata (tbl.wdata),
      .table_rdata (tbl.rdata)
  );

  // Queue and head
  thy_ingest_queue u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_valid     (beat.valid),
      .beat_first     (beat.first),
      .beat_last      (beat.last),
      .beat_index     (beat.beat),
      .beat_slot      (beat.slot),
      .beat_charge    (beat.charge),
      .beat_sat       (beat.sat),
      .beat_kcode     (beat.cfg.kcode),
      .verdict_valid  (verdict.valid),
      .verdict_accept (verdict.accept),
      .verdict_slot   (verdict.slot),
      .verdict_energy (verdict.energy),
      .launch_valid   (launch.valid),
      .head_take      (head.take),
      .head_valid     (head.valid),
      .head_charge    (head.charge),
      .head_energy    (head.energy),
      .head_sat_count (head.sat_count),
      .head_kcode     (head.kcode),
      .reject_release (reject_release),
      .reject_slot    (reject_slot),
      .launch_release (launch_release),
      .launch_slot    (launch_slot),
      .awaiting_launch(awaiting_launch),
      .order_push     (order_push),
      .order_pop      (order_pop),
      .order_empty    (order_empty),
      .order_full     (order_full),
      .order_count    (order_count)
  );

endmodule
