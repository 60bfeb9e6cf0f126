// Histogrammer rings and plane

module thy_hist_lor_plane
  import thy_hist_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           thy_hist_cfg_if.unit               cfg,
    input  logic signed         [ DIFF_W-1:0] z_offset_1,
    input  logic signed         [ DIFF_W-1:0] z_offset_2,
    output logic                              ring_bad,
    output logic                              plane_bad,
    output logic                [PLANE_W-1:0] plane
);

  localparam int unsigned ENDS = 2;
  localparam int unsigned RING_PRODUCT_W = DIFF_W + SCALE_W;
  localparam int unsigned RING_WIDE_W = RING_PRODUCT_W - RING_SCALE_SHIFT;
  localparam int unsigned RING_SUM_W = RING_W + 1;
  localparam int unsigned PLANE_SUM_W = PLANE_OFFSET_W + 2;
  localparam logic [PLANE_INDEX_W-1:0] INDEX_BIAS = PLANE_INDEX_W'(RINGS_MAX - 1);

  // Plane table
  logic signed [PLANE_OFFSET_W-1:0] offset_table    [PLANE_ENTRIES];
  logic                             valid_table     [PLANE_ENTRIES];

  // Rings of both ends
  logic signed [RING_PRODUCT_W-1:0] ring_product    [         ENDS];
  logic signed [   RING_WIDE_W-1:0] ring_wide       [         ENDS];
  logic                             ring_inside     [         ENDS];
  logic        [        RING_W-1:0] ring_q          [         ENDS];
  logic                             ring_bad_q;
  logic        [ PLANE_INDEX_W-1:0] index_q;

  // Table entry and the plane sum
  logic                             entry_valid_q;
  logic signed [PLANE_OFFSET_W-1:0] entry_offset_q;
  logic        [    RING_SUM_W-1:0] ring_sum_q;
  logic                             ring_bad_late_q;
  logic signed [   PLANE_SUM_W-1:0] plane_sum;

  // Write the plane table
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < PLANE_ENTRIES; entry++) begin
      if (cfg.plane_write && (cfg.plane_index == PLANE_INDEX_W'(entry))) begin
        offset_table[entry] <= cfg.plane_offset;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < PLANE_ENTRIES; entry++) begin
      if (!rst_n) begin
        valid_table[entry] <= 1'b0;
      end else if (cfg.plane_write && (cfg.plane_index == PLANE_INDEX_W'(entry))) begin
        valid_table[entry] <= cfg.plane_valid;
      end
    end
  end

  // Scale the axial offsets to rings
  thy_hist_lor_mult #(
      .MULTIPLICAND_W(DIFF_W),
      .MULTIPLIER_W  (SCALE_W)
  ) u_ring_1 (
      .clk         (clk),
      .multiplicand(z_offset_1),
      .multiplier  (cfg.ring_scale),
      .product     (ring_product[0])
  );

  thy_hist_lor_mult #(
      .MULTIPLICAND_W(DIFF_W),
      .MULTIPLIER_W  (SCALE_W)
  ) u_ring_2 (
      .clk         (clk),
      .multiplicand(z_offset_2),
      .multiplier  (cfg.ring_scale),
      .product     (ring_product[1])
  );

  // Check both rings and form the table index
  for (genvar ring_end = 0; ring_end < ENDS; ring_end++) begin : g_end
    assign ring_wide[ring_end] = RING_WIDE_W'(ring_product[ring_end] >>> RING_SCALE_SHIFT);
    assign ring_inside[ring_end] = !ring_wide[ring_end][RING_WIDE_W-1]
        && (ring_wide[ring_end] < $signed(
        RING_WIDE_W'(cfg.rings)
    ));
  end

  always_ff @(posedge clk) begin
    ring_q[0]  <= RING_W'(ring_wide[0]);
    ring_q[1]  <= RING_W'(ring_wide[1]);
    ring_bad_q <= !(ring_inside[0] && ring_inside[1]);
    index_q    <= PLANE_INDEX_W'(ring_wide[1]) - PLANE_INDEX_W'(ring_wide[0]) + INDEX_BIAS;
  end

  // Read the entry of the ring difference
  always_ff @(posedge clk) begin
    if (index_q < PLANE_INDEX_W'(PLANE_ENTRIES)) begin
      entry_valid_q  <= valid_table[index_q];
      entry_offset_q <= offset_table[index_q];
    end else begin
      entry_valid_q  <= 1'b0;
      entry_offset_q <= '0;
    end
    ring_sum_q      <= RING_SUM_W'(ring_q[0]) + RING_SUM_W'(ring_q[1]);
    ring_bad_late_q <= ring_bad_q;
  end

  // Add the rings to the segment offset
  assign plane_sum = PLANE_SUM_W'(entry_offset_q) + PLANE_SUM_W'($signed({1'b0, ring_sum_q}));

  always_ff @(posedge clk) begin
    ring_bad  <= ring_bad_late_q;
    plane_bad <= !entry_valid_q || plane_sum[PLANE_SUM_W-1];
    plane     <= PLANE_W'(plane_sum);
  end

endmodule
