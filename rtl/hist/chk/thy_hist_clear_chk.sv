// Histogrammer clear engine checker

module thy_hist_clear_chk
  import thy_hist_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              start,
    input logic              start_bank,
    input logic [ADDR_W-1:0] base,
    input logic [ADDR_W-1:0] size,
    input logic              busy,
    input logic              done,
    input logic              error,
    input logic              burst_valid,
    input logic              burst_ready,
    input logic [ADDR_W-1:0] burst_addr,
    input logic              bvalid,
    input logic              berror
);

  localparam int unsigned END_W = ADDR_W + 1;
  localparam int unsigned BURSTS_W = ADDR_W - CLEAR_SHIFT + 1;
  localparam int unsigned OUTSTANDING_COUNT_W = $clog2(CLEAR_OUTSTANDING + 2);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Follow reset for the idle check
  logic running_q;

  always_ff @(posedge clk) begin
    running_q <= rst_n;
  end

  // Mirror the clear that runs
  logic                           active_q;
  logic                           clear_bank_q;
  logic [              END_W-1:0] end_q;
  logic [             ADDR_W-1:0] next_addr_q;
  logic [           BURSTS_W-1:0] issued_q;
  logic [           BURSTS_W-1:0] wanted_q;
  logic [OUTSTANDING_COUNT_W-1:0] outstanding_q;
  logic                           failed_q;
  logic                           taken;
  logic                           issue;

  assign taken = start && (!active_q || done);
  assign issue = burst_valid && burst_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      outstanding_q <= '0;
      failed_q      <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_COUNT_W'(issue) - OUTSTANDING_COUNT_W'(bvalid);
      if (taken) begin
        active_q     <= 1'b1;
        clear_bank_q <= start_bank;
        end_q        <= END_W'(base) + END_W'(size);
        next_addr_q  <= base;
        issued_q     <= '0;
        wanted_q     <= BURSTS_W'(size >> CLEAR_SHIFT);
        failed_q     <= 1'b0;
      end else begin
        if (done) begin
          active_q <= 1'b0;
        end
        if (issue) begin
          next_addr_q <= burst_addr + ADDR_W'(CLEAR_BYTES);
          issued_q    <= issued_q + 1'b1;
        end
        if (bvalid && berror) begin
          failed_q <= 1'b1;
        end
      end
    end
  end

  // Reset
  a_reset :
  assert property (!running_q |-> !burst_valid && !done && !busy)
  else $error("clear engine active in the first cycle after reset");

  // Commands
  a_start_idle :
  assert property (start |-> !active_q || done)
  else
    $error("clear of bank %0d started while the clear of bank %0d runs", start_bank, clear_bank_q);

  a_start_aligned :
  assert property (start |-> base[PAGE_SHIFT-1:0] == '0 && size[PAGE_SHIFT-1:0] == '0)
  else $error("clear of bank %0d with base %h size %h not in 4 KB pages", start_bank, base, size);

  a_busy :
  assert property (busy == active_q)
  else $error("busy %0d while a clear is %0s", busy, active_q ? "running" : "not running");

  // Bursts
  a_burst_idle :
  assert property (burst_valid |-> active_q && !done)
  else $error("burst offered with no clear running");

  a_burst_stable :
  assert property (burst_valid && !burst_ready |=> burst_valid && $stable(burst_addr))
  else $error("burst withdrawn or changed before it was taken");

  a_burst_order :
  assert property (burst_valid |-> burst_addr == next_addr_q)
  else $error("burst at %h, next address in order is %h", burst_addr, next_addr_q);

  a_burst_end :
  assert property (burst_valid |-> END_W'(burst_addr) + END_W'(CLEAR_BYTES) <= end_q)
  else $error("burst at %h passes the end %h of bank %0d", burst_addr, end_q, clear_bank_q);

  a_burst_page :
  assert property (burst_valid |-> burst_addr[CLEAR_SHIFT-1:0] == '0)
  else $error("burst at %h not aligned to its length", burst_addr);

  a_outstanding :
  assert property (outstanding_q <= OUTSTANDING_COUNT_W'(CLEAR_OUTSTANDING))
  else $error("%0d bursts outstanding", outstanding_q);

  a_response :
  assert property (bvalid |-> outstanding_q != '0)
  else $error("clear response with no burst outstanding");

  // Completion
  a_done_once :
  assert property (done |-> active_q)
  else $error("done without a clear running");

  a_done_pulse :
  assert property (done |=> !done)
  else $error("done longer than one cycle");

  a_done_complete :
  assert property (done |-> issued_q == wanted_q && outstanding_q == '0)
  else
    $error(
        "bank %0d done after %0d of %0d bursts with %0d outstanding",
        clear_bank_q,
        issued_q,
        wanted_q,
        outstanding_q
    );

  a_done_error :
  assert property (done |-> error == failed_q)
  else $error("bank %0d done with error %0d, responses gave %0d", clear_bank_q, error, failed_q);

  a_error_done :
  assert property (error |-> done)
  else $error("error flag outside the done pulse");

  a_done_prompt :
  assert property (active_q && !done && issued_q == wanted_q && outstanding_q == '0 |=> done)
  else $error("bank %0d clear complete but not done", clear_bank_q);

endmodule

bind thy_hist_clear thy_hist_clear_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (bank.start),
    .start_bank (bank.bank),
    .base       (bank.base),
    .size       (bank.size),
    .busy       (bank.busy),
    .done       (bank.done),
    .error      (bank.error),
    .burst_valid(clear.burst_valid),
    .burst_ready(clear.burst_ready),
    .burst_addr (clear.burst_addr),
    .bvalid     (clear.bvalid),
    .berror     (clear.berror)
);
