// Event time unit with flat ports

module thy_time_flat
  import thy_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     beat_valid,
    input  logic                                     beat_first,
    input  logic                                     beat_last,
    input  logic       [   BEAT_W-1:0]               beat_beat,
    input  logic       [   SLOT_W-1:0]               beat_slot,
    input  logic       [    LANES-1:0][CHARGE_W-1:0] beat_charge,
    input  logic       [    LANES-1:0]               beat_sat,
    input  logic       [    LANES-1:0][ STAMP_W-1:0] beat_stamp,
    input  logic       [    LANES-1:0]               beat_hit,
    input  thy_evcfg_t                               beat_cfg,
    input  logic                                     verdict_valid,
    input  logic                                     verdict_accept,
    input  logic       [   SLOT_W-1:0]               verdict_slot,
    input  logic       [   ESUM_W-1:0]               verdict_energy,
    input  logic                                     decision_valid,
    input  logic                                     decision_recenter,
    input  logic       [   GRID_W-1:0]               decision_origin_x,
    input  logic       [   GRID_W-1:0]               decision_origin_y,
    input  logic       [    IDX_W-1:0]               decision_nearest,
    output logic                                     time_valid,
    output logic       [  STAMP_W-1:0]               time_value,
    output logic                                     time_value_valid,
    input  logic                                     tbl_chan_req,
    input  logic                                     tbl_chan_we,
    input  logic       [TBL_IDX_W-1:0]               tbl_chan_index,
    input  logic       [         63:0]               tbl_chan_wdata,
    output logic       [         63:0]               tbl_chan_rdata,
    input  logic                                     tbl_offset_req,
    input  logic                                     tbl_offset_we,
    input  logic       [TBL_IDX_W-1:0]               tbl_offset_index,
    input  logic       [         63:0]               tbl_offset_wdata,
    output logic       [         63:0]               tbl_offset_rdata
);

  thy_beat_if cal_beat ();
  thy_verdict_if verdict ();
  thy_decision_if decision ();
  thy_time_if time_out ();
  thy_table_if tbl_chan ();
  thy_table_if tbl_offset ();

  // Beats, verdicts and decisions in
  assign cal_beat.valid    = beat_valid;
  assign cal_beat.first    = beat_first;
  assign cal_beat.last     = beat_last;
  assign cal_beat.beat     = beat_beat;
  assign cal_beat.slot     = beat_slot;
  assign cal_beat.charge   = beat_charge;
  assign cal_beat.sat      = beat_sat;
  assign cal_beat.stamp    = beat_stamp;
  assign cal_beat.hit      = beat_hit;
  assign cal_beat.cfg      = beat_cfg;
  assign verdict.valid     = verdict_valid;
  assign verdict.accept    = verdict_accept;
  assign verdict.slot      = verdict_slot;
  assign verdict.energy    = verdict_energy;
  assign decision.valid    = decision_valid;
  assign decision.recenter = decision_recenter;
  assign decision.origin_x = decision_origin_x;
  assign decision.origin_y = decision_origin_y;
  assign decision.nearest  = decision_nearest;

  // Table buses in
  assign tbl_chan.req      = tbl_chan_req;
  assign tbl_chan.we       = tbl_chan_we;
  assign tbl_chan.index    = tbl_chan_index;
  assign tbl_chan.wdata    = tbl_chan_wdata;
  assign tbl_offset.req    = tbl_offset_req;
  assign tbl_offset.we     = tbl_offset_we;
  assign tbl_offset.index  = tbl_offset_index;
  assign tbl_offset.wdata  = tbl_offset_wdata;

  thy_time u_time (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat      (cal_beat),
      .verdict   (verdict),
      .decision  (decision),
      .time_out  (time_out),
      .tbl_chan  (tbl_chan),
      .tbl_offset(tbl_offset)
  );

  // Time and table data out
  assign time_valid       = time_out.valid;
  assign time_value       = time_out.time_value;
  assign time_value_valid = time_out.time_valid;
  assign tbl_chan_rdata   = tbl_chan.rdata;
  assign tbl_offset_rdata = tbl_offset.rdata;

endmodule
