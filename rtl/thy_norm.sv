// Normalization and centroid

module thy_norm
  import thy_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          thy_beat_if.dst    beat,
          thy_verdict_if.src verdict,
          thy_head_if.dst    head,
          thy_query_if.src   query,
          thy_prep_if.src    prep
);

  localparam int unsigned SHIFT_W = $clog2(ESUM_W);
  localparam int unsigned X_W = 16;
  localparam int unsigned QN_W = 12;
  localparam int unsigned T_SHIFT = 14;
  localparam int unsigned T_W = 19;
  localparam int unsigned F_W = 19;
  localparam int unsigned Y1_SHIFT = 18;
  localparam int unsigned N_SHIFT = 19;
  localparam int unsigned U_SHIFT = 17;
  localparam int unsigned CELL_SHIFT = 22;
  localparam int unsigned SCALE_STAGE = 5;
  localparam int unsigned PRODUCT_STAGE = SCALE_STAGE + 1;
  localparam int unsigned WRITE_STAGE = SCALE_STAGE + 2;
  localparam int unsigned STEP_W = width_of(NORM_STEPS);
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = ceil_div(CH_SIDE, GROUP);
  localparam int unsigned PAD_SIDE = GROUP * GROUPS;
  localparam int unsigned LINE_W = CHARGE_W + SIDE_W;
  localparam int unsigned MOMENT_W = ESUM_W + SIDE_W + 1;
  localparam int unsigned QX_W = QN_W + SIDE_W + 1;
  localparam int unsigned LANE_PROD_W = QN_W + RECIP_W;
  localparam int unsigned LANE_KEEP_W = LANE_PROD_W - (N_SHIFT - 1);
  localparam int unsigned U_PROD_W = QX_W + RECIP_W;
  localparam int unsigned KU_W = 16;
  localparam int unsigned CELL_PROD_W = QX_W + KU_W;
  localparam logic [KU_W-1:0] KU = KU_W'(((1 << 17) + CH_SIDE) / (2 * CH_SIDE));
  localparam logic [T_W:0] F_BASE = 1 << T_W;
  localparam logic [RECIP_W-1:0] Y1_MAX = '1;
  localparam logic [CELL_W-1:0] CELL_MAX = '1;
  localparam logic [U8_W-1:0] U8_MAX = '1;

  typedef logic [GROUP-1:0][LINE_W-1:0] four_lines_t;
  typedef logic [GROUP-1:0][MOMENT_W-1:0] four_moments_t;
  typedef logic [NORM_LANES-1:0][CHARGE_W-1:0] lane_charges_t;

  // The centroid cell is ready after stage 8, so the valid pulse needs at least two steps
  if (LAT_NORM != WRITE_STAGE + NORM_STEPS || NORM_STEPS < 2) begin : g_latency_check
    $error("thy_norm stage map needs LAT_NORM = 7 + NORM_STEPS and NORM_STEPS >= 2");
  end

  // Count leading zeros of the energy sum
  function automatic logic [SHIFT_W-1:0] leading_zeros(input logic [ESUM_W-1:0] value);
    leading_zeros = SHIFT_W'(ESUM_W - 1);
    for (int bit_index = 0; bit_index < ESUM_W; bit_index++) begin
      if (value[bit_index]) begin
        leading_zeros = SHIFT_W'(ESUM_W - 1 - bit_index);
      end
    end
  endfunction

  // Add four terms in two levels
  function automatic logic [LINE_W-1:0] add_lines(input four_lines_t term);
    return (term[0] + term[1]) + (term[2] + term[3]);
  endfunction

  function automatic logic [MOMENT_W-1:0] add_moments(input four_moments_t term);
    return (term[0] + term[1]) + (term[2] + term[3]);
  endfunction

  // Keep the product bits that survive the rounding shift
  function automatic logic [LANE_KEEP_W-1:0] lane_product_high(input logic [QN_W-1:0] value,
                                                               input logic [RECIP_W-1:0] recip);
    logic [LANE_PROD_W-1:0] product;
    product = LANE_PROD_W'(value) * LANE_PROD_W'(recip);
    return LANE_KEEP_W'(product >> (N_SHIFT - 1));
  endfunction

  // Round half up and clip to u8
  function automatic logic [U8_W-1:0] round_u8(input logic [LANE_KEEP_W-1:0] high);
    logic [LANE_KEEP_W:0] rounded;
    rounded = ((LANE_KEEP_W + 1)'(high) + 1'b1) >> 1;
    return (rounded > (LANE_KEEP_W + 1)'(U8_MAX)) ? U8_MAX : rounded[U8_W-1:0];
  endfunction

  // Drop the fraction and clip to the cell grid
  function automatic logic [CELL_W-1:0] clip_cell(input logic [CELL_PROD_W-1:0] product);
    logic [CELL_PROD_W-CELL_SHIFT-1:0] whole;
    whole = (CELL_PROD_W - CELL_SHIFT)'(product >> CELL_SHIFT);
    return (whole > (CELL_PROD_W - CELL_SHIFT)'(CELL_MAX)) ? CELL_MAX : whole[CELL_W-1:0];
  endfunction

  // Take and stage strobes
  logic busy;
  logic take;
  logic [LAT_NORM:1] stage;

  // Held event
  logic [N_CH-1:0][CHARGE_W-1:0] charge;
  logic [N_CH-1:0] mask;
  logic [ESUM_W-1:0] energy;
  logic [SATCNT_W-1:0] sat_count;
  logic [KCODE_W-1:0] kcode;

  // Reciprocal
  logic [SHIFT_W-1:0] shift_next;
  logic [ESUM_W-1:0] energy_scaled;
  logic [SHIFT_W-1:0] shift;
  logic [X_W-1:0] x;
  logic [RECIP_W-1:0] seed;
  logic [RECIP_W-1:0] y0;
  logic [X_W+RECIP_W-1:0] t_product;
  logic [T_W-1:0] t;
  logic [F_W-1:0] f;
  logic [RECIP_W+F_W-1:0] y1_product;
  logic [RECIP_W-1:0] y1;

  // Channel lanes
  logic [STEP_W-1:0] step;
  logic scale_valid;
  logic product_valid;
  logic [NORM_STEPS-1:0] group_write;
  lane_charges_t [NORM_STEPS-1:0] group_charge;
  lane_charges_t step_charge;
  logic [NORM_LANES-1:0][QN_W-1:0] qn;
  logic [NORM_LANES-1:0][LANE_KEEP_W-1:0] lane_high;
  logic [NORM_LANES-1:0][U8_W-1:0] lane_u8;
  logic [N_CH-1:0][U8_W-1:0] n;

  // Centroid
  logic [PAD_SIDE-1:0][PAD_SIDE-1:0][LINE_W-1:0] charge_grid;
  logic [CH_SIDE-1:0][GROUP-1:0][LINE_W-1:0] col_part_next;
  logic [CH_SIDE-1:0][GROUP-1:0][LINE_W-1:0] row_part_next;
  logic [CH_SIDE-1:0][GROUP-1:0][LINE_W-1:0] col_part;
  logic [CH_SIDE-1:0][GROUP-1:0][LINE_W-1:0] row_part;
  logic [CH_SIDE-1:0][LINE_W-1:0] col_sum;
  logic [CH_SIDE-1:0][LINE_W-1:0] row_sum;
  logic [PAD_SIDE-1:0][MOMENT_W-1:0] col_weighted;
  logic [PAD_SIDE-1:0][MOMENT_W-1:0] row_weighted;
  logic [GROUP-1:0][MOMENT_W-1:0] ax_part_next;
  logic [GROUP-1:0][MOMENT_W-1:0] ay_part_next;
  logic [GROUP-1:0][MOMENT_W-1:0] ax_part;
  logic [GROUP-1:0][MOMENT_W-1:0] ay_part;
  logic [MOMENT_W-1:0] ax;
  logic [MOMENT_W-1:0] ay;
  logic [MOMENT_W+ESUM_W-1:0] ax_scaled;
  logic [MOMENT_W+ESUM_W-1:0] ay_scaled;
  logic [QX_W-1:0] qx;
  logic [QX_W-1:0] qy;
  logic [U_PROD_W-1:0] ux_product;
  logic [U_PROD_W-1:0] uy_product;
  logic [QX_W-1:0] ux;
  logic [QX_W-1:0] uy;
  logic [CELL_PROD_W-1:0] cell_x_product;
  logic [CELL_PROD_W-1:0] cell_y_product;
  logic [CELL_W-1:0] cell_x;
  logic [CELL_W-1:0] cell_y;

  // Energy verdict
  thy_norm_energy u_energy (
      .clk    (clk),
      .rst_n  (rst_n),
      .beat   (beat),
      .verdict(verdict)
  );

  // Take the head while no event is held
  assign take = head.valid && !busy;
  assign head.take = take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (take) begin
      busy <= 1'b1;
    end else if (query.load) begin
      busy <= 1'b0;
    end
  end

  // Step the stage strobes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[LAT_NORM-1:1], take};
    end
  end

  // The stage registers below are written once per event, and the query once per channel group.
  // They then hold until the next take, which comes after the load, so the outputs stay stable
  // after the valid pulse.

  // Capture the head event in stage 0
  always_ff @(posedge clk) begin
    if (take) begin
      charge <= head.charge;
      mask <= head.mask;
      energy <= head.energy;
      sat_count <= head.sat_count;
      kcode <= head.kcode;
    end
  end

  // Shift the sum up to its top bit in stage 1
  assign shift_next = leading_zeros(energy);
  assign energy_scaled = energy << shift_next;

  always_ff @(posedge clk) begin
    if (stage[1]) begin
      shift <= shift_next;
      x <= X_W'(energy_scaled >> (ESUM_W - X_W));
    end
  end

  // Sum column and row groups of four in stage 1
  always_comb begin
    charge_grid = '0;
    for (int row = 0; row < CH_SIDE; row++) begin
      for (int col = 0; col < CH_SIDE; col++) begin
        charge_grid[row][col] = LINE_W'(charge[row*CH_SIDE+col]);
      end
    end
  end

  always_comb begin
    col_part_next = '0;
    row_part_next = '0;
    for (int line = 0; line < CH_SIDE; line++) begin
      for (int group = 0; group < GROUPS; group++) begin
        col_part_next[line][group] = add_lines(
          {
            charge_grid[GROUP*group+3][line],
            charge_grid[GROUP*group+2][line],
            charge_grid[GROUP*group+1][line],
            charge_grid[GROUP*group][line]
          }
        );
        row_part_next[line][group] = add_lines(charge_grid[line][GROUP*group+:GROUP]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage[1]) begin
      col_part <= col_part_next;
      row_part <= row_part_next;
    end
  end

  // Look up the seed in stage 2
  thy_norm_seed_rom u_seed_rom (
      .index(x[X_W-2-:SEED_IDX_W]),
      .seed (seed)
  );

  always_ff @(posedge clk) begin
    if (stage[2]) begin
      y0 <= seed;
    end
  end

  // Finish the column and row sums in stage 2
  always_ff @(posedge clk) begin
    if (stage[2]) begin
      for (int line = 0; line < CH_SIDE; line++) begin
        col_sum[line] <= add_lines(col_part[line]);
        row_sum[line] <= add_lines(row_part[line]);
      end
    end
  end

  // Form the first Newton product in stage 3
  assign t_product = (X_W + RECIP_W)'(x) * (X_W + RECIP_W)'(y0);

  always_ff @(posedge clk) begin
    if (stage[3]) begin
      t <= T_W'(t_product >> T_SHIFT);
    end
  end

  // Weight each line by 2j+1 in stage 3
  always_ff @(posedge clk) begin
    if (stage[3]) begin
      for (int line = 0; line < PAD_SIDE; line++) begin
        if (line < CH_SIDE) begin
          col_weighted[line] <= MOMENT_W'(col_sum[line]) * MOMENT_W'(2 * line + 1);
          row_weighted[line] <= MOMENT_W'(row_sum[line]) * MOMENT_W'(2 * line + 1);
        end else begin
          col_weighted[line] <= '0;
          row_weighted[line] <= '0;
        end
      end
    end
  end

  // Form the correction term in stage 4
  always_ff @(posedge clk) begin
    if (stage[4]) begin
      f <= F_W'(F_BASE - (T_W + 1)'(t));
    end
  end

  // Add partial moments in stage 4
  always_comb begin
    ax_part_next = '0;
    ay_part_next = '0;
    for (int group = 0; group < GROUPS; group++) begin
      ax_part_next[group] = add_moments(col_weighted[GROUP*group+:GROUP]);
      ay_part_next[group] = add_moments(row_weighted[GROUP*group+:GROUP]);
    end
  end

  always_ff @(posedge clk) begin
    if (stage[4]) begin
      ax_part <= ax_part_next;
      ay_part <= ay_part_next;
    end
  end

  // Refine the reciprocal in stage 5. The clamp never fires with this seed table but is kept
  // so that a different table cannot wrap Y1.
  assign y1_product = (RECIP_W + F_W)'(y0) * (RECIP_W + F_W)'(f);

  always_ff @(posedge clk) begin
    if (stage[5]) begin
      y1 <= y1_product[RECIP_W+F_W-1] ? Y1_MAX : y1_product[Y1_SHIFT+:RECIP_W];
    end
  end

  // Finish the moments in stage 5
  always_ff @(posedge clk) begin
    if (stage[5]) begin
      ax <= add_moments(ax_part);
      ay <= add_moments(ay_part);
    end
  end

  // Scale the moments like the channels in stage 6
  assign ax_scaled = (MOMENT_W + ESUM_W)'(ax) << shift;
  assign ay_scaled = (MOMENT_W + ESUM_W)'(ay) << shift;

  always_ff @(posedge clk) begin
    if (stage[6]) begin
      qx <= QX_W'(ax_scaled >> (ESUM_W - QN_W));
      qy <= QX_W'(ay_scaled >> (ESUM_W - QN_W));
    end
  end

  // Multiply the moments by the reciprocal in stage 7
  assign ux_product = U_PROD_W'(qx) * U_PROD_W'(y1);
  assign uy_product = U_PROD_W'(qy) * U_PROD_W'(y1);

  always_ff @(posedge clk) begin
    if (stage[7]) begin
      ux <= QX_W'(ux_product >> U_SHIFT);
      uy <= QX_W'(uy_product >> U_SHIFT);
    end
  end

  // Scale the centroid to cells in stage 8
  assign cell_x_product = CELL_PROD_W'(ux) * CELL_PROD_W'(KU);
  assign cell_y_product = CELL_PROD_W'(uy) * CELL_PROD_W'(KU);

  always_ff @(posedge clk) begin
    if (stage[8]) begin
      cell_x <= clip_cell(cell_x_product);
      cell_y <= clip_cell(cell_y_product);
    end
  end

  // Lay out the held charges in lane groups
  for (genvar group = 0; group < NORM_STEPS; group++) begin : g_group
    for (genvar lane = 0; lane < NORM_LANES; lane++) begin : g_lane
      if (group * NORM_LANES + lane < N_CH) begin : g_channel
        assign group_charge[group][lane] = charge[group*NORM_LANES+lane];
      end else begin : g_padding
        assign group_charge[group][lane] = '0;
      end
    end
  end

  // Derive the lane strobes from the stage chain
  assign scale_valid   = |stage[SCALE_STAGE+:NORM_STEPS];
  assign product_valid = |stage[PRODUCT_STAGE+:NORM_STEPS];
  assign group_write   = stage[WRITE_STAGE+:NORM_STEPS];

  // Step through the groups from stage 5, then return to group 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
    end else if (|stage[SCALE_STAGE+:NORM_STEPS-1]) begin
      step <= step + 1'b1;
    end else begin
      step <= '0;
    end
  end

  assign step_charge = group_charge[step];

  // Scale one group by the shift per step
  for (genvar lane = 0; lane < NORM_LANES; lane++) begin : g_scale
    always_ff @(posedge clk) begin
      if (scale_valid) begin
        qn[lane] <= QN_W'((ESUM_W'(step_charge[lane]) << shift) >> (ESUM_W - QN_W));
      end
    end
  end

  // Multiply the group by the reciprocal one step later
  for (genvar lane = 0; lane < NORM_LANES; lane++) begin : g_product
    always_ff @(posedge clk) begin
      if (product_valid) begin
        lane_high[lane] <= lane_product_high(qn[lane], y1);
      end
    end
  end

  // Round the group and write it to the query
  for (genvar lane = 0; lane < NORM_LANES; lane++) begin : g_round
    assign lane_u8[lane] = round_u8(lane_high[lane]);
  end

  for (genvar group = 0; group < NORM_STEPS; group++) begin : g_write
    for (genvar lane = 0; lane < NORM_LANES; lane++) begin : g_lane
      if (group * NORM_LANES + lane < N_CH) begin : g_channel
        always_ff @(posedge clk) begin
          if (group_write[group]) begin
            n[group*NORM_LANES+lane] <= lane_u8[lane];
          end
        end
      end
    end
  end

  // Drive the outputs
  assign query.valid = stage[LAT_NORM];
  assign query.query = n;
  assign query.mask = mask;

  assign prep.valid = stage[LAT_NORM];
  assign prep.cell_x = cell_x;
  assign prep.cell_y = cell_y;
  assign prep.energy = energy;
  assign prep.sat_count = sat_count;
  assign prep.kcode = kcode;

endmodule
