// Histogrammer single points

module thy_hist_geom
  import thy_hist_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
          thy_hist_cfg_if.unit        cfg,
          thy_hist_record_if.dst      record,
          thy_hist_point_if.src       point,
          thy_hist_count_if.geom_side count
);

  localparam int unsigned GEOM_LATENCY = 4;
  localparam int unsigned SIDES = 2;
  localparam int unsigned SIDE_A = 0;
  localparam int unsigned SIDE_B = 1;

  // Product and sum widths of the placement
  localparam int unsigned SIGNED_LOCAL_W = LOCAL_W + 1;
  localparam int unsigned AXIS_PRODUCT_W = SIGNED_LOCAL_W + VECTOR_W;
  localparam int unsigned DEPTH_PRODUCT_W = DEPTH_W + VECTOR_W;
  localparam int unsigned SUM_W = DEPTH_PRODUCT_W + 1;
  localparam logic [VECTOR_FRAC-1:0] ROUND_HALF = VECTOR_FRAC'(1 << (VECTOR_FRAC - 1));

  typedef struct packed {
    cause_e                 cause;
    logic                   bank;
    logic                   kind;
    logic signed [DT_W-1:0] dt;
  } tag_t;

  // Record tags, one register per cycle of the unit
  logic                                valid_q          [1:GEOM_LATENCY];
  tag_t                                tag_q            [1:GEOM_LATENCY];

  // Single of each side
  single_t                             single           [         SIDES];
  logic                                module_enabled   [         SIDES];
  logic          [          POS_W-1:0] pos_x_q          [         SIDES];
  logic          [          POS_W-1:0] pos_y_q          [         SIDES];
  logic          [          DOI_W-1:0] doi_q            [         SIDES];
  logic signed   [            DOI_W:0] doi_signed       [         SIDES];

  // Module table reads and the registered entries
  logic          [ MODULE_ENTRY_W-1:0] entry_read       [         SIDES];
  module_entry_t                       entry_q          [         SIDES];

  // Local coordinates and depth
  logic signed   [ SIGNED_LOCAL_W-1:0] local_x_q        [         SIDES];
  logic          [        LOCAL_W-1:0] local_y_q        [         SIDES];
  logic signed   [        DEPTH_W-1:0] depth_q          [         SIDES];

  // Products of the placement
  logic signed   [ AXIS_PRODUCT_W-1:0] axis_x_product_q [         SIDES];
  logic signed   [ AXIS_PRODUCT_W-1:0] axis_y_product_q [         SIDES];
  logic signed   [DEPTH_PRODUCT_W-1:0] depth_x_product_q[         SIDES];
  logic signed   [DEPTH_PRODUCT_W-1:0] depth_y_product_q[         SIDES];
  logic signed   [          SUM_W-1:0] origin_x_q       [         SIDES];
  logic signed   [          SUM_W-1:0] origin_y_q       [         SIDES];
  logic signed   [        POINT_W-1:0] z_q              [         SIDES];

  // Scanner points
  logic signed   [          SUM_W-1:0] x_sum            [         SIDES];
  logic signed   [          SUM_W-1:0] y_sum            [         SIDES];
  point_t                              point_q          [         SIDES];

  assign single[SIDE_A] = record.record.side_a;
  assign single[SIDE_B] = record.record.side_b;

  for (genvar side = 0; side < SIDES; side++) begin : g_side
    assign module_enabled[side] = cfg.module_enable[single[side].module_index];

    // Look up the module, one table copy per side
    thy_hist_ram_1r1w #(
        .WIDTH(MODULE_ENTRY_W),
        .DEPTH(MODULES)
    ) u_table (
        .clk       (clk),
        .write     (cfg.module_write),
        .write_addr(cfg.module_index),
        .write_data(cfg.module_entry),
        .read      (record.valid),
        .read_addr (single[side].module_index),
        .read_data (entry_read[side])
    );

    always_ff @(posedge clk) begin
      if (record.valid) begin
        pos_x_q[side] <= single[side].pos_x;
        pos_y_q[side] <= single[side].pos_y;
        doi_q[side]   <= single[side].doi;
      end
    end

    // Scale the position and the DOI
    assign doi_signed[side] = $signed({1'b0, doi_q[side]});

    always_ff @(posedge clk) begin
      if (valid_q[1]) begin
        entry_q[side]   <= module_entry_t'(entry_read[side]);
        local_x_q[side] <= SIGNED_LOCAL_W'(pos_x_q[side]) << LOCAL_SHIFT;
        local_y_q[side] <= LOCAL_W'(pos_y_q[side]) << LOCAL_SHIFT;
        depth_q[side]   <= DEPTH_W'(cfg.doi_scale * doi_signed[side]) + DEPTH_W'(cfg.doi_offset);
      end
    end

    // Multiply by the module vectors
    always_ff @(posedge clk) begin
      if (valid_q[2]) begin
        axis_x_product_q[side] <= local_x_q[side] * entry_q[side].axis_x;
        axis_y_product_q[side] <= local_x_q[side] * entry_q[side].axis_y;
        depth_x_product_q[side] <= depth_q[side] * entry_q[side].depth_x;
        depth_y_product_q[side] <= depth_q[side] * entry_q[side].depth_y;
        origin_x_q[side] <= (SUM_W'(entry_q[side].origin_x) <<< VECTOR_FRAC) | SUM_W'(ROUND_HALF);
        origin_y_q[side] <= (SUM_W'(entry_q[side].origin_y) <<< VECTOR_FRAC) | SUM_W'(ROUND_HALF);
        if (entry_q[side].y_negate) begin
          z_q[side] <= POINT_W'(entry_q[side].axial) - POINT_W'(local_y_q[side]);
        end else begin
          z_q[side] <= POINT_W'(entry_q[side].axial) + POINT_W'(local_y_q[side]);
        end
      end
    end

    // Add the origin inside the rounded sum, which is exact because its low bits are zero
    assign x_sum[side] = SUM_W'(axis_x_product_q[side]) + SUM_W'(depth_x_product_q[side])
        + origin_x_q[side];
    assign y_sum[side] = SUM_W'(axis_y_product_q[side]) + SUM_W'(depth_y_product_q[side])
        + origin_y_q[side];

    always_ff @(posedge clk) begin
      if (valid_q[3]) begin
        point_q[side].x <= POINT_W'(x_sum[side] >>> VECTOR_FRAC);
        point_q[side].y <= POINT_W'(y_sum[side] >>> VECTOR_FRAC);
        point_q[side].z <= z_q[side];
      end
    end
  end

  // Move the tags along, rejecting disabled modules
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= GEOM_LATENCY; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[1] <= record.valid;
      for (int stage = 2; stage <= GEOM_LATENCY; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_q[1].cause <= record.cause;
    if ((record.cause == CAUSE_NONE) && !(module_enabled[SIDE_A] && module_enabled[SIDE_B])) begin
      tag_q[1].cause <= CAUSE_MODULE;
    end
    tag_q[1].bank <= record.record.bank;
    tag_q[1].kind <= record.record.kind;
    tag_q[1].dt   <= record.record.dt;
    for (int stage = 2; stage <= GEOM_LATENCY; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  // Points out
  assign point.valid   = valid_q[GEOM_LATENCY];
  assign point.cause   = tag_q[GEOM_LATENCY].cause;
  assign point.bank    = tag_q[GEOM_LATENCY].bank;
  assign point.kind    = tag_q[GEOM_LATENCY].kind;
  assign point.dt      = tag_q[GEOM_LATENCY].dt;
  assign point.point_a = point_q[SIDE_A];
  assign point.point_b = point_q[SIDE_B];

  // Count the records held per bank
  always_comb begin
    count.geom_held = '0;
    for (int stage = 1; stage <= GEOM_LATENCY; stage++) begin
      if (valid_q[stage]) begin
        count.geom_held[tag_q[stage].bank] = count.geom_held[tag_q[stage].bank] + 1'b1;
      end
    end
  end

endmodule
