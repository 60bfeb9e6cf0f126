// Merge node order, conservation and progress proof

module thy_coin_merge_node_prop
  import thy_coin_pkg::*;
#(
    parameter int unsigned VALUE_W   = 6,
    parameter int unsigned STALL_MAX = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] load,
    input logic [        3:0] raise,
    input logic [        3:0] dip,
    input logic [        3:0] step,
    input logic [ SLOT_W-1:0] slot_pick,
    input logic               mark,
    input logic               drain,
    input logic [VALUE_W-1:0] start
);

  localparam int unsigned STEP_W = 2;
  localparam int unsigned STUCK_MAX = STALL_MAX + 1;
  localparam int unsigned COUNT_W = $clog2(NODE_DEPTH + 1);
  localparam logic [SLOT_W-1:0] MARK_SLOT = '1;

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [VALUE_W:0] sum_t;

  localparam sum_t SUM_HIGH = sum_t'(2 ** (VALUE_W - 1) - 1);
  localparam sum_t SUM_LOW = -sum_t'(2 ** (VALUE_W - 1));

  typedef enum logic [1:0] {
    TRACK_WAIT,
    TRACK_HELD,
    TRACK_DONE
  } track_e;

  // Widen a small signed value to a time, so the values around zero cross the time wrap
  function automatic logic [TIME_W-1:0] time_of(input value_t value);
    return {{(TIME_W - VALUE_W) {value[VALUE_W-1]}}, value};
  endfunction

  // Move a value up or down, held inside its range
  function automatic value_t raised(input value_t value, input logic [STEP_W-1:0] amount);
    sum_t sum;
    sum = sum_t'(value) + sum_t'({1'b0, amount});
    return (sum > SUM_HIGH) ? value_t'(SUM_HIGH) : value_t'(sum);
  endfunction

  function automatic value_t lowered(input value_t value, input logic [STEP_W-1:0] amount);
    sum_t sum;
    sum = sum_t'(value) - sum_t'({1'b0, amount});
    return (sum < SUM_LOW) ? value_t'(SUM_LOW) : value_t'(sum);
  endfunction

  // Time order of two times on the wrapping time line
  function automatic logic time_before(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  logic   [       1:0]             head_valid;
  value_t [       1:0]             head_value;
  logic   [       1:0][SLOT_W-1:0] head_slot;
  value_t [       1:0]             limit;
  value_t [       1:0]             bound_value;
  logic   [       1:0]             pop;
  logic                            mark_used;
  logic                            mark_now;
  logic   [       1:0]             loading;
  key_t   [       1:0]             side_key;
  logic   [       1:0][TIME_W-1:0] side_bound;

  logic                            out_valid;
  key_t                            out_key;
  logic   [TIME_W-1:0]             out_bound;
  logic                            out_pop;

  // Hold each head until popped, with keys rising on a side and the bound below them
  assign mark_now = mark && !mark_used;

  for (genvar side = 0; side < 2; side++) begin : g_side
    assign loading[side] = load[side] && (!head_valid[side] || pop[side]);
    assign bound_value[side] = lowered(limit[side], dip[2*side+:2]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_valid[side] <= 1'b0;
        limit[side] <= value_t'(start);
      end else begin
        if (loading[side]) begin
          head_valid[side] <= 1'b1;
          head_value[side] <= raised(limit[side], step[2*side+:2]);
          limit[side] <= raised(limit[side], step[2*side+:2]);
        end else if (pop[side]) begin
          head_valid[side] <= 1'b0;
        end else if (!head_valid[side]) begin
          limit[side] <= raised(limit[side], raise[2*side+:2]);
        end
      end
    end

    // Tag exactly one key with the marked slot and keep it off every other key
    always_ff @(posedge clk) begin
      if (loading[side]) begin
        if (mark_now && (side == 0 || !loading[0])) begin
          head_slot[side] <= MARK_SLOT;
        end else begin
          head_slot[side] <= (slot_pick == MARK_SLOT) ? '0 : slot_pick;
        end
      end
    end

    assign side_key[side].time_ext = time_of(head_value[side]);
    assign side_key[side].stream = STREAM_W'(side);
    assign side_key[side].slot = head_slot[side];
    assign side_bound[side] = time_of(bound_value[side]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_used <= 1'b0;
    end else if (mark_now && (loading != '0)) begin
      mark_used <= 1'b1;
    end
  end

  thy_coin_merge_node u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .left_valid (head_valid[0]),
      .left_key   (side_key[0]),
      .left_bound (side_bound[0]),
      .left_pop   (pop[0]),
      .right_valid(head_valid[1]),
      .right_key  (side_key[1]),
      .right_bound(side_bound[1]),
      .right_pop  (pop[1]),
      .out_valid  (out_valid),
      .out_key    (out_key),
      .out_bound  (out_bound),
      .out_pop    (out_pop)
  );

  // Drain the output, stalled for at most STALL_MAX cycles in a row
  logic [1:0] stall;

  assign out_pop = out_valid && (drain || (stall == 2'(STALL_MAX)));

  always_ff @(posedge clk) begin
    if (!rst_n || !out_valid || out_pop) begin
      stall <= '0;
    end else begin
      stall <= stall + 1'b1;
    end
  end

  // Count the keys held and place the marked one
  logic                 push;
  key_t                 push_key;
  logic   [COUNT_W-1:0] model_count;
  logic   [COUNT_W-1:0] ahead;
  track_e               track;
  key_t                 tracked;

  assign push = pop[0] || pop[1];
  assign push_key = pop[0] ? side_key[0] : side_key[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      model_count <= model_count + COUNT_W'(push) - COUNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track <= TRACK_WAIT;
      ahead <= '0;
    end else begin
      unique case (track)
        TRACK_WAIT: begin
          if (push && push_key.slot == MARK_SLOT) begin
            track <= TRACK_HELD;
            ahead <= model_count - COUNT_W'(out_pop);
          end
        end
        TRACK_HELD: begin
          if (out_pop && ahead == '0) begin
            track <= TRACK_DONE;
          end else if (out_pop) begin
            ahead <= ahead - 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (push && push_key.slot == MARK_SLOT) begin
      tracked <= push_key;
    end
  end

  // Keep the last key out
  logic                last_valid;
  logic [  TIME_W-1:0] last_time;
  logic [STREAM_W-1:0] last_stream;
  logic                in_order;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (out_pop) begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_pop) begin
      last_time   <= out_key.time_ext;
      last_stream <= out_key.stream;
    end
  end

  assign in_order = !last_valid || (!time_before(
      out_key.time_ext, last_time
  ) && ((out_key.time_ext != last_time) || (out_key.stream >= last_stream)));

  // Count cycles in which a head is clear to leave and none does
  logic       left_clear;
  logic       right_clear;
  logic       clear;
  logic [2:0] stuck;

  assign left_clear = head_valid[0] && (head_valid[1] || (bound_value[1] >= head_value[0]));
  assign right_clear = head_valid[1] && (head_valid[0] || (bound_value[0] > head_value[1]));
  assign clear = left_clear || right_clear;

  always_ff @(posedge clk) begin
    if (!rst_n || !clear || push) begin
      stuck <= '0;
    end else begin
      stuck <= stuck + 1'b1;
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

  // Pops
  always_comb begin
    if (reset_seen && rst_n) begin
      p_left_held : assert (!pop[0] || head_valid[0]);
      p_right_held : assert (!pop[1] || head_valid[1]);
      p_one_pop : assert (!(pop[0] && pop[1]));
    end
  end

  // Order by time, then input
  always_comb begin
    if (reset_seen && rst_n) begin
      p_order : assert (!out_pop || in_order);
    end
  end

  // Every key leaves once
  always_comb begin
    if (reset_seen && rst_n) begin
      p_bound : assert (model_count <= COUNT_W'(NODE_DEPTH));
      p_valid : assert (out_valid == (model_count != '0));
      p_held : assert (track != TRACK_HELD || ahead < model_count);
      p_in_turn :
      assert (!(out_pop && out_key.slot == MARK_SLOT) || (track == TRACK_HELD && ahead == '0));
      p_not_lost : assert (!(out_pop && track == TRACK_HELD && ahead == '0) || out_key == tracked);
    end
  end

  // Progress
  always_comb begin
    if (reset_seen && rst_n) begin
      p_progress : assert (stuck < 3'(STUCK_MAX));
    end
  end

`else

  // Pops
  a_left_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop[0] |-> head_valid[0]);

  a_right_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop[1] |-> head_valid[1]);

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop[0] && pop[1]));

  // Order by time, then input
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> in_order);

  // Every key leaves once
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) model_count <= COUNT_W'(NODE_DEPTH));

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (model_count != '0));

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) track == TRACK_HELD |-> ahead < model_count);

  a_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_pop && out_key.slot == MARK_SLOT |-> track == TRACK_HELD && ahead == '0);

  a_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_pop && track == TRACK_HELD && ahead == '0 |-> out_key == tracked);

  // Progress
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) stuck < 3'(STUCK_MAX));

  // Reach the interesting cases
  c_tracked_out :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_pop && track == TRACK_HELD && ahead == '0 && model_count == COUNT_W'(NODE_DEPTH));

  c_tie :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_pop && last_valid && out_key.time_ext == last_time && out_key.stream != last_stream);

`endif

endmodule
