// Histogrammer bank states, swap and clear queue

module thy_hist_ctrl_bank
  import thy_hist_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              frame,
    input  logic                              enable,
    input  logic                              enable_set,
    input  logic                              enable_bank,
    input  logic                              enable_clear,
    input  logic                              swap_write,
    input  logic                 [ BANKS-1:0] clear_take,
    input  logic                 [ BANKS-1:0] make_dirty,
    input  logic                 [ BANKS-1:0] drained,
    input  logic                 [ADDR_W-1:0] bank_base   [BANKS],
    input  logic                 [ADDR_W-1:0] bank_size,
           thy_hist_bank_if.ctrl              bank,
    output bank_state_e          [ BANKS-1:0] state,
    output logic                              active_bank,
    output logic                              pending,
    output logic                              swap_taken,
    output logic                              swap_ignored,
    output logic                              overrun,
    output logic                              cancelled,
    output logic                 [ BANKS-1:0] activated,
    output logic                 [ BANKS-1:0] closed,
    output logic                 [ BANKS-1:0] cleaned,
    output logic                 [ BANKS-1:0] clear_failed
);

  bank_state_e [BANKS-1:0] state_q;
  logic active_q;
  logic pending_q;

  // Merge the swap requests of the cycle
  logic request;
  logic request_live;
  logic swap_request;
  logic standby;
  logic standby_clean;
  logic swap_wanted;

  assign request = frame || swap_write;
  assign request_live = enable && !enable_clear;
  assign swap_request = request && request_live;
  assign swap_ignored = request && !request_live;
  assign overrun = swap_request && pending_q;
  assign cancelled = pending_q && enable_clear;

  assign standby = !active_q;
  assign standby_clean = state_q[standby] == BANK_CLEAN;
  assign swap_wanted = (swap_request || pending_q) && !enable_clear;
  assign swap_taken = swap_wanted && standby_clean;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      active_q  <= 1'b0;
    end else begin
      pending_q <= swap_wanted && !standby_clean;
      if (enable_set) begin
        active_q <= enable_bank;
      end else if (swap_taken) begin
        active_q <= standby;
      end
    end
  end

  // Pick the next clear, bank 0 first
  logic clear_busy_q;
  logic clear_bank_q;
  logic start_q;
  logic [BANKS-1:0] waiting;
  logic clear_free;
  logic clear_next;

  always_comb begin
    for (int index = 0; index < BANKS; index++) begin
      waiting[index] = (state_q[index] == BANK_CLEARING) &&
                       !(clear_busy_q && (int'(clear_bank_q) == index));
    end
  end

  assign clear_free = !clear_busy_q || bank.done;
  assign clear_next = !waiting[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_busy_q <= 1'b0;
      clear_bank_q <= 1'b0;
      start_q      <= 1'b0;
    end else begin
      start_q <= clear_free && (waiting != '0);
      if (clear_free && (waiting != '0)) begin
        clear_busy_q <= 1'b1;
        clear_bank_q <= clear_next;
      end else if (bank.done) begin
        clear_busy_q <= 1'b0;
      end
    end
  end

  assign bank.start = start_q;
  assign bank.bank  = clear_bank_q;
  assign bank.base  = bank_base[clear_bank_q];
  assign bank.size  = bank_size;

  // Step each bank through its states
  always_comb begin
    for (int index = 0; index < BANKS; index++) begin
      activated[index] = (state_q[index] == BANK_CLEAN) &&
                         ((enable_set && (int'(enable_bank) == index)) ||
                          (swap_taken && (int'(standby) == index)));
      closed[index] = (state_q[index] == BANK_DRAINING) && drained[index];
      cleaned[index] = bank.done && !bank.error && (int'(clear_bank_q) == index);
      clear_failed[index] = bank.done && bank.error && (int'(clear_bank_q) == index);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= {BANKS{BANK_DIRTY}};
    end else begin
      for (int index = 0; index < BANKS; index++) begin
        unique case (state_q[index])
          BANK_DIRTY, BANK_CLOSED: begin
            if (clear_take[index]) begin
              state_q[index] <= BANK_CLEARING;
            end else if (make_dirty[index]) begin
              state_q[index] <= BANK_DIRTY;
            end
          end
          BANK_CLEARING: begin
            if (cleaned[index]) begin
              state_q[index] <= BANK_CLEAN;
            end else if (clear_failed[index]) begin
              state_q[index] <= BANK_DIRTY;
            end
          end
          BANK_CLEAN: begin
            if (activated[index]) begin
              state_q[index] <= BANK_ACTIVE;
            end else if (make_dirty[index]) begin
              state_q[index] <= BANK_DIRTY;
            end
          end
          BANK_ACTIVE: begin
            if (swap_taken || enable_clear) begin
              state_q[index] <= BANK_DRAINING;
            end
          end
          BANK_DRAINING: begin
            if (closed[index]) begin
              state_q[index] <= BANK_CLOSED;
            end
          end
          default: begin
            state_q[index] <= BANK_DIRTY;
          end
        endcase
      end
    end
  end

  assign state       = state_q;
  assign active_bank = active_q;
  assign pending     = pending_q;

endmodule
