// Merge node checker

module thy_coin_merge_node_chk
  import thy_coin_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                left_valid,
    input logic [  TIME_W-1:0] left_time,
    input logic [  TIME_W-1:0] left_bound,
    input logic                left_pop,
    input logic                right_valid,
    input logic [  TIME_W-1:0] right_time,
    input logic [  TIME_W-1:0] right_bound,
    input logic                right_pop,
    input logic                out_valid,
    input logic [  TIME_W-1:0] out_time,
    input logic [  TIME_W-1:0] out_bound,
    input logic                out_pop,
    input logic                push,
    input logic [  TIME_W-1:0] push_time,
    input logic [STREAM_W-1:0] push_stream,
    input logic                full
);

  logic [         2:0] age;
  logic [  TIME_W-1:0] left_view;
  logic [  TIME_W-1:0] right_view;
  logic [  TIME_W-1:0] out_view;
  logic [  TIME_W-1:0] left_last;
  logic [  TIME_W-1:0] right_last;
  logic [  TIME_W-1:0] bound_last;
  logic [  TIME_W-1:0] view_last;
  logic                left_fell;
  logic                right_fell;
  logic                side_fell;
  logic [         1:0] fell_last;
  logic                left_clear;
  logic                right_clear;
  logic                last_valid;
  logic [  TIME_W-1:0] last_time;
  logic [STREAM_W-1:0] last_stream;
  logic                push_early;
  logic                in_order;
  logic                bound_fell;
  logic                view_fell;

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

  assign left_view = left_valid ? left_time : left_bound;
  assign right_view = right_valid ? right_time : right_bound;
  assign out_view = out_valid ? out_time : out_bound;
  assign left_clear = !time_before(right_view, left_time);
  assign right_clear = time_before(right_time, left_view);

  // Count cycles since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (age != '1) begin
      age <= age + 3'd1;
    end
  end

  // Keep the views of the last cycle
  always_ff @(posedge clk) begin
    left_last  <= left_view;
    right_last <= right_view;
    bound_last <= out_bound;
    view_last  <= out_view;
  end

  // Flag a side view that falls or jumps, which only a reload of the floors may cause
  assign left_fell  = time_before(left_view, left_last) || time_jump(left_view, left_last);
  assign right_fell = time_before(right_view, right_last) || time_jump(right_view, right_last);
  assign side_fell  = (age == '0) || left_fell || right_fell;
  assign bound_fell = time_before(out_bound, bound_last);
  assign view_fell  = time_before(out_view, view_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fell_last <= '1;
    end else begin
      fell_last <= {fell_last[0], side_fell};
    end
  end

  // Remember the last key pushed, forgotten when a side view falls
  always_ff @(posedge clk) begin
    if (!rst_n || side_fell) begin
      last_valid <= 1'b0;
    end else if (push) begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      last_time   <= push_time;
      last_stream <= push_stream;
    end
  end

  assign push_early = time_before(push_time, last_time);
  assign in_order   = !push_early && ((push_time != last_time) || (push_stream >= last_stream));

  // FIFO
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> out_valid);

  // Pops
  a_left_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) left_pop |-> left_valid);

  a_right_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) right_pop |-> right_valid);

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(left_pop && right_pop));

  a_left_pop_safe :
  assert property (@(posedge clk) disable iff (!rst_n) left_pop |-> left_clear);

  a_right_pop_safe :
  assert property (@(posedge clk) disable iff (!rst_n) right_pop |-> right_clear);

  a_left_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    left_valid && left_clear && !full |-> left_pop);

  a_right_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    right_valid && right_clear && !full |-> right_pop);

  // Keys leave in time order, and in stream order on equal times
  a_push_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && last_valid && !side_fell |-> in_order);

  // Bounds only rise while the side views do
  a_bound_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
    (age >= 3'd3) && !fell_last[0] |-> !bound_fell);

  a_view_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
    (age >= 3'd4) && (fell_last == '0) |-> !view_fell);

endmodule

bind thy_coin_merge_node thy_coin_merge_node_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .left_valid (left_valid),
    .left_time  (left_key.time_ext),
    .left_bound (left_bound),
    .left_pop   (left_pop),
    .right_valid(right_valid),
    .right_time (right_key.time_ext),
    .right_bound(right_bound),
    .right_pop  (right_pop),
    .out_valid  (out_valid),
    .out_time   (out_key.time_ext),
    .out_bound  (out_bound),
    .out_pop    (out_pop),
    .push       (push),
    .push_time  (push_key.time_ext),
    .push_stream(push_key.stream),
    .full       (held[NODE_DEPTH-1])
);
