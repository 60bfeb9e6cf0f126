// Merge unit checker

module thy_coin_merge_chk
  import thy_coin_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic    [N_STREAMS-1:0][TIME_W-1:0] leaf_bound,
    input logic                                merged_valid,
    input single_t                             merged_single,
    input logic    [   TIME_W-1:0]             merged_bound,
    input logic                                prompt_ready,
    input logic                                delay_ready,
    input logic                                count_merged,
    input logic                                merge_busy,
    input logic                                stage_valid,
    input logic                                out_full
);

  // Cycles for a change of the leaf bounds to reach the closing bound
  localparam int unsigned SETTLE = TREE_DEPTH + 2;
  localparam int unsigned QUIET_W = $clog2(SETTLE + 1);

  logic    [N_STREAMS-1:0][TIME_W-1:0] leaf_last;
  logic    [N_STREAMS-1:0]             leaf_fell;
  logic    [N_STREAMS-1:0]             leaf_above;
  logic    [  QUIET_W-1:0]             quiet;
  logic                                settled;
  logic                                take;
  logic                                last_valid;
  logic    [   TIME_W-1:0]             last_time;
  logic    [ STREAM_W-1:0]             last_stream;
  logic                                take_early;
  logic                                in_order;
  logic                                single_above;
  logic    [   TIME_W-1:0]             bound_last;
  logic                                bound_fell;
  logic                                offered_last;
  single_t                             single_last;

  function automatic logic time_before(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  // True when two times lie 2**38 or more apart, which only a reload to a new time base causes
  function automatic logic time_jump(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] difference;
    difference = a - b;
    return difference[TIME_W-1] != difference[TIME_W-2];
  endfunction

  assign take = merged_valid && prompt_ready && delay_ready;

  // Flag a leaf bound that falls or jumps, which only a reload of the floors may cause
  always_ff @(posedge clk) begin
    leaf_last <= leaf_bound;
  end

  for (genvar stream = 0; stream < N_STREAMS; stream++) begin : g_leaf
    assign leaf_fell[stream] = time_before(
        leaf_bound[stream], leaf_last[stream]
    ) || time_jump(
        leaf_bound[stream], leaf_last[stream]
    );
    assign leaf_above[stream] = !time_before(leaf_bound[stream], merged_bound);
  end

  // Count quiet cycles since reset or the last fall
  always_ff @(posedge clk) begin
    if (!rst_n || (|leaf_fell)) begin
      quiet <= '0;
    end else if (quiet != QUIET_W'(SETTLE)) begin
      quiet <= quiet + 1'b1;
    end
  end

  assign settled = (quiet == QUIET_W'(SETTLE)) && !(|leaf_fell);

  // Remember the last single taken, forgotten at a reload
  always_ff @(posedge clk) begin
    if (!rst_n || (|leaf_fell)) begin
      last_valid <= 1'b0;
    end else if (take) begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      last_time   <= merged_single.time_ext;
      last_stream <= merged_single.stream;
    end
  end

  assign take_early = time_before(merged_single.time_ext, last_time);
  assign in_order = !take_early
      && ((merged_single.time_ext != last_time) || (merged_single.stream >= last_stream));

  // Keep the closing bound and an offer not taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered_last <= 1'b0;
    end else begin
      offered_last <= merged_valid && !take;
    end
  end

  always_ff @(posedge clk) begin
    bound_last  <= merged_bound;
    single_last <= merged_single;
  end

  assign single_above = !time_before(merged_single.time_ext, merged_bound);
  assign bound_fell   = time_before(merged_bound, bound_last);

  // Merged order
  a_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) take && last_valid |-> in_order);

  // Closing bound
  a_bound_below_single :
  assert property (@(posedge clk) disable iff (!rst_n) merged_valid |-> single_above);

  a_bound_rises :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> !bound_fell);

  a_bound_below_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> (&leaf_above));

  // Output handshake
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    offered_last |-> merged_valid && (merged_single == single_last));

  a_count_merged :
  assert property (@(posedge clk) disable iff (!rst_n) count_merged == take);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) merged_valid || stage_valid |-> merge_busy);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> !out_full);

endmodule

bind thy_coin_merge thy_coin_merge_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .leaf_bound   (leaf.bound),
    .merged_valid (merged.valid),
    .merged_single(merged.single),
    .merged_bound (merged.bound),
    .prompt_ready (merged.prompt_ready),
    .delay_ready  (merged.delay_ready),
    .count_merged (count.merged),
    .merge_busy   (count.merge_busy),
    .stage_valid  (stage_valid),
    .out_full     (shifted_held[OUT_SLOTS-1])
);
