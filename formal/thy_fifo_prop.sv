// FIFO order and occupancy proof

module thy_fifo_prop #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] wdata,
    input logic             pop,
    input logic             mark,
    input logic [WIDTH-1:0] pick
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef enum logic [1:0] {
    TRACK_WAIT,
    TRACK_HELD,
    TRACK_DONE
  } track_e;

  logic [WIDTH-1:0] tracked;
  logic [WIDTH-1:0] push_data;
  logic [WIDTH-1:0] rdata;
  logic empty;
  logic full;
  logic [COUNT_W-1:0] count;
  logic pushed;
  logic popped;
  logic mark_push;
  logic [COUNT_W-1:0] model_count;
  logic [COUNT_W-1:0] ahead_q;
  track_e track_q;

  // Pick the tracked value at reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= pick;
    end
  end

  // Keep every other pushed value away from the tracked one
  assign mark_push = mark && (track_q == TRACK_WAIT);
  assign push_data = mark_push ? tracked : (wdata == tracked) ? wdata ^ WIDTH'(1) : wdata;

  thy_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push),
      .wdata(push_data),
      .pop  (pop),
      .rdata(rdata),
      .empty(empty),
      .full (full),
      .count(count)
  );

  // Push and pop only count when the flags allow them
  assign pushed = push && !full;
  assign popped = pop && !empty;

  // Model the occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else if (pushed && !popped) begin
      model_count <= model_count + 1'b1;
    end else if (popped && !pushed) begin
      model_count <= model_count - 1'b1;
    end
  end

  // Count the entries still in front of the tracked value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q <= TRACK_WAIT;
      ahead_q <= '0;
    end else begin
      unique case (track_q)
        TRACK_WAIT: begin
          if (mark_push && pushed) begin
            track_q <= TRACK_HELD;
            ahead_q <= model_count - COUNT_W'(popped);
          end
        end
        TRACK_HELD: begin
          if (popped && ahead_q == '0) begin
            track_q <= TRACK_DONE;
          end else if (popped) begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
        default: begin
        end
      endcase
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

  // Occupancy and flags
  always_comb begin
    if (reset_seen && rst_n) begin
      p_bound : assert (model_count <= COUNT_W'(DEPTH));
      p_count : assert (count == model_count);
      p_full : assert (full == (model_count == COUNT_W'(DEPTH)));
      p_empty : assert (empty == (model_count == '0));
    end
  end

  // Tracked value leaves once, in order
  always_comb begin
    if (reset_seen && rst_n) begin
      p_held : assert (track_q != TRACK_HELD || ahead_q < model_count);
      p_in_turn :
      assert (!(popped && rdata == tracked) || (track_q == TRACK_HELD && ahead_q == '0));
      p_not_lost : assert (!(popped && track_q == TRACK_HELD && ahead_q == '0) || rdata == tracked);
    end
  end

`else

  // Occupancy and flags
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) model_count <= COUNT_W'(DEPTH));

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count);

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == (model_count == COUNT_W'(DEPTH)));

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (model_count == '0));

  // Tracked value leaves once, in order
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_q == TRACK_HELD |-> ahead_q < model_count);

  a_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      popped && rdata == tracked |-> track_q == TRACK_HELD && ahead_q == '0);

  a_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      popped && track_q == TRACK_HELD && ahead_q == '0 |-> rdata == tracked);

  // Reach the interesting cases
  c_tracked_out :
  cover property (@(posedge clk) disable iff (!rst_n)
      popped && track_q == TRACK_HELD && ahead_q == COUNT_W'(0) && full);

`endif

endmodule
