// Merge tree and payload read

module thy_coin_merge
  import thy_coin_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          thy_coin_leaf_if.dst    leaf,
          thy_coin_payload_if.src payload,
          thy_coin_merged_if.src  merged,
          thy_coin_count_if.merge count
);

  // Payload stage and output buffer together hold at most this many singles
  localparam int unsigned OUT_SLOTS = 3;

  // Positions at a level, counted from the leaves
  function automatic int unsigned level_count(input int unsigned level);
    return (N_STREAMS + (1 << level) - 1) >> level;
  endfunction

  logic                    root_valid;
  key_t                    root_key;
  logic    [   TIME_W-1:0] root_bound;
  logic                    root_pop;
  logic    [ TREE_DEPTH:1] level_held;
  logic                    room;
  logic                    stage_valid;
  logic    [   TIME_W-1:0] stage_time;
  logic    [ STREAM_W-1:0] stage_stream;
  single_t                 incoming;
  logic                    take;
  logic    [OUT_SLOTS-1:0] out_held;
  single_t [OUT_SLOTS-1:0] out_single;
  logic    [OUT_SLOTS-1:0] shifted_held;
  single_t [OUT_SLOTS-1:0] shifted_single;
  logic    [OUT_SLOTS-1:0] next_held;
  single_t [OUT_SLOTS-1:0] next_single;
  logic    [   TIME_W-1:0] first_time;

  // Tree, leaves at level 0 and the root at TREE_DEPTH, leaves in stream order
  for (genvar level = 0; level <= TREE_DEPTH; level++) begin : g_level
    localparam int unsigned COUNT = level_count(level);

    logic [COUNT-1:0]             valid;
    key_t [COUNT-1:0]             key;
    logic [COUNT-1:0][TIME_W-1:0] bound;
    logic [COUNT-1:0]             pop;

    if (level == TREE_DEPTH) begin : g_pop_root
      assign pop = root_pop;
    end else begin : g_pop_parent
      assign pop = g_level[level+1].g_upper.child_pop;
    end

    if (level == 0) begin : g_leaf
      assign valid = leaf.valid;
      assign key = leaf.key;
      assign bound = leaf.bound;
      assign leaf.pop = pop;
    end else begin : g_upper
      localparam int unsigned CHILDREN = level_count(level - 1);

      logic [CHILDREN-1:0] child_pop;

      for (genvar position = 0; position < COUNT; position++) begin : g_position
        localparam int unsigned LEFT = 2 * position;
        localparam int unsigned RIGHT = 2 * position + 1;

        if (RIGHT < CHILDREN) begin : g_pair
          thy_coin_merge_node u_node (
              .clk        (clk),
              .rst_n      (rst_n),
              .left_valid (g_level[level-1].valid[LEFT]),
              .left_key   (g_level[level-1].key[LEFT]),
              .left_bound (g_level[level-1].bound[LEFT]),
              .left_pop   (child_pop[LEFT]),
              .right_valid(g_level[level-1].valid[RIGHT]),
              .right_key  (g_level[level-1].key[RIGHT]),
              .right_bound(g_level[level-1].bound[RIGHT]),
              .right_pop  (child_pop[RIGHT]),
              .out_valid  (valid[position]),
              .out_key    (key[position]),
              .out_bound  (bound[position]),
              .out_pop    (pop[position])
          );
        end else begin : g_lone
          logic left_pop;
          logic right_pop;

          // Feed a lone child to both inputs, so the node only delays it. Every leaf then
          // sits TREE_DEPTH levels deep and its keys travel in step with the other bounds,
          // which keeps the tree safe when the floors fall at a reload.
          thy_coin_merge_node u_node (
              .clk        (clk),
              .rst_n      (rst_n),
              .left_valid (g_level[level-1].valid[LEFT]),
              .left_key   (g_level[level-1].key[LEFT]),
              .left_bound (g_level[level-1].bound[LEFT]),
              .left_pop   (left_pop),
              .right_valid(g_level[level-1].valid[LEFT]),
              .right_key  (g_level[level-1].key[LEFT]),
              .right_bound(g_level[level-1].bound[LEFT]),
              .right_pop  (right_pop),
              .out_valid  (valid[position]),
              .out_key    (key[position]),
              .out_bound  (bound[position]),
              .out_pop    (pop[position])
          );

          assign child_pop[LEFT] = left_pop || right_pop;
        end
      end

      assign level_held[level] = |valid;
    end
  end

  assign root_valid = g_level[TREE_DEPTH].valid[0];
  assign root_key = g_level[TREE_DEPTH].key[0];
  assign root_bound = g_level[TREE_DEPTH].bound[0];

  // Pop the root and read its payload when the output buffer is sure to have room.
  // Counting only registers keeps the units' ready out of the payload read path.
  assign room = !out_held[OUT_SLOTS-1] && !(out_held[OUT_SLOTS-2] && stage_valid);
  assign root_pop = root_valid && room;
  assign payload.read = root_pop;
  assign payload.stream = root_key.stream;
  assign payload.slot = root_key.slot;

  // Payload stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= root_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (root_pop) begin
      stage_time   <= root_key.time_ext;
      stage_stream <= root_key.stream;
    end
  end

  // Output buffer, head in slot 0
  assign take = out_held[0] && merged.prompt_ready && merged.delay_ready;
  assign incoming.time_ext = stage_time;
  assign incoming.stream = stage_stream;
  assign incoming.payload = payload.data;

  always_comb begin
    shifted_held   = out_held;
    shifted_single = out_single;
    if (take) begin
      shifted_held = out_held >> 1;
      for (int i = 0; i < OUT_SLOTS - 1; i++) begin
        shifted_single[i] = out_single[i+1];
      end
    end

    next_held   = shifted_held;
    next_single = shifted_single;
    if (stage_valid && !shifted_held[0]) begin
      next_held[0]   = 1'b1;
      next_single[0] = incoming;
    end
    for (int i = 1; i < OUT_SLOTS; i++) begin
      if (stage_valid && shifted_held[i-1] && !shifted_held[i]) begin
        next_held[i]   = 1'b1;
        next_single[i] = incoming;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_held <= '0;
    end else begin
      out_held <= next_held;
    end
  end

  always_ff @(posedge clk) begin
    out_single <= next_single;
  end

  assign merged.valid  = out_held[0];
  assign merged.single = out_single[0];

  // Closing bound from the oldest key not yet taken, or the root bound when none is held.
  // Keys leave in order, so that key is the smallest, and one cycle of delay is safe
  // because the bound only rises.
  always_comb begin
    if (out_held[0]) begin
      first_time = out_single[0].time_ext;
    end else if (stage_valid) begin
      first_time = stage_time;
    end else if (root_valid) begin
      first_time = root_key.time_ext;
    end else begin
      first_time = root_bound;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merged.bound <= '0;
    end else begin
      merged.bound <= first_time;
    end
  end

  // Counters
  assign count.merged = take;
  assign count.merge_busy = (|level_held) || stage_valid || out_held[0];

endmodule
