// Merge tree order and conservation proof

module thy_coin_merge_prop
  import thy_coin_pkg::*;
#(
    parameter int unsigned VALUE_W = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic     [N_STREAMS-1:0] load,
    input logic     [N_STREAMS-1:0] raise,
    input logic     [N_STREAMS-1:0] dip,
    input logic     [N_STREAMS-1:0] step,
    input logic                     prompt_ready,
    input logic                     delay_ready,
    input payload_t                 payload_data,
    input logic     [  VALUE_W-1:0] start
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned NODES = N_STREAMS - 1;
  localparam int unsigned CAPACITY = NODES * NODE_DEPTH;

  `include "thy_coin_small_time.svh"

  // Time order of two times on the wrapping time line
  function automatic logic time_before(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  thy_coin_leaf_if leaf ();
  thy_coin_payload_if payload ();
  thy_coin_merged_if merged ();
  thy_coin_count_if count ();

  thy_coin_merge u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .leaf   (leaf),
      .payload(payload),
      .merged (merged),
      .count  (count)
  );

  assign payload.data = payload_data;
  assign merged.prompt_ready = prompt_ready;
  assign merged.delay_ready = delay_ready;

  // Hold each leaf head until popped, number its keys and keep the bound below them
  logic [N_STREAMS-1:0][ SLOT_W-1:0] in_slot;
  logic [N_STREAMS-1:0][ SLOT_W-1:0] out_slot;
  logic [N_STREAMS-1:0][COUNT_W-1:0] in_tree;

  for (genvar s = 0; s < N_STREAMS; s++) begin : g_leaf
    logic   valid_q;
    value_t value_q;
    value_t limit_q;
    logic   loading;
    logic   leaving;

    assign loading = load[s] && (!valid_q || leaf.pop[s]);
    assign leaving = payload.read && (payload.stream == STREAM_W'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
        limit_q <= value_t'(start);
      end else begin
        if (loading) begin
          valid_q <= 1'b1;
          value_q <= step[s] ? moved(limit_q, 1'b1) : limit_q;
          limit_q <= step[s] ? moved(limit_q, 1'b1) : limit_q;
        end else if (leaf.pop[s]) begin
          valid_q <= 1'b0;
        end else if (!valid_q && raise[s]) begin
          limit_q <= moved(limit_q, 1'b1);
        end
      end
    end

    // Count keys into the tree and out of the root
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_slot[s]  <= '0;
        out_slot[s] <= '0;
        in_tree[s]  <= '0;
      end else begin
        if (leaf.pop[s]) begin
          in_slot[s] <= in_slot[s] + 1'b1;
        end
        if (leaving) begin
          out_slot[s] <= out_slot[s] + 1'b1;
        end
        in_tree[s] <= in_tree[s] + COUNT_W'(leaf.pop[s]) - COUNT_W'(leaving);
      end
    end

    assign leaf.valid[s] = valid_q;
    assign leaf.key[s].time_ext = time_of(value_q);
    assign leaf.key[s].stream = STREAM_W'(s);
    assign leaf.key[s].slot = in_slot[s];
    assign leaf.bound[s] = time_of(dip[s] ? moved(limit_q, 1'b0) : limit_q);
  end

  // Gather the nodes, the two leaf-level ones first and the root last
  if (N_STREAMS != 4) begin : g_streams
    $error("the tree proof is written for four streams, not %0d", N_STREAMS);
  end

  logic [NODES-1:0][NODE_DEPTH-1:0] node_held;
  key_t [NODES-1:0][NODE_DEPTH-1:0] node_entry;
  logic [NODES-1:0][    TIME_W-1:0] node_bound;
  logic [NODES-1:0]                 node_push;
  key_t [NODES-1:0]                 node_push_key;

  for (genvar position = 0; position < 2; position++) begin : g_low
    assign node_held[position] = u_dut.g_level[1].g_upper.g_position[position].g_pair.u_node.held;
    assign node_entry[position] = u_dut.g_level[1].g_upper.g_position[position].g_pair.u_node.entry;
    assign node_bound[position] =
        u_dut.g_level[1].g_upper.g_position[position].g_pair.u_node.out_bound;
    assign node_push[position] = u_dut.g_level[1].g_upper.g_position[position].g_pair.u_node.push;
    assign node_push_key[position] =
        u_dut.g_level[1].g_upper.g_position[position].g_pair.u_node.push_key;
  end

  assign node_held[2] = u_dut.g_level[2].g_upper.g_position[0].g_pair.u_node.held;
  assign node_entry[2] = u_dut.g_level[2].g_upper.g_position[0].g_pair.u_node.entry;
  assign node_bound[2] = u_dut.g_level[2].g_upper.g_position[0].g_pair.u_node.out_bound;
  assign node_push[2] = u_dut.g_level[2].g_upper.g_position[0].g_pair.u_node.push;
  assign node_push_key[2] = u_dut.g_level[2].g_upper.g_position[0].g_pair.u_node.push_key;

  // Count the keys held in the nodes
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] tree_total;

  assign held = COUNT_W'($countones(node_held));

  always_comb begin
    tree_total = '0;
    for (int s = 0; s < N_STREAMS; s++) begin
      tree_total = tree_total + in_tree[s];
    end
  end

  // Keep the last key out of the root
  logic                root_pop;
  key_t                root_key;
  logic                last_valid;
  logic [  TIME_W-1:0] last_time;
  logic [STREAM_W-1:0] last_stream;
  logic                in_order;
  logic                in_turn;

  assign root_pop = payload.read;
  assign root_key = u_dut.root_key;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (root_pop) begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (root_pop) begin
      last_time   <= root_key.time_ext;
      last_stream <= root_key.stream;
    end
  end

  assign in_order = !last_valid || (!time_before(
      root_key.time_ext, last_time
  ) && ((root_key.time_ext != last_time) || (root_key.stream >= last_stream)));
  assign in_turn = (in_tree[root_key.stream] != '0) && (root_key.slot == out_slot[root_key.stream]);

  // Rank a key by time, then stream, valid while the time is a widened small value
  localparam int unsigned RANK_W = VALUE_W + STREAM_W;

  typedef logic [RANK_W-1:0] rank_t;

  function automatic logic [VALUE_W-1:0] level_of(input logic [TIME_W-1:0] value);
    return {~value[VALUE_W-1], value[VALUE_W-2:0]};
  endfunction

  function automatic rank_t rank_of(input key_t key);
    return {level_of(key.time_ext), key.stream};
  endfunction

  // Remember the last key pushed into each node
  logic  [NODES-1:0] pushed;
  rank_t [NODES-1:0] push_rank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
    end else begin
      pushed <= pushed | node_push;
    end
  end

  for (genvar node = 0; node < NODES; node++) begin : g_push
    always_ff @(posedge clk) begin
      if (node_push[node]) begin
        push_rank[node] <= rank_of(node_push_key[node]);
      end
    end
  end

  // Leaf heads and the least key each leaf can still present
  logic   [N_STREAMS-1:0] leaf_agrees;
  rank_t  [N_STREAMS-1:0] floor_rank;
  value_t [N_STREAMS-1:0] leaf_limit;

  for (genvar s = 0; s < N_STREAMS; s++) begin : g_floor
    assign leaf_limit[s]  = g_leaf[s].limit_q;
    assign floor_rank[s]  = {level_of(time_of(leaf_limit[s])), STREAM_W'(s)};
    assign leaf_agrees[s] = !g_leaf[s].valid_q || (g_leaf[s].value_q == g_leaf[s].limit_q);
  end

  // Keys below a node lie at or above its last push and its bound. The node bounds leave
  // reset at zero, so they only count from the second cycle.
  logic  settled;
  logic  nodes_agree;
  rank_t head;
  rank_t tail;
  rank_t last_rank;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  always_comb begin
    nodes_agree = &leaf_agrees;
    for (int node = 0; node < NODES; node++) begin
      head = rank_of(node_entry[node][0]);
      tail = rank_of(node_entry[node][1]);

      // Check the FIFO shape and order against the last push
      nodes_agree = nodes_agree && is_small(node_bound[node]);
      nodes_agree = nodes_agree && (!node_held[node][1] || node_held[node][0]);
      nodes_agree = nodes_agree && (node_held[node] == '0 || pushed[node]);
      nodes_agree = nodes_agree && (!node_held[node][0] || head <= push_rank[node]);
      nodes_agree = nodes_agree && (!node_held[node][1] || head <= tail);
      nodes_agree = nodes_agree && (!node_held[node][1] || tail == push_rank[node]);
      nodes_agree = nodes_agree &&
          (!node_held[node][0] || node_held[node][1] || head == push_rank[node]);

      // Check the leaf-level entries against their side of the root
      for (int entry = 0; entry < NODE_DEPTH; entry++) begin
        nodes_agree = nodes_agree &&
            (!node_held[node][entry] || is_small(node_entry[node][entry].time_ext));
        if (node < NODES - 1) begin
          nodes_agree = nodes_agree && (!node_held[node][entry] ||
              node_entry[node][entry].stream[STREAM_W-1] == 1'(node));
          nodes_agree = nodes_agree && (!node_held[node][entry] || !pushed[NODES-1] ||
                                        rank_of(node_entry[node][entry]) >= push_rank[NODES-1]);
        end
      end
    end

    // Check the leaves against both nodes above them
    for (int s = 0; s < N_STREAMS; s++) begin
      nodes_agree = nodes_agree && (!pushed[s/2] || floor_rank[s] >= push_rank[s/2]);
      nodes_agree = nodes_agree && (!pushed[NODES-1] || floor_rank[s] >= push_rank[NODES-1]);
      nodes_agree = nodes_agree &&
          (!settled || level_of(time_of(leaf_limit[s])) >= level_of(node_bound[s/2]));
    end

    // Check the last key out against the root
    last_rank = {level_of(last_time), last_stream};
    nodes_agree = nodes_agree && (settled || (node_held == '0 && pushed == '0 && !last_valid));
    nodes_agree = nodes_agree && (!last_valid || (is_small(last_time) && pushed[NODES-1]));
    nodes_agree = nodes_agree &&
        (!last_valid || node_held[NODES-1] == '0 || last_rank <= rank_of(node_entry[NODES-1][0]));
    nodes_agree = nodes_agree && (!last_valid || last_rank <= push_rank[NODES-1]);
  end

  // Keys of a stream sit in the tree in slot order, the root first
  logic streams_agree;

  always_comb begin
    logic [ SLOT_W-1:0] expected;
    logic [COUNT_W-1:0] found;

    streams_agree = 1'b1;
    for (int s = 0; s < N_STREAMS; s++) begin
      expected = out_slot[s];
      found = '0;
      for (int place = 0; place < 2 * NODE_DEPTH; place++) begin
        int unsigned node;
        int unsigned entry;
        node  = (place < NODE_DEPTH) ? 2 : s / 2;
        entry = place % NODE_DEPTH;
        if (node_held[node][entry] && node_entry[node][entry].stream == STREAM_W'(s)) begin
          streams_agree = streams_agree && (node_entry[node][entry].slot == expected);
          expected = expected + 1'b1;
          found = found + 1'b1;
        end
      end
      streams_agree = streams_agree && (found == in_tree[s]) && (in_slot[s] == expected);
    end
  end

`ifdef FORMAL

  logic reset_seen = 1'b0;

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    if (!reset_seen) begin
      assume (!rst_n);
    end
  end

  // Root order by time, then stream
  always_comb begin
    if (reset_seen && rst_n) begin
      p_order : assert (!root_pop || in_order);
      p_payload :
      assert (!root_pop || (payload.stream == root_key.stream && payload.slot == root_key.slot));
    end
  end

  // Every key leaves the root once
  always_comb begin
    if (reset_seen && rst_n) begin
      p_in_turn : assert (!root_pop || in_turn);
      p_held : assert (held == tree_total);
      p_capacity : assert (tree_total <= COUNT_W'(CAPACITY));
      p_nodes : assert (nodes_agree);
      p_streams : assert (streams_agree);
    end
  end

`else

  // Root order by time, then stream
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) root_pop |-> in_order);

  a_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      root_pop |-> payload.stream == root_key.stream && payload.slot == root_key.slot);

  // Every key leaves the root once
  a_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n) root_pop |-> in_turn);

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) held == tree_total);

  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) tree_total <= COUNT_W'(CAPACITY));

  // Tree bookkeeping
  a_nodes :
  assert property (@(posedge clk) disable iff (!rst_n) nodes_agree);

  a_streams :
  assert property (@(posedge clk) disable iff (!rst_n) streams_agree);

  // Reach the interesting cases
  c_tie :
  cover property (@(posedge clk) disable iff (!rst_n)
      root_pop && last_valid && root_key.time_ext == last_time && root_key.stream != last_stream);

  c_full_tree :
  cover property (@(posedge clk) disable iff (!rst_n) root_pop && held == COUNT_W'(CAPACITY));

`endif

endmodule
