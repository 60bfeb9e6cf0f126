// Event counters and snapshot

module thy_ctrl_count
  import thy_pkg::*;
#(
    parameter int unsigned EVENT_COUNTERS = COUNTERS - 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic [EVENT_COUNTERS-1:0][COUNTER_STEP_W-1:0] step,
    input  logic [     COUNTER_W-1:0]                     in_flight,
    input  logic                                          snapshot,
    output logic [EVENT_COUNTERS-1:0][     COUNTER_W-1:0] live,
    output logic [      COUNTERS-1:0][     COUNTER_W-1:0] snapped
);

  // Running counters
  logic [EVENT_COUNTERS-1:0][COUNTER_W-1:0] count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int index = 0; index < EVENT_COUNTERS; index++) begin
        count_q[index] <= count_q[index] + 32'(step[index]);
      end
    end
  end

  assign live = count_q;

  // Copy the values that stood at the start of the access cycle
  logic [COUNTERS-1:0][COUNTER_W-1:0] snap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_q <= '0;
    end else if (snapshot) begin
      snap_q <= {in_flight, count_q};
    end
  end

  assign snapped = snap_q;

endmodule
