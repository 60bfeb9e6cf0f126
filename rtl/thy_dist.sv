// Squared distance pipeline

module thy_dist
  import thy_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          thy_query_if.dst query,
          thy_pat_if.dst   pat,
          thy_cand_if.src  cand
);

  localparam int unsigned DIFF_W = U8_W + 1;

  logic     [    N_CH-1:0][U8_W-1:0] staged_query;
  logic     [    N_CH-1:0]           staged_mask;
  logic     [    N_CH-1:0][U8_W-1:0] active_query;
  logic     [    N_CH-1:0]           active_mask;
  logic                              swap;
  logic     [    N_CH-1:0][U8_W-1:0] lane_query;
  logic     [    N_CH-1:0]           lane_mask;
  logic     [    N_CH-1:0][SQ_W-1:0] square_q;
  logic     [LAT_DIST-1:0]           valid_q;
  thy_tag_t                          tag_q        [LAT_DIST];

  // Stage the next query
  always_ff @(posedge clk) begin
    if (query.valid) begin
      staged_query <= query.query;
      staged_mask  <= query.mask;
    end
  end

  // Activate it with the first pattern of the event
  assign swap = pat.valid && pat.tag.first_event;
  assign query.load = swap;

  always_ff @(posedge clk) begin
    if (swap) begin
      active_query <= staged_query;
      active_mask  <= staged_mask;
    end
  end

  assign lane_query = swap ? staged_query : active_query;
  assign lane_mask  = swap ? staged_mask : active_mask;

  // Square each lane, a masked lane counts zero
  for (genvar lane = 0; lane < N_CH; lane++) begin : g_lane
    logic signed [  DIFF_W-1:0] diff;
    /* verilator lint_off UNUSEDSIGNAL */  // A square is at most 65,025, so the top two bits stay 0.
    logic signed [2*DIFF_W-1:0] product;
    // verilator lint_on UNUSEDSIGNAL

    assign diff = $signed({1'b0, lane_query[lane]}) - $signed({1'b0, pat.pattern[U8_W*lane+:U8_W]});
    assign product = diff * diff;

    always_ff @(posedge clk) begin
      square_q[lane] <= lane_mask[lane] ? '0 : product[SQ_W-1:0];
    end
  end

  // Sum the lanes
  thy_dist_tree u_tree (
      .clk     (clk),
      .square  (square_q),
      .distance(cand.distance)
  );

  // Carry valid and tag alongside
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAT_DIST-2:0], pat.valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= pat.tag;
    for (int stage = 1; stage < LAT_DIST; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  assign cand.valid = valid_q[LAT_DIST-1];
  assign cand.tag   = tag_q[LAT_DIST-1];

endmodule
