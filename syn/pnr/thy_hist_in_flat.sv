// Histogrammer record input with flat ports

module thy_hist_in_flat
  import thy_hist_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        s_axis_tvalid,
    output logic                                        s_axis_tready,
    input  logic    [    AXIS_W-1:0]                    s_axis_tdata,
    input  logic                                        cfg_enable,
    input  logic                                        cfg_active_bank,
    input  logic                                        cfg_hold,
    input  logic                                        cfg_prompt_enable,
    input  logic                                        cfg_delayed_enable,
    output logic                                        record_valid,
    output cause_e                                      record_cause,
    output record_t                                     record_record,
    input  logic                                        credit_reject,
    input  logic                                        credit_pop,
    output logic                                        count_accept,
    output logic                                        count_accept_bank,
    output logic    [REC_TIME_W-1:0]                    count_accept_time,
    output logic                                        count_discard,
    output logic    [     BANKS-1:0][OUTSTANDING_W-1:0] count_in_held
);

  thy_hist_cfg_if cfg ();
  thy_hist_record_if record ();
  thy_hist_credit_if credit ();
  thy_hist_count_if count ();

  // Bank control and credits in
  assign cfg.enable         = cfg_enable;
  assign cfg.active_bank    = cfg_active_bank;
  assign cfg.hold           = cfg_hold;
  assign cfg.prompt_enable  = cfg_prompt_enable;
  assign cfg.delayed_enable = cfg_delayed_enable;
  assign credit.reject      = credit_reject;
  assign credit.pop         = credit_pop;

  thy_hist_in u_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .cfg          (cfg),
      .record       (record),
      .credit       (credit),
      .count        (count)
  );

  // Records and counter strobes out
  assign record_valid      = record.valid;
  assign record_cause      = record.cause;
  assign record_record     = record.record;
  assign count_accept      = count.accept;
  assign count_accept_bank = count.accept_bank;
  assign count_accept_time = count.accept_time;
  assign count_discard     = count.discard;
  assign count_in_held     = count.in_held;

endmodule
