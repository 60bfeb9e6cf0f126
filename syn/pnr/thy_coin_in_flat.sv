// Coincidence port unit with flat ports

module thy_coin_in_flat
  import thy_coin_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [          N_STREAMS-1:0] s_axis_tvalid,
    output logic [          N_STREAMS-1:0] s_axis_tready,
    input  logic [AXIS_IN_W*N_STREAMS-1:0] s_axis_tdata,
    input  logic                           cfg_enable,
    input  logic [            LIMIT_W-1:0] cfg_late_limit,
    input  logic [            LIMIT_W-1:0] cfg_lead,
    input  logic [           ENERGY_W-1:0] cfg_e_low,
    input  logic [           ENERGY_W-1:0] cfg_e_high,
    input  logic [             TIME_W-1:0] cfg_now,
    input  logic [             TIME_W-1:0] cfg_floor_time,
    input  logic                           cfg_reload,
    output logic                           store_valid,
    output single_t                        store_single,
    input  logic [          N_STREAMS-1:0] store_full,
    output logic [          N_STREAMS-1:0] count_take,
    output logic [          N_STREAMS-1:0] count_drop_buffer,
    output logic [          N_STREAMS-1:0] count_drop_disabled,
    output logic                           count_verdict_valid,
    output verdict_e                       count_verdict,
    output logic [           STREAM_W-1:0] count_verdict_stream,
    output logic                           count_in_busy
);

  thy_coin_cfg_if cfg ();
  thy_coin_store_if store ();
  thy_coin_count_if count ();

  // Configuration and region space in
  assign cfg.enable     = cfg_enable;
  assign cfg.late_limit = cfg_late_limit;
  assign cfg.lead       = cfg_lead;
  assign cfg.e_low      = cfg_e_low;
  assign cfg.e_high     = cfg_e_high;
  assign cfg.now        = cfg_now;
  assign cfg.floor_time = cfg_floor_time;
  assign cfg.reload     = cfg_reload;
  assign store.full     = store_full;

  thy_coin_in u_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .cfg          (cfg),
      .store        (store),
      .count        (count)
  );

  // Checked singles and counter strobes out
  assign store_valid          = store.valid;
  assign store_single         = store.single;
  assign count_take           = count.take;
  assign count_drop_buffer    = count.drop_buffer;
  assign count_drop_disabled  = count.drop_disabled;
  assign count_verdict_valid  = count.verdict_valid;
  assign count_verdict        = count.verdict;
  assign count_verdict_stream = count.verdict_stream;
  assign count_in_busy        = count.in_busy;

endmodule
