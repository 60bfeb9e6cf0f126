// Histogrammer pipelined multiplier

module thy_hist_lor_mult #(
    parameter  int unsigned MULTIPLICAND_W = 32,
    parameter  int unsigned MULTIPLIER_W   = 24,
    localparam int unsigned PRODUCT_W      = MULTIPLICAND_W + MULTIPLIER_W
) (
    input  logic                             clk,
    input  logic signed [MULTIPLICAND_W-1:0] multiplicand,
    input  logic        [  MULTIPLIER_W-1:0] multiplier,
    output logic signed [     PRODUCT_W-1:0] product
);

  localparam int unsigned SLICE_W = 12;
  localparam int unsigned MULTIPLICAND_SLICES = (MULTIPLICAND_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned MULTIPLIER_SLICES = (MULTIPLIER_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned SLICED_W = MULTIPLICAND_SLICES * SLICE_W;
  localparam int unsigned PARTIAL_W = 2 * (SLICE_W + 1);
  localparam int unsigned ROW_W = SLICE_W + 1 + MULTIPLIER_W + 1;

  logic signed [SLICED_W-1:0] multiplicand_wide;
  logic [MULTIPLIER_SLICES*SLICE_W-1:0] multiplier_wide;
  logic signed [SLICE_W:0] multiplicand_slice[MULTIPLICAND_SLICES];
  logic signed [SLICE_W:0] multiplier_slice[MULTIPLIER_SLICES];
  logic signed [PARTIAL_W-1:0] partial_q[MULTIPLICAND_SLICES][MULTIPLIER_SLICES];
  logic signed [ROW_W-1:0] row[MULTIPLICAND_SLICES];
  logic signed [ROW_W-1:0] row_q[MULTIPLICAND_SLICES];
  logic signed [PRODUCT_W-1:0] sum;

  // Cut both operands into slices, the top multiplicand slice keeps the sign
  assign multiplicand_wide = SLICED_W'(multiplicand);
  assign multiplier_wide   = (MULTIPLIER_SLICES * SLICE_W)'(multiplier);

  for (genvar slice = 0; slice < MULTIPLICAND_SLICES; slice++) begin : g_multiplicand
    if (slice == MULTIPLICAND_SLICES - 1) begin : g_top
      assign multiplicand_slice[slice] = $signed(
          {multiplicand_wide[SLICED_W-1], multiplicand_wide[slice*SLICE_W+:SLICE_W]}
      );
    end else begin : g_low
      assign multiplicand_slice[slice] = $signed({1'b0, multiplicand_wide[slice*SLICE_W+:SLICE_W]});
    end
  end

  for (genvar slice = 0; slice < MULTIPLIER_SLICES; slice++) begin : g_multiplier
    assign multiplier_slice[slice] = $signed({1'b0, multiplier_wide[slice*SLICE_W+:SLICE_W]});
  end

  // Multiply the slices
  always_ff @(posedge clk) begin
    for (int high = 0; high < MULTIPLICAND_SLICES; high++) begin
      for (int low = 0; low < MULTIPLIER_SLICES; low++) begin
        partial_q[high][low] <= multiplicand_slice[high] * multiplier_slice[low];
      end
    end
  end

  // Add the partial products of each multiplicand slice
  always_comb begin
    for (int high = 0; high < MULTIPLICAND_SLICES; high++) begin
      row[high] = '0;
      for (int low = 0; low < MULTIPLIER_SLICES; low++) begin
        row[high] = row[high] + (ROW_W'(partial_q[high][low]) <<< (SLICE_W * low));
      end
    end
  end

  always_ff @(posedge clk) begin
    row_q <= row;
  end

  // Add the rows
  always_comb begin
    sum = '0;
    for (int high = 0; high < MULTIPLICAND_SLICES; high++) begin
      sum = sum + (PRODUCT_W'(row_q[high]) <<< (SLICE_W * high));
    end
  end

  always_ff @(posedge clk) begin
    product <= sum;
  end

endmodule
