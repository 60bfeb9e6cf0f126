// Round-robin arbiter

module thy_coin_arb #(
    parameter  int unsigned WIDTH   = 2,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  WIDTH-1:0] request,
    output logic [  WIDTH-1:0] grant,
    output logic               grant_valid,
    output logic [INDEX_W-1:0] grant_index
);

  logic [WIDTH-1:0] after_last_q;
  logic [WIDTH-1:0] masked;
  logic [WIDTH-1:0] masked_below;
  logic [WIDTH-1:0] request_below;
  logic             masked_any;

  // Mark every bit above a set bit, in log depth
  function automatic logic [WIDTH-1:0] above_any(input logic [WIDTH-1:0] bits);
    logic [WIDTH-1:0] span;
    span = bits << 1;
    for (int step = 1; step < int'(WIDTH); step = step * 2) begin
      span = span | (span << step);
    end
    return span;
  endfunction

  // Pick the first request after the last grant, else the first request
  assign masked = request & after_last_q;
  assign masked_below = above_any(masked);
  assign request_below = above_any(request);
  assign masked_any = |masked;
  assign grant = masked_any ? (masked & ~masked_below) : (request & ~request_below);
  assign grant_valid = |request;

  // Encode the grant
  always_comb begin
    grant_index = '0;
    for (int index = 0; index < int'(WIDTH); index++) begin
      if (grant[index]) begin
        grant_index = grant_index | INDEX_W'(index);
      end
    end
  end

  // Remember which requests follow the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last_q <= '1;
    end else if (grant_valid) begin
      after_last_q <= masked_any ? masked_below : request_below;
    end
  end

endmodule
