// Coincidence control unit with flat ports

module thy_coin_ctrl_flat
  import thy_coin_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  sync,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [AXIS_OUT_W-1:0] m_axis_tdata,
    output logic                  m_axis_tlast,
    output logic                  cfg_enable,
    output logic [  WINDOW_W-1:0] cfg_window,
    output logic [   DELAY_W-1:0] cfg_delay,
    output policy_e               cfg_policy,
    output logic [   LIMIT_W-1:0] cfg_late_limit,
    output logic [   LIMIT_W-1:0] cfg_lead,
    output logic [  ENERGY_W-1:0] cfg_e_low,
    output logic [  ENERGY_W-1:0] cfg_e_high,
    output logic [    TIME_W-1:0] cfg_now,
    output logic [    TIME_W-1:0] cfg_floor_time,
    output logic                  cfg_reload,
    input  logic [  STREAM_W-1:0] prompt_accept_module_a,
    input  logic [  STREAM_W-1:0] prompt_accept_module_b,
    output logic                  prompt_accept_accept,
    input  logic [  STREAM_W-1:0] delay_accept_module_a,
    input  logic [  STREAM_W-1:0] delay_accept_module_b,
    output logic                  delay_accept_accept,
    input  logic                  prompt_record_valid,
    output logic                  prompt_record_ready,
    input  logic [AXIS_OUT_W-1:0] prompt_record_data,
    input  logic                  delay_record_valid,
    output logic                  delay_record_ready,
    input  logic [AXIS_OUT_W-1:0] delay_record_data,
    input  logic [ N_STREAMS-1:0] count_take,
    input  logic [ N_STREAMS-1:0] count_drop_buffer,
    input  logic [ N_STREAMS-1:0] count_drop_disabled,
    input  logic                  count_verdict_valid,
    input  verdict_e              count_verdict,
    input  logic [  STREAM_W-1:0] count_verdict_stream,
    input  logic                  count_merged,
    input  logic                  count_prompt_close,
    input  logic [  MEMBER_W-1:0] count_prompt_size,
    input  logic [  MEMBER_W-1:0] count_open_members,
    input  logic                  count_prompt_refused,
    input  logic                  count_delayed_close,
    input  logic [  MEMBER_W-1:0] count_delayed_size,
    input  logic                  count_delayed_refused,
    input  logic                  count_in_busy,
    input  logic                  count_store_busy,
    input  logic                  count_merge_busy,
    input  logic                  count_prompt_busy,
    input  logic                  count_delay_busy
);

  thy_coin_cfg_if cfg ();
  thy_coin_accept_if prompt_accept ();
  thy_coin_accept_if delay_accept ();
  thy_coin_record_if prompt_record ();
  thy_coin_record_if delay_record ();
  thy_coin_count_if count ();

  // Lookups and records in
  assign prompt_accept.module_a = prompt_accept_module_a;
  assign prompt_accept.module_b = prompt_accept_module_b;
  assign delay_accept.module_a  = delay_accept_module_a;
  assign delay_accept.module_b  = delay_accept_module_b;
  assign prompt_record.valid    = prompt_record_valid;
  assign prompt_record.data     = prompt_record_data;
  assign delay_record.valid     = delay_record_valid;
  assign delay_record.data      = delay_record_data;

  // Counter strobes and busy flags in
  assign count.take             = count_take;
  assign count.drop_buffer      = count_drop_buffer;
  assign count.drop_disabled    = count_drop_disabled;
  assign count.verdict_valid    = count_verdict_valid;
  assign count.verdict          = count_verdict;
  assign count.verdict_stream   = count_verdict_stream;
  assign count.merged           = count_merged;
  assign count.prompt_close     = count_prompt_close;
  assign count.prompt_size      = count_prompt_size;
  assign count.open_members     = count_open_members;
  assign count.prompt_refused   = count_prompt_refused;
  assign count.delayed_close    = count_delayed_close;
  assign count.delayed_size     = count_delayed_size;
  assign count.delayed_refused  = count_delayed_refused;
  assign count.in_busy          = count_in_busy;
  assign count.store_busy       = count_store_busy;
  assign count.merge_busy       = count_merge_busy;
  assign count.prompt_busy      = count_prompt_busy;
  assign count.delay_busy       = count_delay_busy;

  thy_coin_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .sync         (sync),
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
      .prompt_accept(prompt_accept),
      .delay_accept (delay_accept),
      .prompt_record(prompt_record),
      .delay_record (delay_record),
      .count        (count)
  );

  // Configuration, lookup answers and record space out
  assign cfg_enable             = cfg.enable;
  assign cfg_window             = cfg.window;
  assign cfg_delay              = cfg.delay;
  assign cfg_policy             = cfg.policy;
  assign cfg_late_limit         = cfg.late_limit;
  assign cfg_lead               = cfg.lead;
  assign cfg_e_low              = cfg.e_low;
  assign cfg_e_high             = cfg.e_high;
  assign cfg_now                = cfg.now;
  assign cfg_floor_time         = cfg.floor_time;
  assign cfg_reload             = cfg.reload;
  assign prompt_accept_accept   = prompt_accept.accept;
  assign delay_accept_accept    = delay_accept.accept;
  assign prompt_record_ready    = prompt_record.ready;
  assign delay_record_ready     = delay_record.ready;

endmodule
