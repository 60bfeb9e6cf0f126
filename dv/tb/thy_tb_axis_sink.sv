// AXI4-Stream sink model

module thy_tb_axis_sink (
    input  logic   clk,
    input  longint cycle,
    output logic   tready
);
  import thy_tb_pkg::*;

  typedef struct {
    longint start;
    bit random;
    bit level;
    int percent;
    logic [31:0] seed;
  } sink_step_t;

  sink_step_t steps[$];
  bit random_seen;
  bit random_mode;
  int percent;
  logic [31:0] state;

  logic tready_next;

  initial begin
    tready = 1'b1;
    tready_next = 1'b1;
    random_seen = 1'b0;
    random_mode = 1'b0;
    percent = 100;
    state = 32'd1;
  end

  // Drive the outputs at the falling edge
  // The tasks set the next values with blocking assignments, because two
  // nonblocking assignments from one task can be committed out of order.
  always @(negedge clk) begin
    tready = tready_next;
  end

  // Queue level and random steps
  function automatic void add_level(input longint start, input bit level);
    sink_step_t step;

    step.start = start;
    step.random = 1'b0;
    step.level = level;
    step.percent = 0;
    step.seed = '0;
    steps.push_back(step);
  endfunction

  function automatic void add_random(input longint start, input int percent_ready,
                                     input logic [31:0] seed);
    sink_step_t step;

    step.start = start;
    step.random = 1'b1;
    step.level = 1'b0;
    step.percent = percent_ready;
    step.seed = seed;
    steps.push_back(step);
  endfunction

  // Drive tready for the next cycle at every edge
  // Call this just after a rising edge so that a step for the next cycle is
  // not missed.
  task automatic run();
    forever begin
      while (steps.size() != 0 && steps[0].start <= cycle + 1) begin
        sink_step_t step;

        step = steps.pop_front();
        random_mode = step.random;
        if (step.random) begin
          random_seen = 1'b1;
          percent = step.percent;
          state = (step.seed == 0) ? 32'd1 : step.seed;
        end else begin
          tready_next = step.level;
        end
      end

      if (random_mode) begin
        state = xorshift32(state);
        tready_next = (state % 100) < percent;
      end

      @(posedge clk);
    end
  endtask

endmodule
