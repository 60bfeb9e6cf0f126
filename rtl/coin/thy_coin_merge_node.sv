// Merge tree node

module thy_coin_merge_node
  import thy_coin_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              left_valid,
    input  key_t              left_key,
    input  logic [TIME_W-1:0] left_bound,
    output logic              left_pop,
    input  logic              right_valid,
    input  key_t              right_key,
    input  logic [TIME_W-1:0] right_bound,
    output logic              right_pop,
    output logic              out_valid,
    output key_t              out_key,
    output logic [TIME_W-1:0] out_bound,
    input  logic              out_pop
);

  logic [    TIME_W-1:0] left_view;
  logic [    TIME_W-1:0] right_view;
  logic                  left_go;
  logic                  right_go;
  logic                  room;
  logic                  push;
  key_t                  push_key;
  logic [NODE_DEPTH-1:0] held;
  key_t [NODE_DEPTH-1:0] entry;
  logic [NODE_DEPTH-1:0] shifted_held;
  key_t [NODE_DEPTH-1:0] shifted_entry;
  logic [NODE_DEPTH-1:0] next_held;
  key_t [NODE_DEPTH-1:0] next_entry;

  // Signed difference compare on the wrapping time
  function automatic logic earlier(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  // Side views, the head when held and the bound otherwise
  assign left_view = left_valid ? left_key.time_ext : left_bound;
  assign right_view = right_valid ? right_key.time_ext : right_bound;

  // Pick a side, left on a tie
  assign left_go = left_valid && !earlier(right_view, left_key.time_ext);
  assign right_go = right_valid && earlier(right_key.time_ext, left_view);

  // Push only on room seen at the start of the cycle, so no ready ripples up the tree
  assign room = !held[NODE_DEPTH-1];
  assign left_pop = left_go && room;
  assign right_pop = right_go && room;
  assign push = left_pop || right_pop;
  assign push_key = left_go ? left_key : right_key;

  // Output FIFO, head in entry 0
  always_comb begin
    shifted_held  = held;
    shifted_entry = entry;
    if (out_pop) begin
      shifted_held = held >> 1;
      for (int i = 0; i < NODE_DEPTH - 1; i++) begin
        shifted_entry[i] = entry[i+1];
      end
    end

    next_held  = shifted_held;
    next_entry = shifted_entry;
    if (push && !shifted_held[0]) begin
      next_held[0]  = 1'b1;
      next_entry[0] = push_key;
    end
    for (int i = 1; i < NODE_DEPTH; i++) begin
      if (push && shifted_held[i-1] && !shifted_held[i]) begin
        next_held[i]  = 1'b1;
        next_entry[i] = push_key;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= next_held;
    end
  end

  always_ff @(posedge clk) begin
    entry <= next_entry;
  end

  // Node bound, the lower side view
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_bound <= '0;
    end else begin
      out_bound <= earlier(right_view, left_view) ? right_view : left_view;
    end
  end

  assign out_valid = held[0];
  assign out_key   = entry[0];

endmodule
