// Four earliest stamps of a frame

module thy_time_early
  import thy_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  logic                                in_first,
    input  logic                                in_last,
    input  logic [      LANES-1:0][STAMP_W-1:0] in_stamp,
    input  logic [      LANES-1:0]              in_hit,
    input  logic [      LANES-1:0][ SKEW_W-1:0] in_skew,
    output logic                                done,
    output logic [      LANES-1:0][STAMP_W-1:0] key,
    output logic [KEY_COUNT_W-1:0]              key_count,
    output logic [    STAMP_W-1:0]              reference
);

  // A sort entry is {no hit, key}, so lanes without a hit sort last
  localparam int unsigned ENTRY_W = STAMP_W + 1;
  localparam logic [STAMP_W-1:0] KEY_BIAS = STAMP_W'(1) << (STAMP_W - 1);
  localparam logic [ENTRY_W-1:0] EMPTY = '1;

  typedef logic [LANES-1:0][ENTRY_W-1:0] entry_set_t;

  // Order two entries
  function automatic logic [1:0][ENTRY_W-1:0] exchange(input logic [ENTRY_W-1:0] low,
                                                       input logic [ENTRY_W-1:0] high);
    logic [1:0][ENTRY_W-1:0] pair;
    if (high < low) begin
      pair[0] = high;
      pair[1] = low;
    end else begin
      pair[0] = low;
      pair[1] = high;
    end
    return pair;
  endfunction

  // Input register
  logic                          s1_valid;
  logic                          s1_first;
  logic                          s1_last;
  logic [LANES-1:0][STAMP_W-1:0] s1_stamp;
  logic [LANES-1:0]              s1_hit;
  logic [LANES-1:0][ SKEW_W-1:0] s1_skew;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_first <= 1'b0;
      s1_last  <= 1'b0;
    end else begin
      s1_valid <= in_valid;
      s1_first <= in_first;
      s1_last  <= in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_stamp <= in_stamp;
      s1_hit   <= in_hit;
      s1_skew  <= in_skew;
    end
  end

  // Apply the skew
  logic                          s2_valid;
  logic                          s2_first;
  logic                          s2_last;
  logic [LANES-1:0][STAMP_W-1:0] s2_stamp;
  logic [LANES-1:0]              s2_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_first <= 1'b0;
      s2_last  <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_first <= s1_first;
      s2_last  <= s1_last;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        s2_stamp[lane] <= s1_stamp[lane] + STAMP_W'({{(STAMP_W - SKEW_W) {s1_skew[lane][SKEW_W-1]}},
                                                      s1_skew[lane]});
      end
      s2_hit <= s1_hit;
    end
  end

  // Pick the reference stamp of the frame
  logic               ref_valid_q;
  logic [STAMP_W-1:0] ref_q;
  logic               ref_known;
  logic [STAMP_W-1:0] lowest_hit_stamp;
  logic [STAMP_W-1:0] ref_now;

  always_comb begin
    lowest_hit_stamp = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (s2_hit[lane]) begin
        lowest_hit_stamp = s2_stamp[lane];
      end
    end
  end

  assign ref_known = ref_valid_q && !s2_first;
  assign ref_now   = ref_known ? ref_q : lowest_hit_stamp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_valid_q <= 1'b0;
    end else if (s2_valid) begin
      ref_valid_q <= ref_known || (|s2_hit);
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      ref_q <= ref_now;
    end
  end

  // Form the wrap-safe keys
  logic                     s3_valid;
  logic                     s3_first;
  logic                     s3_last;
  logic       [STAMP_W-1:0] s3_ref;
  entry_set_t               s3_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_first <= 1'b0;
      s3_last  <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_first <= s2_first;
      s3_last  <= s2_last;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_ref <= ref_now;
      for (int lane = 0; lane < LANES; lane++) begin
        s3_entry[lane] <= {!s2_hit[lane], (s2_stamp[lane] - ref_now) ^ KEY_BIAS};
      end
    end
  end

  // Sort the beat, first two layers
  logic                     s4_valid;
  logic                     s4_first;
  logic                     s4_last;
  logic       [STAMP_W-1:0] s4_ref;
  entry_set_t               s4_entry;
  entry_set_t               layer_one;
  entry_set_t               layer_two;

  always_comb begin
    {layer_one[1], layer_one[0]} = exchange(s3_entry[0], s3_entry[1]);
    {layer_one[3], layer_one[2]} = exchange(s3_entry[2], s3_entry[3]);
    {layer_two[2], layer_two[0]} = exchange(layer_one[0], layer_one[2]);
    {layer_two[3], layer_two[1]} = exchange(layer_one[1], layer_one[3]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_first <= 1'b0;
      s4_last  <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
      s4_first <= s3_first;
      s4_last  <= s3_last;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_ref   <= s3_ref;
      s4_entry <= layer_two;
    end
  end

  // Sort the beat, last layer
  logic                     s5_valid;
  logic                     s5_first;
  logic                     s5_last;
  logic       [STAMP_W-1:0] s5_ref;
  entry_set_t               s5_entry;
  entry_set_t               layer_three;

  always_comb begin
    layer_three = s4_entry;
    {layer_three[2], layer_three[1]} = exchange(s4_entry[1], s4_entry[2]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
      s5_first <= 1'b0;
      s5_last  <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
      s5_first <= s4_first;
      s5_last  <= s4_last;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      s5_ref   <= s4_ref;
      s5_entry <= layer_three;
    end
  end

  // Merge into the running best four
  // Every pairwise compare runs in parallel and the ranks select the outputs, to keep
  // this one-cycle recurrence at a single compare level.
  entry_set_t               best_q;
  entry_set_t               running;
  entry_set_t               merged;
  logic                     done_q;
  logic       [STAMP_W-1:0] reference_q;

  assign running = s5_first ? {LANES{EMPTY}} : best_q;

  always_comb begin
    logic [LANES-1:0][LANES-1:0] beat_before;
    logic [LANES-1:0][2:0] rank_running;
    logic [LANES-1:0][2:0] rank_beat;
    for (int i = 0; i < LANES; i++) begin
      for (int k = 0; k < LANES; k++) begin
        beat_before[i][k] = s5_entry[k] < running[i];
      end
    end
    for (int i = 0; i < LANES; i++) begin
      rank_running[i] = 3'(i);
      rank_beat[i] = 3'(i);
      for (int k = 0; k < LANES; k++) begin
        rank_running[i] = rank_running[i] + 3'(beat_before[i][k]);
        rank_beat[i] = rank_beat[i] + 3'(!beat_before[k][i]);
      end
    end
    merged = '0;
    for (int j = 0; j < LANES; j++) begin
      for (int i = 0; i < LANES; i++) begin
        if (rank_running[i] == 3'(j)) begin
          merged[j] = merged[j] | running[i];
        end
        if (rank_beat[i] == 3'(j)) begin
          merged[j] = merged[j] | s5_entry[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= s5_valid && s5_last;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid) begin
      best_q      <= merged;
      reference_q <= s5_ref;
    end
  end

  // Frame result
  always_comb begin
    key_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      key[lane] = best_q[lane][STAMP_W-1:0];
      key_count = key_count + KEY_COUNT_W'(!best_q[lane][STAMP_W]);
    end
  end

  assign done      = done_q;
  assign reference = reference_q;

endmodule
