// Histogrammer line of response and bins

module thy_hist_lor
  import thy_hist_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
          thy_hist_cfg_if.unit       cfg,
          thy_hist_point_if.dst      point,
          thy_hist_bin_if.src        bin,
          thy_hist_count_if.lor_side count
);

  // Cycles of the pipeline, counted from the cycle a point arrives
  localparam int unsigned MULT_LATENCY = 3;
  localparam int unsigned PLANE_LATENCY = 6;
  localparam int unsigned CORDIC_DONE = 1 + CORDIC_STAGES;
  localparam int unsigned PLANE_CYCLE = 1 + PLANE_LATENCY;
  localparam int unsigned SHIFT_START = CORDIC_DONE + 1 - MULT_LATENCY;
  localparam int unsigned DIFFERENCE_CYCLE = CORDIC_DONE + 1;
  localparam int unsigned TOF_START = DIFFERENCE_CYCLE + 1;
  localparam int unsigned RADIAL_CYCLE = CORDIC_DONE + MULT_LATENCY + 1;
  localparam int unsigned TOF_CYCLE = TOF_START + MULT_LATENCY;
  localparam int unsigned LOR_LATENCY = TOF_CYCLE + 1;

  // Widths of the bin arithmetic
  localparam int unsigned FOLDED_DT_W = DT_W + 1;
  localparam int unsigned ANGLE_PRODUCT_W = PHI_W + ANGLES_W;
  localparam int unsigned ANGLE_WIDE_W = ANGLE_PRODUCT_W - PHI_FRAC;
  localparam int unsigned RADIAL_PRODUCT_W = CORDIC_W + SCALE_W;
  localparam int unsigned RADIAL_WIDE_W = RADIAL_PRODUCT_W - SCALE_SHIFT + 1;
  localparam int unsigned MID_W = CORDIC_W + 1;
  localparam int unsigned SHIFT_PRODUCT_W = FOLDED_DT_W + SCALE_W;
  localparam int unsigned SHIFT_W = SHIFT_PRODUCT_W - DT_SCALE_SHIFT;
  localparam int unsigned DIFFERENCE_W = SHIFT_W + 1;
  localparam int unsigned TOF_PRODUCT_W = DIFFERENCE_W + SCALE_W;
  localparam int unsigned TOF_WIDE_W = TOF_PRODUCT_W - SCALE_SHIFT + 1;

  typedef struct packed {
    cause_e cause;
    logic   bank;
    logic   kind;
  } tag_t;

  // Take a reject only while no earlier cause is set
  function automatic cause_e merge_cause(input cause_e cause, input logic bad,
                                         input cause_e reason);
    return ((cause == CAUSE_NONE) && bad) ? reason : cause;
  endfunction

  // Record tags, one register per cycle
  logic                               valid_q        [          1:LOR_LATENCY];
  tag_t                               tag_q          [          1:LOR_LATENCY];
  tag_t                               tag_next       [        1:LOR_LATENCY-1];

  // Fold
  logic signed [          DIFF_W-1:0] dx_forward;
  logic signed [          DIFF_W-1:0] dy_forward;
  logic signed [          DIFF_W-1:0] dx_backward;
  logic signed [          DIFF_W-1:0] dy_backward;
  logic signed [          DIFF_W-1:0] x_negated_a;
  logic signed [          DIFF_W-1:0] x_negated_b;
  logic signed [          DIFF_W-1:0] z_offset_a;
  logic signed [          DIFF_W-1:0] z_offset_b;
  logic                               fold;
  logic                               same_point;
  logic signed [          DIFF_W-1:0] z_offset_1_q;
  logic signed [          DIFF_W-1:0] z_offset_2_q;
  logic signed [     FOLDED_DT_W-1:0] dt_q           [          1:SHIFT_START];

  // CORDIC datapaths, index 0 is the fold register
  logic signed [        CORDIC_W-1:0] x              [        CORDIC_STAGES+1];
  logic signed [        CORDIC_W-1:0] y              [        CORDIC_STAGES+1];
  logic signed [           PHI_W-1:0] z              [        CORDIC_STAGES+1];
  logic signed [        CORDIC_W-1:0] u              [        CORDIC_STAGES+1];
  logic signed [        CORDIC_W-1:0] v              [        CORDIC_STAGES+1];

  // Ring and plane
  logic                               ring_bad;
  logic                               plane_bad;
  logic        [         PLANE_W-1:0] plane;
  logic        [         PLANE_W-1:0] plane_q        [PLANE_CYCLE+1:TOF_CYCLE];

  // Angle and radial
  logic signed [ ANGLE_PRODUCT_W-1:0] angle_product;
  logic signed [    ANGLE_WIDE_W-1:0] angle_wide;
  logic        [        ANGLES_W-1:0] angle_q        [ RADIAL_CYCLE:TOF_CYCLE];
  logic signed [RADIAL_PRODUCT_W-1:0] radial_product;
  logic signed [   RADIAL_WIDE_W-1:0] radial_wide;
  logic signed [   RADIAL_WIDE_W-1:0] radial_limit;
  logic        [        RADIAL_W-1:0] radial_q       [ RADIAL_CYCLE:TOF_CYCLE];
  logic                               radial_bad_q;

  // TOF
  logic signed [           MID_W-1:0] mid_q;
  logic signed [ SHIFT_PRODUCT_W-1:0] shift_product;
  logic signed [    DIFFERENCE_W-1:0] difference_q;
  logic signed [   TOF_PRODUCT_W-1:0] tof_product;
  logic signed [      TOF_WIDE_W-1:0] tof_wide;
  logic signed [      TOF_WIDE_W-1:0] tof_limit;
  logic                               tof_bad;
  bin_t                               bin_q;

  // Form the direction both ways and decide the fold
  assign dx_forward  = DIFF_W'(point.point_b.x) - DIFF_W'(point.point_a.x);
  assign dy_forward  = DIFF_W'(point.point_b.y) - DIFF_W'(point.point_a.y);
  assign dx_backward = DIFF_W'(point.point_a.x) - DIFF_W'(point.point_b.x);
  assign dy_backward = DIFF_W'(point.point_a.y) - DIFF_W'(point.point_b.y);
  assign x_negated_a = -DIFF_W'(point.point_a.x);
  assign x_negated_b = -DIFF_W'(point.point_b.x);
  assign z_offset_a  = DIFF_W'(point.point_a.z) - DIFF_W'(cfg.z_min);
  assign z_offset_b  = DIFF_W'(point.point_b.z) - DIFF_W'(cfg.z_min);
  assign same_point  = (dx_forward == '0) && (dy_forward == '0);
  assign fold        = dy_forward[DIFF_W-1] || ((dy_forward == '0) && dx_forward[DIFF_W-1]);

  // Turn the folded direction a quarter turn clockwise
  always_ff @(posedge clk) begin
    if (point.valid) begin
      if (fold) begin
        x[0]         <= CORDIC_W'(dy_backward) <<< CORDIC_GUARD;
        y[0]         <= CORDIC_W'(dx_forward) <<< CORDIC_GUARD;
        u[0]         <= CORDIC_W'(point.point_b.y) <<< CORDIC_GUARD;
        v[0]         <= CORDIC_W'(x_negated_b) <<< CORDIC_GUARD;
        z_offset_1_q <= z_offset_b;
        z_offset_2_q <= z_offset_a;
        dt_q[1]      <= -FOLDED_DT_W'(point.dt);
      end else begin
        x[0]         <= CORDIC_W'(dy_forward) <<< CORDIC_GUARD;
        y[0]         <= CORDIC_W'(dx_backward) <<< CORDIC_GUARD;
        u[0]         <= CORDIC_W'(point.point_a.y) <<< CORDIC_GUARD;
        v[0]         <= CORDIC_W'(x_negated_a) <<< CORDIC_GUARD;
        z_offset_1_q <= z_offset_a;
        z_offset_2_q <= z_offset_b;
        dt_q[1]      <= FOLDED_DT_W'(point.dt);
      end
      z[0] <= PHI_QUARTER;
    end
  end

  // Rotate, one micro-rotation per cycle
  for (genvar stage = 0; stage < CORDIC_STAGES; stage++) begin : g_cordic
    thy_hist_cordic #(
        .STAGE(stage)
    ) u_stage (
        .clk    (clk),
        .advance(valid_q[stage+1]),
        .x_in   (x[stage]),
        .y_in   (y[stage]),
        .z_in   (z[stage]),
        .u_in   (u[stage]),
        .v_in   (v[stage]),
        .x_out  (x[stage+1]),
        .y_out  (y[stage+1]),
        .z_out  (z[stage+1]),
        .u_out  (u[stage+1]),
        .v_out  (v[stage+1])
    );
  end

  // Find the rings and the plane beside the CORDIC
  thy_hist_lor_plane u_plane (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .z_offset_1(z_offset_1_q),
      .z_offset_2(z_offset_2_q),
      .ring_bad  (ring_bad),
      .plane_bad (plane_bad),
      .plane     (plane)
  );

  always_ff @(posedge clk) begin
    plane_q[PLANE_CYCLE+1] <= plane;
    for (int cycle = PLANE_CYCLE + 2; cycle <= TOF_CYCLE; cycle++) begin
      plane_q[cycle] <= plane_q[cycle-1];
    end
  end

  // Carry the folded DT until its shift is due
  always_ff @(posedge clk) begin
    for (int cycle = 2; cycle <= SHIFT_START; cycle++) begin
      dt_q[cycle] <= dt_q[cycle-1];
    end
  end

  // Scale the angle and the radial offset
  thy_hist_lor_mult #(
      .MULTIPLICAND_W(PHI_W),
      .MULTIPLIER_W  (ANGLES_W)
  ) u_angle (
      .clk         (clk),
      .multiplicand(z[CORDIC_STAGES]),
      .multiplier  (cfg.angles),
      .product     (angle_product)
  );

  thy_hist_lor_mult #(
      .MULTIPLICAND_W(CORDIC_W),
      .MULTIPLIER_W  (SCALE_W)
  ) u_radial (
      .clk         (clk),
      .multiplicand(v[CORDIC_STAGES]),
      .multiplier  (cfg.radial_scale),
      .product     (radial_product)
  );

  assign angle_wide = ANGLE_WIDE_W'(angle_product >>> PHI_FRAC);
  assign radial_wide = RADIAL_WIDE_W'(radial_product >>> SCALE_SHIFT)
      + RADIAL_WIDE_W'(cfg.radial_center);
  assign radial_limit = RADIAL_WIDE_W'(cfg.radial);

  // Clamp the angle and check the radial bin
  always_ff @(posedge clk) begin
    if (angle_wide[ANGLE_WIDE_W-1]) begin
      angle_q[RADIAL_CYCLE] <= '0;
    end else if (angle_wide >= $signed(ANGLE_WIDE_W'(cfg.angles))) begin
      angle_q[RADIAL_CYCLE] <= cfg.angles - 1'b1;
    end else begin
      angle_q[RADIAL_CYCLE] <= ANGLES_W'(angle_wide);
    end
    radial_q[RADIAL_CYCLE] <= RADIAL_W'(radial_wide);
    radial_bad_q <= radial_wide[RADIAL_WIDE_W-1] || (radial_wide >= radial_limit);
  end

  always_ff @(posedge clk) begin
    for (int cycle = RADIAL_CYCLE + 1; cycle <= TOF_CYCLE; cycle++) begin
      angle_q[cycle]  <= angle_q[cycle-1];
      radial_q[cycle] <= radial_q[cycle-1];
    end
  end

  // Find the midpoint and the TOF shift
  thy_hist_lor_mult #(
      .MULTIPLICAND_W(FOLDED_DT_W),
      .MULTIPLIER_W  (SCALE_W)
  ) u_shift (
      .clk         (clk),
      .multiplicand(dt_q[SHIFT_START]),
      .multiplier  (cfg.tof_dt_scale),
      .product     (shift_product)
  );

  always_ff @(posedge clk) begin
    mid_q <= MID_W'(u[CORDIC_STAGES]) + MID_W'(x[CORDIC_STAGES] >>> 1);
    difference_q <= DIFFERENCE_W'(mid_q) - DIFFERENCE_W'(shift_product >>> DT_SCALE_SHIFT);
  end

  // Scale the distance along the line to the TOF bin
  thy_hist_lor_mult #(
      .MULTIPLICAND_W(DIFFERENCE_W),
      .MULTIPLIER_W  (SCALE_W)
  ) u_tof (
      .clk         (clk),
      .multiplicand(difference_q),
      .multiplier  (cfg.tof_scale),
      .product     (tof_product)
  );

  assign tof_wide  = TOF_WIDE_W'(tof_product >>> SCALE_SHIFT) + TOF_WIDE_W'(cfg.tof_center);
  assign tof_limit = TOF_WIDE_W'(cfg.tof_bins);
  assign tof_bad   = tof_wide[TOF_WIDE_W-1] || (tof_wide >= tof_limit);

  // Merge the rejects in priority order
  always_comb begin
    for (int cycle = 1; cycle < LOR_LATENCY; cycle++) begin
      tag_next[cycle] = tag_q[cycle];
    end
    tag_next[PLANE_CYCLE].cause = merge_cause(
        merge_cause(tag_q[PLANE_CYCLE].cause, ring_bad, CAUSE_RING), plane_bad, CAUSE_PLANE);
    tag_next[RADIAL_CYCLE].cause =
        merge_cause(tag_q[RADIAL_CYCLE].cause, radial_bad_q, CAUSE_RADIAL);
    tag_next[TOF_CYCLE].cause = merge_cause(tag_q[TOF_CYCLE].cause, tof_bad, CAUSE_TOF);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int cycle = 1; cycle <= LOR_LATENCY; cycle++) begin
        valid_q[cycle] <= 1'b0;
      end
    end else begin
      valid_q[1] <= point.valid;
      for (int cycle = 2; cycle <= LOR_LATENCY; cycle++) begin
        valid_q[cycle] <= valid_q[cycle-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_q[1].cause <= merge_cause(point.cause, same_point, CAUSE_POINT);
    tag_q[1].bank  <= point.bank;
    tag_q[1].kind  <= point.kind;
    for (int cycle = 2; cycle <= LOR_LATENCY; cycle++) begin
      tag_q[cycle] <= tag_next[cycle-1];
    end
  end

  // Assemble the bin
  always_ff @(posedge clk) begin
    bin_q.kind   <= tag_q[TOF_CYCLE].kind;
    bin_q.tof    <= TOF_BINS_W'(tof_wide);
    bin_q.plane  <= plane_q[TOF_CYCLE];
    bin_q.angle  <= angle_q[TOF_CYCLE];
    bin_q.radial <= radial_q[TOF_CYCLE];
  end

  assign bin.valid = valid_q[LOR_LATENCY];
  assign bin.cause = tag_q[LOR_LATENCY].cause;
  assign bin.bank  = tag_q[LOR_LATENCY].bank;
  assign bin.bin   = bin_q;

  // Count the records held per bank
  always_comb begin
    count.lor_held = '0;
    for (int cycle = 1; cycle <= LOR_LATENCY; cycle++) begin
      if (valid_q[cycle]) begin
        count.lor_held[tag_q[cycle].bank] = count.lor_held[tag_q[cycle].bank] + 1'b1;
      end
    end
  end

endmodule
