// Ingest unit with flat ports

module thy_ingest_flat
  import thy_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          s_axis_tvalid,
    output logic                                          s_axis_tready,
    input  logic       [        AXIS_W-1:0]               s_axis_tdata,
    input  logic       [       TUSER_W-1:0]               s_axis_tuser,
    input  logic                                          s_axis_tlast,
    input  logic                                          cfg_enable,
    input  logic       [       KCODE_W-1:0]               cfg_kcode,
    input  logic       [ENERGY_FIELD_W-1:0]               cfg_e_low,
    input  logic       [ENERGY_FIELD_W-1:0]               cfg_e_high,
    input  logic                                          cfg_load_gate,
    output logic                                          beat_valid,
    output logic                                          beat_first,
    output logic                                          beat_last,
    output logic       [        BEAT_W-1:0]               beat_beat,
    output logic       [        SLOT_W-1:0]               beat_slot,
    output logic       [         LANES-1:0][CHARGE_W-1:0] beat_charge,
    output logic       [         LANES-1:0]               beat_sat,
    output logic       [         LANES-1:0][ STAMP_W-1:0] beat_stamp,
    output logic       [         LANES-1:0]               beat_hit,
    output thy_evcfg_t                                    beat_cfg,
    input  logic                                          verdict_valid,
    input  logic                                          verdict_accept,
    input  logic       [        SLOT_W-1:0]               verdict_slot,
    input  logic       [        ESUM_W-1:0]               verdict_energy,
    output logic                                          head_valid,
    input  logic                                          head_take,
    output logic       [          N_CH-1:0][CHARGE_W-1:0] head_charge,
    output logic       [          N_CH-1:0]               head_mask,
    output logic       [        ESUM_W-1:0]               head_energy,
    output logic       [      SATCNT_W-1:0]               head_sat_count,
    output logic       [       KCODE_W-1:0]               head_kcode,
    input  logic                                          launch_valid,
    input  logic       [        ESUM_W-1:0]               launch_energy,
    input  logic       [      SATCNT_W-1:0]               launch_sat_count,
    input  logic                                          launch_credit_avail,
    input  logic                                          tbl_req,
    input  logic                                          tbl_we,
    input  logic       [     TBL_IDX_W-1:0]               tbl_index,
    input  logic       [              63:0]               tbl_wdata,
    output logic       [              63:0]               tbl_rdata,
    output logic                                          count_accepted,
    output logic                                          count_drop_full,
    output logic       [               1:0]               count_drop_load,
    output logic                                          count_drop_disabled,
    output logic                                          count_err_length,
    output logic       [               1:0]               count_err_trunc,
    output logic                                          count_err_order,
    output logic       [       LEVEL_W-1:0]               count_level
);

  thy_cfg_if cfg ();
  thy_beat_if cal_beat ();
  thy_verdict_if verdict ();
  thy_head_if head ();
  thy_launch_if launch ();
  thy_table_if tbl ();
  thy_count_if count ();

  // Configuration, verdicts and launches in
  assign cfg.enable          = cfg_enable;
  assign cfg.kcode           = cfg_kcode;
  assign cfg.e_low           = cfg_e_low;
  assign cfg.e_high          = cfg_e_high;
  assign cfg.load_gate       = cfg_load_gate;
  assign verdict.valid       = verdict_valid;
  assign verdict.accept      = verdict_accept;
  assign verdict.slot        = verdict_slot;
  assign verdict.energy      = verdict_energy;
  assign head.take           = head_take;
  assign launch.valid        = launch_valid;
  assign launch.energy       = launch_energy;
  assign launch.sat_count    = launch_sat_count;
  assign launch.credit_avail = launch_credit_avail;

  // Table bus in
  assign tbl.req             = tbl_req;
  assign tbl.we              = tbl_we;
  assign tbl.index           = tbl_index;
  assign tbl.wdata           = tbl_wdata;

  thy_ingest u_ingest (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .cfg          (cfg),
      .beat         (cal_beat),
      .verdict      (verdict),
      .head         (head),
      .launch       (launch),
      .tbl          (tbl),
      .count        (count)
  );

  // Beats out
  assign beat_valid          = cal_beat.valid;
  assign beat_first          = cal_beat.first;
  assign beat_last           = cal_beat.last;
  assign beat_beat           = cal_beat.beat;
  assign beat_slot           = cal_beat.slot;
  assign beat_charge         = cal_beat.charge;
  assign beat_sat            = cal_beat.sat;
  assign beat_stamp          = cal_beat.stamp;
  assign beat_hit            = cal_beat.hit;
  assign beat_cfg            = cal_beat.cfg;

  // Queue head, table data and counter strobes out
  assign head_valid          = head.valid;
  assign head_charge         = head.charge;
  assign head_mask           = head.mask;
  assign head_energy         = head.energy;
  assign head_sat_count      = head.sat_count;
  assign head_kcode          = head.kcode;
  assign tbl_rdata           = tbl.rdata;
  assign count_accepted      = count.accepted;
  assign count_drop_full     = count.drop_full;
  assign count_drop_load     = count.drop_load;
  assign count_drop_disabled = count.drop_disabled;
  assign count_err_length    = count.err_length;
  assign count_err_trunc     = count.err_trunc;
  assign count_err_order     = count.err_order;
  assign count_level         = count.level;

endmodule
