// Distance adder tree

module thy_dist_tree
  import thy_pkg::*;
(
    input  logic                        clk,
    input  logic [  N_CH-1:0][SQ_W-1:0] square,
    output logic [DIST_W-1:0]           distance
);

  localparam int unsigned LEAVES = 1 << TREE_LEVELS;

  // Pad the lanes to a power of two with zero leaves, which synthesis removes
  for (genvar level = 0; level <= TREE_LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;
    localparam int unsigned NODE_W = SQ_W + level;

    logic [NODES-1:0][NODE_W-1:0] node;

    if (level == 0) begin : g_leaf
      for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_node
        if (leaf < N_CH) begin : g_lane
          assign node[leaf] = square[leaf];
        end else begin : g_pad
          assign node[leaf] = '0;
        end
      end
    end else begin : g_add
      logic [NODES-1:0][NODE_W-1:0] sum;

      for (genvar pair = 0; pair < NODES; pair++) begin : g_node
        assign sum[pair] = NODE_W'(g_level[level-1].node[2*pair])
            + NODE_W'(g_level[level-1].node[2*pair+1]);
      end

      // Register after every second level and after the root
      if ((level % 2 == 0) || (level == TREE_LEVELS)) begin : g_reg
        always_ff @(posedge clk) begin
          node <= sum;
        end
      end else begin : g_comb
        assign node = sum;
      end
    end
  end

  assign distance = DIST_W'(g_level[TREE_LEVELS].node[0]);

endmodule
