// Histogrammer bank clear engine

module thy_hist_clear
  import thy_hist_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
          thy_hist_bank_if.clear       bank,
          thy_hist_clear_if.clear_side clear
);

  localparam int unsigned BURSTS_W = ADDR_W - CLEAR_SHIFT;
  localparam int unsigned OUTSTANDING_COUNT_W = $clog2(CLEAR_OUTSTANDING + 1);

  logic                           running_q;
  logic                           done_q;
  logic                           failed_q;
  logic                           burst_valid_q;
  logic [             ADDR_W-1:0] burst_addr_q;
  logic [           BURSTS_W-1:0] remaining_q;
  logic [OUTSTANDING_COUNT_W-1:0] outstanding_q;
  logic [OUTSTANDING_COUNT_W-1:0] outstanding_next;
  logic [           BURSTS_W-1:0] start_bursts;
  logic                           start;
  logic                           issued;
  logic                           more;
  logic                           finish;

  // Take a start whenever no clear runs, the done cycle included
  assign start = bank.start && !running_q;
  assign start_bursts = bank.size[ADDR_W-1:CLEAR_SHIFT];
  assign issued = burst_valid_q && clear.burst_ready;
  assign outstanding_next = outstanding_q + OUTSTANDING_COUNT_W'(issued)
      - OUTSTANDING_COUNT_W'(clear.bvalid);
  assign more = issued ? (remaining_q != BURSTS_W'(1)) : (remaining_q != '0);
  assign finish = running_q && (remaining_q == '0) && (outstanding_next == '0);

  // Burst sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q     <= 1'b0;
      burst_valid_q <= 1'b0;
      outstanding_q <= '0;
      done_q        <= 1'b0;
    end else begin
      outstanding_q <= outstanding_next;
      done_q        <= finish;
      if (start) begin
        running_q     <= 1'b1;
        burst_valid_q <= (start_bursts != '0);
      end else begin
        if (finish) begin
          running_q <= 1'b0;
        end
        burst_valid_q <= running_q && more
            && (outstanding_next < OUTSTANDING_COUNT_W'(CLEAR_OUTSTANDING));
      end
    end
  end

  // Address and bursts left
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining_q <= '0;
    end else if (start) begin
      remaining_q <= start_bursts;
    end else if (issued) begin
      remaining_q <= remaining_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      burst_addr_q <= bank.base;
    end else if (issued) begin
      burst_addr_q <= burst_addr_q + ADDR_W'(CLEAR_BYTES);
    end
  end

  // Remember any error response of the clear
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      failed_q <= 1'b0;
    end else if (clear.bvalid && clear.berror) begin
      failed_q <= 1'b1;
    end
  end

  assign clear.burst_valid = burst_valid_q;
  assign clear.burst_addr = burst_addr_q;
  assign bank.busy = running_q || done_q;
  assign bank.done = done_q;
  assign bank.error = done_q && failed_q;

endmodule
