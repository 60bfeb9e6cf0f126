// Coincidence delayed unit with flat ports

module thy_coin_delay_flat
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
    input  logic                  merged_prompt_ready,
    output logic                  merged_delay_ready,
    input  logic                  opener_valid,
    input  single_t               opener_single,
    output logic [  STREAM_W-1:0] accept_module_a,
    output logic [  STREAM_W-1:0] accept_module_b,
    input  logic                  accept_accept,
    output logic                  record_valid,
    input  logic                  record_ready,
    output logic [AXIS_OUT_W-1:0] record_data,
    output logic                  count_delayed_close,
    output logic [  MEMBER_W-1:0] count_delayed_size,
    output logic                  count_delayed_refused,
    output logic                  count_delay_busy
);

  thy_coin_cfg_if cfg ();
  thy_coin_merged_if merged ();
  thy_coin_opener_if opener ();
  thy_coin_accept_if delay_accept ();
  thy_coin_record_if record ();
  thy_coin_count_if count ();

  // Configuration, merged singles, openers, acceptance and record space in
  assign cfg.window          = cfg_window;
  assign cfg.delay           = cfg_delay;
  assign cfg.policy          = cfg_policy;
  assign merged.valid        = merged_valid;
  assign merged.single       = merged_single;
  assign merged.bound        = merged_bound;
  assign merged.prompt_ready = merged_prompt_ready;
  assign opener.valid        = opener_valid;
  assign opener.single       = opener_single;
  assign delay_accept.accept = accept_accept;
  assign record.ready        = record_ready;

  thy_coin_delay u_delay (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .merged(merged),
      .opener(opener),
      .accept(delay_accept),
      .record(record),
      .count (count)
  );

  // Readiness, lookups, records and counter strobes out
  assign merged_delay_ready    = merged.delay_ready;
  assign accept_module_a       = delay_accept.module_a;
  assign accept_module_b       = delay_accept.module_b;
  assign record_valid          = record.valid;
  assign record_data           = record.data;
  assign count_delayed_close   = count.delayed_close;
  assign count_delayed_size    = count.delayed_size;
  assign count_delayed_refused = count.delayed_refused;
  assign count_delay_busy      = count.delay_busy;

endmodule
