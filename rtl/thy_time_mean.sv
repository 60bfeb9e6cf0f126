// Mean of the earliest stamps

module thy_time_mean
  import thy_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  logic [      LANES-1:0][STAMP_W-1:0] in_key,
    input  logic [KEY_COUNT_W-1:0]              in_count,
    input  logic [    STAMP_W-1:0]              in_reference,
    output logic                                out_valid,
    output logic [    STAMP_W-1:0]              out_time,
    output logic                                out_time_valid
);

  localparam int unsigned SUM_W = STAMP_W + 2;
  localparam int unsigned THIRD_IN_W = STAMP_W + 1;
  localparam int unsigned THIRD_SHIFT = 24;
  localparam int unsigned SPLIT = 12;
  localparam logic [STAMP_W-1:0] KEY_BIAS = STAMP_W'(1) << (STAMP_W - 1);

  // 5592406 / 2**24 is one third rounded up, split in two halves for the multipliers
  localparam logic [THIRD_SHIFT-1:0] THIRD = THIRD_SHIFT'(5592406);
  localparam logic [SPLIT-1:0] THIRD_LOW = THIRD[SPLIT-1:0];
  localparam logic [SPLIT-1:0] THIRD_HIGH = THIRD[THIRD_SHIFT-1:SPLIT];

  // Spread from the earliest key
  logic                                m1_valid;
  logic [KEY_COUNT_W-1:0]              m1_count;
  logic [    STAMP_W-1:0]              m1_start;
  logic [      LANES-2:0][STAMP_W-1:0] m1_spread;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m1_valid <= 1'b0;
    end else begin
      m1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      m1_count <= in_count;
      m1_start <= (in_key[0] ^ KEY_BIAS) + in_reference;
      for (int j = 1; j < LANES; j++) begin
        m1_spread[j-1] <= (in_count > KEY_COUNT_W'(j)) ? in_key[j] - in_key[0] : '0;
      end
    end
  end

  // Sum the spread
  logic                   m2_valid;
  logic [KEY_COUNT_W-1:0] m2_count;
  logic [    STAMP_W-1:0] m2_start;
  logic [      SUM_W-1:0] m2_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m2_valid <= 1'b0;
    end else begin
      m2_valid <= m1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (m1_valid) begin
      m2_count <= m1_count;
      m2_start <= m1_start;
      m2_sum   <= SUM_W'(m1_spread[0]) + SUM_W'(m1_spread[1]) + SUM_W'(m1_spread[2]);
    end
  end

  // Add the rounding terms
  logic                   m3_valid;
  logic [KEY_COUNT_W-1:0] m3_count;
  logic [    STAMP_W-1:0] m3_start;
  logic [      SUM_W-1:0] m3_plus_one;
  logic [      SUM_W-1:0] m3_plus_two;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m3_valid <= 1'b0;
    end else begin
      m3_valid <= m2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (m2_valid) begin
      m3_count    <= m2_count;
      m3_start    <= m2_start;
      m3_plus_one <= m2_sum + SUM_W'(1);
      m3_plus_two <= m2_sum + SUM_W'(2);
    end
  end

  // Halve, quarter and multiply for the third
  localparam int unsigned PRODUCT_W = THIRD_IN_W + SPLIT;

  logic                   m4_valid;
  logic [KEY_COUNT_W-1:0] m4_count;
  logic [    STAMP_W-1:0] m4_start;
  logic [    STAMP_W-1:0] m4_half;
  logic [    STAMP_W-1:0] m4_quarter;
  logic [  PRODUCT_W-1:0] m4_third_low;
  logic [  PRODUCT_W-1:0] m4_third_high;
  logic [ THIRD_IN_W-1:0] third_in;

  // Three keys spread less than 2**21, so the top sum bit is zero here
  assign third_in = m3_plus_one[THIRD_IN_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m4_valid <= 1'b0;
    end else begin
      m4_valid <= m3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (m3_valid) begin
      m4_count      <= m3_count;
      m4_start      <= m3_start;
      m4_half       <= STAMP_W'(m3_plus_one >> 1);
      m4_quarter    <= STAMP_W'(m3_plus_two >> 2);
      m4_third_low  <= PRODUCT_W'(third_in) * PRODUCT_W'(THIRD_LOW);
      m4_third_high <= PRODUCT_W'(third_in) * PRODUCT_W'(THIRD_HIGH);
    end
  end

  // Pick the mean offset
  localparam int unsigned FULL_W = PRODUCT_W + SPLIT;

  logic                   m5_valid;
  logic [KEY_COUNT_W-1:0] m5_count;
  logic [    STAMP_W-1:0] m5_start;
  logic [    STAMP_W-1:0] m5_offset;
  logic [     FULL_W-1:0] third_full;
  logic [    STAMP_W-1:0] third;

  assign third_full = FULL_W'(m4_third_low) + (FULL_W'(m4_third_high) << SPLIT);
  assign third      = STAMP_W'(third_full >> THIRD_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m5_valid <= 1'b0;
    end else begin
      m5_valid <= m4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (m4_valid) begin
      m5_count <= m4_count;
      m5_start <= m4_start;
      case (m4_count)
        KEY_COUNT_W'(2): m5_offset <= m4_half;
        KEY_COUNT_W'(3): m5_offset <= third;
        KEY_COUNT_W'(4): m5_offset <= m4_quarter;
        default: m5_offset <= '0;
      endcase
    end
  end

  // Add back to the earliest stamp
  logic               m6_valid;
  logic [STAMP_W-1:0] m6_time;
  logic               m6_time_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m6_valid <= 1'b0;
    end else begin
      m6_valid <= m5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (m5_valid) begin
      m6_time_valid <= m5_count != '0;
      m6_time       <= (m5_count != '0) ? m5_start + m5_offset : '0;
    end
  end

  assign out_valid      = m6_valid;
  assign out_time       = m6_time;
  assign out_time_valid = m6_time_valid;

endmodule
