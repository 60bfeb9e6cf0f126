// Line of response unit checker

module thy_hist_lor_chk
  import thy_hist_pkg::*;
#(
    parameter int unsigned LATENCY = 29
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            point_valid,
    input cause_e                                          point_cause,
    input logic                                            point_bank,
    input logic                                            point_kind,
    input logic signed [   POINT_W-1:0]                    point_a_x,
    input logic signed [   POINT_W-1:0]                    point_a_y,
    input logic signed [   POINT_W-1:0]                    point_b_x,
    input logic signed [   POINT_W-1:0]                    point_b_y,
    input logic                                            fold_valid,
    input cause_e                                          fold_cause,
    input logic signed [  CORDIC_W-1:0]                    fold_x,
    input logic signed [  CORDIC_W-1:0]                    fold_y,
    input logic        [  ANGLES_W-1:0]                    angles,
    input logic        [  RADIAL_W-1:0]                    radial,
    input logic        [TOF_BINS_W-1:0]                    tof_bins,
    input logic                                            bin_valid,
    input cause_e                                          bin_cause,
    input logic                                            bin_bank,
    input logic                                            bin_kind,
    input logic        [TOF_BINS_W-1:0]                    bin_tof,
    input logic        [  ANGLES_W-1:0]                    bin_angle,
    input logic        [  RADIAL_W-1:0]                    bin_radial,
    input logic        [     BANKS-1:0][OUTSTANDING_W-1:0] lor_held
);

  // Expected record of every cycle of the unit
  logic expected_valid_q[LATENCY];
  cause_e expected_cause_q[LATENCY];
  logic expected_bank_q[LATENCY];
  logic expected_kind_q[LATENCY];
  logic expected_same_q[LATENCY];
  logic same_point;
  logic own_cause;
  logic fold_known;
  logic upper_half;
  logic [BANKS-1:0][OUTSTANDING_W-1:0] expected_held;

  assign same_point = (point_a_x == point_b_x) && (point_a_y == point_b_y);
  assign own_cause = bin_cause inside {CAUSE_NONE, CAUSE_POINT, CAUSE_RING, CAUSE_PLANE,
                                       CAUSE_RADIAL, CAUSE_TOF};

  // Folded direction in [0, pi), where x is dy and y is -dx
  assign fold_known = fold_cause inside {CAUSE_NONE, CAUSE_POINT};
  assign upper_half = !fold_x[CORDIC_W-1] && ((fold_x != '0) || (fold_y <= 0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        expected_valid_q[stage] <= 1'b0;
      end
    end else begin
      expected_valid_q[0] <= point_valid;
      for (int stage = 1; stage < LATENCY; stage++) begin
        expected_valid_q[stage] <= expected_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    expected_cause_q[0] <= point_cause;
    expected_bank_q[0]  <= point_bank;
    expected_kind_q[0]  <= point_kind;
    expected_same_q[0]  <= same_point;
    for (int stage = 1; stage < LATENCY; stage++) begin
      expected_cause_q[stage] <= expected_cause_q[stage-1];
      expected_bank_q[stage]  <= expected_bank_q[stage-1];
      expected_kind_q[stage]  <= expected_kind_q[stage-1];
      expected_same_q[stage]  <= expected_same_q[stage-1];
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
  assert property (bin_valid == expected_valid_q[LATENCY-1])
  else $error("bin valid not exactly LATENCY cycles after its points");

  a_tag :
  assert property (bin_valid |->
      (bin_bank == expected_bank_q[LATENCY-1]) && (bin_kind == expected_kind_q[LATENCY-1]))
  else $error("bank or kind of a bin differs from its points");

  // Causes
  a_cause_kept :
  assert property (bin_valid && (expected_cause_q[LATENCY-1] != CAUSE_NONE) |->
      (bin_cause == expected_cause_q[LATENCY-1]))
  else $error("earlier reject cause changed in the LOR unit");

  a_cause_own :
  assert property (bin_valid && (expected_cause_q[LATENCY-1] == CAUSE_NONE) |-> own_cause)
  else $error("LOR unit set a cause of another unit");

  a_point :
  assert property (bin_valid && (expected_cause_q[LATENCY-1] == CAUSE_NONE) |->
      ((bin_cause == CAUSE_POINT) == expected_same_q[LATENCY-1]))
  else $error("POINT reject differs from the equal point test");

  // Check the fold only where the points are known, since a disabled module may name an unwritten
  // table entry
  a_fold :
  assert property (fold_valid && fold_known |-> upper_half)
  else $error("folded direction outside the upper half-plane");

  // Keep the angle count legal from reset on
  a_angles :
  assert property (angles != '0)
  else $error("angle count of 0");

  // Binned records lie in the sinogram
  a_bins :
  assert property (bin_valid && (bin_cause == CAUSE_NONE) |->
      (bin_angle < angles) && (bin_radial < radial) && (bin_tof < tof_bins))
  else $error("binned record outside the sinogram");

  // Held records
  a_held :
  assert property (lor_held == expected_held)
  else $error("LOR held count differs from the records in flight");

endmodule
