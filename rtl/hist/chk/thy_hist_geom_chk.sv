// Geometry unit checker

module thy_hist_geom_chk
  import thy_hist_pkg::*;
#(
    parameter int unsigned LATENCY = 4
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          record_valid,
    input cause_e                                        record_cause,
    input logic                                          record_bank,
    input logic                                          record_kind,
    input logic signed [    DT_W-1:0]                    record_dt,
    input logic        [MODULE_W-1:0]                    module_a,
    input logic        [MODULE_W-1:0]                    module_b,
    input logic        [ MODULES-1:0]                    module_enable,
    input logic                                          point_valid,
    input cause_e                                        point_cause,
    input logic                                          point_bank,
    input logic                                          point_kind,
    input logic signed [    DT_W-1:0]                    point_dt,
    input logic        [   BANKS-1:0][OUTSTANDING_W-1:0] geom_held
);

  // Expected record of every cycle of the unit
  logic                                       expected_valid_q[LATENCY];
  cause_e                                     expected_cause_q[LATENCY];
  logic                                       expected_bank_q [LATENCY];
  logic                                       expected_kind_q [LATENCY];
  logic signed [ DT_W-1:0]                    expected_dt_q   [LATENCY];
  cause_e                                     expected_cause;
  logic        [BANKS-1:0][OUTSTANDING_W-1:0] expected_held;

  // Reject a disabled module unless an earlier cause is set
  always_comb begin
    expected_cause = record_cause;
    if ((record_cause == CAUSE_NONE) && !(module_enable[module_a] && module_enable[module_b])) begin
      expected_cause = CAUSE_MODULE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        expected_valid_q[stage] <= 1'b0;
      end
    end else begin
      expected_valid_q[0] <= record_valid;
      for (int stage = 1; stage < LATENCY; stage++) begin
        expected_valid_q[stage] <= expected_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    expected_cause_q[0] <= expected_cause;
    expected_bank_q[0]  <= record_bank;
    expected_kind_q[0]  <= record_kind;
    expected_dt_q[0]    <= record_dt;
    for (int stage = 1; stage < LATENCY; stage++) begin
      expected_cause_q[stage] <= expected_cause_q[stage-1];
      expected_bank_q[stage]  <= expected_bank_q[stage-1];
      expected_kind_q[stage]  <= expected_kind_q[stage-1];
      expected_dt_q[stage]    <= expected_dt_q[stage-1];
    end
  end

  // Count the records in flight per bank
  always_comb begin
    expected_held = '0;
    for (int stage = 0; stage < LATENCY; stage++) begin
      if (expected_valid_q[stage]) begin
        expected_held[expected_bank_q[stage]] = expected_held[expected_bank_q[stage]] + 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Fixed latency
  a_latency :
  assert property (point_valid == expected_valid_q[LATENCY-1])
  else $error("point valid not exactly LATENCY cycles after its record");

  a_tag :
  assert property (point_valid |->
      (point_bank == expected_bank_q[LATENCY-1]) && (point_kind == expected_kind_q[LATENCY-1])
      && (point_dt == expected_dt_q[LATENCY-1]))
  else $error("bank, kind or DT of a point differs from its record");

  // Causes
  a_cause_kept :
  assert property (point_valid && (expected_cause_q[LATENCY-1] != CAUSE_NONE) |->
      (point_cause != CAUSE_NONE))
  else $error("reject cause cleared in the geometry unit");

  a_cause :
  assert property (point_valid |-> (point_cause == expected_cause_q[LATENCY-1]))
  else $error("point cause differs from the module enable rule");

  // Held records
  a_held :
  assert property (geom_held == expected_held)
  else $error("geometry held count differs from the records in flight");

endmodule
