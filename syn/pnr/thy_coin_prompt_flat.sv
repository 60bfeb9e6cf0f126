// Coincidence prompt unit with flat ports

module thy_coin_prompt_flat
  import thy_coin_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [  WINDOW_W-1:0] cfg_window,
    input  logic [   DELAY_W-1:0] cfg_delay,
    input  policy_e               cfg_policy,
    input  logic                  merged_valid,
    input  single_t               merged_single,
    input  logic [    TIME_W-1:0] merged_bound,
    output logic                  merged_prompt_ready,
    input  logic                  merged_delay_ready,
    output logic                  opener_valid,
    output single_t               opener_single,
    output logic [  STREAM_W-1:0] accept_module_a,
    output logic [  STREAM_W-1:0] accept_module_b,
    input  logic                  accept_accept,
    output logic                  record_valid,
    input  logic                  record_ready,
    output logic [AXIS_OUT_W-1:0] record_data,
    output logic                  count_prompt_close,
    output logic [  MEMBER_W-1:0] count_prompt_size,
    output logic [  MEMBER_W-1:0] count_open_members,
    output logic                  count_prompt_refused,
    output logic                  count_prompt_busy
);

  thy_coin_cfg_if cfg ();
  thy_coin_merged_if merged ();
  thy_coin_opener_if opener ();
  thy_coin_accept_if prompt_accept ();
  thy_coin_record_if record ();
  thy_coin_count_if count ();

  // Configuration, merged singles, acceptance and record space in
  assign cfg.window           = cfg_window;
  assign cfg.delay            = cfg_delay;
  assign cfg.policy           = cfg_policy;
  assign merged.valid         = merged_valid;
  assign merged.single        = merged_single;
  assign merged.bound         = merged_bound;
  assign merged.delay_ready   = merged_delay_ready;
  assign prompt_accept.accept = accept_accept;
  assign record.ready         = record_ready;

  thy_coin_prompt u_prompt (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .merged(merged),
      .opener(opener),
      .accept(prompt_accept),
      .record(record),
      .count (count)
  );

  // Readiness, openers, lookups, records and counter strobes out
  assign merged_prompt_ready  = merged.prompt_ready;
  assign opener_valid         = opener.valid;
  assign opener_single        = opener.single;
  assign accept_module_a      = prompt_accept.module_a;
  assign accept_module_b      = prompt_accept.module_b;
  assign record_valid         = record.valid;
  assign record_data          = record.data;
  assign count_prompt_close   = count.prompt_close;
  assign count_prompt_size    = count.prompt_size;
  assign count_open_members   = count.open_members;
  assign count_prompt_refused = count.prompt_refused;
  assign count_prompt_busy    = count.prompt_busy;

endmodule
