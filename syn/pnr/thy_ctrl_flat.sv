// Control unit with flat ports

module thy_ctrl_flat
  import thy_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [    APB_ADDR_W-1:0] paddr,
    input  logic [              31:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic [              31:0] prdata,
    output logic                      pready,
    output logic                      pslverr,
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,
    output logic [        AXIS_W-1:0] m_axis_tdata,
    output logic                      m_axis_tlast,
    output logic                      cfg_enable,
    output logic [       KCODE_W-1:0] cfg_kcode,
    output logic [ENERGY_FIELD_W-1:0] cfg_e_low,
    output logic [ENERGY_FIELD_W-1:0] cfg_e_high,
    output logic                      cfg_load_gate,
    input  logic                      count_accepted,
    input  logic                      count_drop_full,
    input  logic [               1:0] count_drop_load,
    input  logic                      count_drop_disabled,
    input  logic                      count_err_length,
    input  logic [               1:0] count_err_trunc,
    input  logic                      count_err_order,
    input  logic [       LEVEL_W-1:0] count_level,
    input  logic                      verdict_valid,
    input  logic                      verdict_accept,
    input  logic [        SLOT_W-1:0] verdict_slot,
    input  logic [        ESUM_W-1:0] verdict_energy,
    input  logic                      launch_valid,
    input  logic [        ESUM_W-1:0] launch_energy,
    input  logic [      SATCNT_W-1:0] launch_sat_count,
    output logic                      launch_credit_avail,
    input  logic                      decision_valid,
    input  logic                      decision_recenter,
    input  logic [        GRID_W-1:0] decision_origin_x,
    input  logic [        GRID_W-1:0] decision_origin_y,
    input  logic [         IDX_W-1:0] decision_nearest,
    input  logic                      result_valid,
    input  logic [         POS_W-1:0] result_pos_x,
    input  logic [         POS_W-1:0] result_pos_y,
    input  logic [    DOI_MEAN_W-1:0] result_doi,
    input  logic [        DIST_W-1:0] result_quality,
    input  logic [         IDX_W-1:0] result_nearest,
    input  logic                      result_recentered,
    input  logic                      time_valid,
    input  logic [       STAMP_W-1:0] time_value,
    input  logic                      time_value_valid,
    output logic                      load_ready,
    input  logic                      load_port_busy
);

  thy_cfg_if cfg ();
  thy_count_if count ();
  thy_verdict_if verdict ();
  thy_launch_if launch ();
  thy_decision_if decision ();
  thy_result_if result ();
  thy_time_if time_in ();
  thy_load_if load ();

  // Counter strobes and verdicts in
  assign count.accepted      = count_accepted;
  assign count.drop_full     = count_drop_full;
  assign count.drop_load     = count_drop_load;
  assign count.drop_disabled = count_drop_disabled;
  assign count.err_length    = count_err_length;
  assign count.err_trunc     = count_err_trunc;
  assign count.err_order     = count_err_order;
  assign count.level         = count_level;
  assign verdict.valid       = verdict_valid;
  assign verdict.accept      = verdict_accept;
  assign verdict.slot        = verdict_slot;
  assign verdict.energy      = verdict_energy;

  // Launch and decision in
  assign launch.valid        = launch_valid;
  assign launch.energy       = launch_energy;
  assign launch.sat_count    = launch_sat_count;
  assign decision.valid      = decision_valid;
  assign decision.recenter   = decision_recenter;
  assign decision.origin_x   = decision_origin_x;
  assign decision.origin_y   = decision_origin_y;
  assign decision.nearest    = decision_nearest;

  // Tie off the monitor tap, which only the testbench reads
  assign result.valid        = result_valid;
  assign result.pos_x        = result_pos_x;
  assign result.pos_y        = result_pos_y;
  assign result.doi          = result_doi;
  assign result.quality      = result_quality;
  assign result.nearest      = result_nearest;
  assign result.recentered   = result_recentered;
  assign result.kcode        = '0;
  assign result.entry_valid  = '0;
  assign result.entry_dist   = '0;
  assign result.entry_index  = '0;

  // Time and load port in
  assign time_in.valid       = time_valid;
  assign time_in.time_value  = time_value;
  assign time_in.time_valid  = time_value_valid;
  assign load.port_busy      = load_port_busy;

  thy_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .cfg          (cfg),
      .count        (count),
      .verdict      (verdict),
      .launch       (launch),
      .decision     (decision),
      .result       (result),
      .time_in      (time_in),
      .load         (load)
  );

  // Configuration, credit and load handshake out
  assign cfg_enable          = cfg.enable;
  assign cfg_kcode           = cfg.kcode;
  assign cfg_e_low           = cfg.e_low;
  assign cfg_e_high          = cfg.e_high;
  assign cfg_load_gate       = cfg.load_gate;
  assign launch_credit_avail = launch.credit_avail;
  assign load_ready          = load.load_ready;

endmodule
