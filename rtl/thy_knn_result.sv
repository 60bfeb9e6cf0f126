// Mean position and neighbor tap

module thy_knn_result
  import thy_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       pass_end,
    input logic                                       final_decision,
    input logic                                       recentered,
    input logic             [KCODE_W-1:0]             kcode,
    input logic             [  K_MAX-1:0]             entry_valid,
    input logic             [  K_MAX-1:0][DIST_W-1:0] entry_distance,
    input logic             [  K_MAX-1:0][ IDX_W-1:0] entry_index,
    input logic             [  K_MAX-1:0][GRID_W-1:0] entry_gx,
    input logic             [  K_MAX-1:0][GRID_W-1:0] entry_gy,
    input logic             [  K_MAX-1:0][ DOI_W-1:0] entry_doi,
          thy_result_if.src                           result
);

  localparam int unsigned KLOG_W = $clog2(KLOG_MAX + 1);
  localparam int unsigned SUM_W = $clog2(K_MAX * GRID);
  localparam int unsigned SUM_DOI_W = $clog2(K_MAX * DOI_BINS + 1);
  localparam int unsigned DOI_NUM_W = SUM_DOI_W + DOI_FRAC_W;
  localparam int unsigned SCALE_W = 18;
  localparam int unsigned PRODUCT_W = SUM_W + SCALE_W;
  localparam logic [SCALE_W-1:0] POS_SCALE = SCALE_W'(2 * PITCH_Q);

  // The sums use twice the pitch to reach the grid-point centre, so the shift is one bit longer
  localparam int unsigned POS_SHIFT = PITCH_FRAC_W - POS_FRAC_W + 1;

  typedef logic [PRODUCT_W-1:0] product_t;
  typedef product_t [KLOG_MAX:0] round_table_t;

  // Fold the k term of the product into the rounding constant, which leaves
  // one constant multiply per axis
  function automatic round_table_t round_table();
    round_table_t table_out;
    for (int klog = 0; klog <= KLOG_MAX; klog++) begin
      table_out[klog] = product_t'((PITCH_Q << klog) + (1 << (klog + POS_SHIFT - 1)));
    end
    return table_out;
  endfunction

  localparam round_table_t POS_ROUND = round_table();

  // Sum over the counted entries
  logic [   KLOG_W-1:0] klog;
  logic [    K_MAX-1:0] counted;
  logic [    SUM_W-1:0] sum_x;
  logic [    SUM_W-1:0] sum_y;
  logic [SUM_DOI_W-1:0] sum_doi;

  assign klog = (kcode > KCODE_W'(KLOG_MAX)) ? KLOG_W'(KLOG_MAX) : KLOG_W'(kcode);

  always_comb begin
    sum_x   = '0;
    sum_y   = '0;
    sum_doi = '0;
    for (int slot = 0; slot < K_MAX; slot++) begin
      counted[slot] = entry_valid[slot] && (slot < (1 << klog));
      if (counted[slot]) begin
        sum_x   = sum_x + SUM_W'(entry_gx[slot]);
        sum_y   = sum_y + SUM_W'(entry_gy[slot]);
        sum_doi = sum_doi + SUM_DOI_W'(entry_doi[slot]);
      end
    end
  end

  // Capture the sums and the entries at the end of every pass. The next event
  // can restart the selector a few cycles after a final decision, so the tap
  // must not read the live entries.
  logic [    SUM_W-1:0] sum_x_q;
  logic [    SUM_W-1:0] sum_y_q;
  logic [SUM_DOI_W-1:0] sum_doi_q;
  logic [   KLOG_W-1:0] klog_q;

  always_ff @(posedge clk) begin
    if (pass_end) begin
      sum_x_q <= sum_x;
      sum_y_q <= sum_y;
      sum_doi_q <= sum_doi;
      klog_q <= klog;
      result.quality <= entry_distance[0];
      result.nearest <= entry_index[0];
      result.recentered <= recentered;
      result.kcode <= kcode;
      result.entry_valid <= entry_valid;
      result.entry_dist <= entry_distance;
      result.entry_index <= entry_index;
    end
  end

  // Scale to Q8.8 mm
  product_t                 product_x_q;
  product_t                 product_y_q;
  logic     [DOI_NUM_W-1:0] doi_num_q;
  logic                     final_q;

  always_ff @(posedge clk) begin
    product_x_q <= product_t'(sum_x_q) * product_t'(POS_SCALE);
    product_y_q <= product_t'(sum_y_q) * product_t'(POS_SCALE);
    doi_num_q   <= {sum_doi_q, DOI_FRAC_W'((1 << klog_q) >> 1)};
  end

  // Round and divide by k
  always_ff @(posedge clk) begin
    result.pos_x <= POS_W'((product_x_q + POS_ROUND[klog_q]) >> (int'(klog_q) + POS_SHIFT));
    result.pos_y <= POS_W'((product_y_q + POS_ROUND[klog_q]) >> (int'(klog_q) + POS_SHIFT));
    result.doi   <= DOI_MEAN_W'(doi_num_q >> klog_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_q <= 1'b0;
      result.valid <= 1'b0;
    end else begin
      final_q <= final_decision;
      result.valid <= final_q;
    end
  end

endmodule
