// Histogrammer control unit

module thy_hist_ctrl
  import thy_hist_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   frame,
    output logic                                   irq,
    input  logic                                   psel,
    input  logic                                   penable,
    input  logic                                   pwrite,
    input  logic                  [APB_ADDR_W-1:0] paddr,
    input  logic                  [          31:0] pwdata,
    // verilator lint_off UNUSEDSIGNAL // every write writes the whole register
    input  logic                  [           3:0] pstrb,
    // verilator lint_on UNUSEDSIGNAL
    // verilator lint_off UNUSEDSIGNAL // protection is ignored
    input  logic                  [           2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                  [          31:0] prdata,
    output logic                                   pready,
    output logic                                   pslverr,
           thy_hist_cfg_if.ctrl                    cfg,
           thy_hist_bank_if.ctrl                   bank,
           thy_hist_count_if.ctrl                  count
);

  // Keep the bank states under this name because the testbench monitor reads them
  bank_state_e [BANKS-1:0] bank_state_q;

  // Form IDLE from the outstanding counts, the table and the clear engine
  logic [BANKS-1:0][OUTSTANDING_W-1:0] outstanding;
  logic [BANKS-1:0] drained;
  logic [BANKS-1:0] settling;
  logic idle;

  always_comb begin
    for (int index = 0; index < BANKS; index++) begin
      drained[index] = outstanding[index] == '0;
      settling[index] = (bank_state_q[index] == BANK_DRAINING) ||
                        (bank_state_q[index] == BANK_CLEARING);
    end
  end

  assign idle = (drained == '1) && (settling == '0) && count.table_empty && !bank.busy;

  // Flag the bus errors of each bank
  logic [BANKS-1:0] clear_failed;
  logic [BANKS-1:0] bank_error;

  always_comb begin
    for (int index = 0; index < BANKS; index++) begin
      bank_error[index] = clear_failed[index] ||
                          (count.lost_read && (int'(count.lost_read_bank) == index)) ||
                          (count.lost_write && (int'(count.lost_write_bank) == index));
    end
  end

  // Decode the registers
  logic enable_set;
  logic enable_bank;
  logic enable_clear;
  logic swap_write;
  logic snapshot;
  logic [BANKS-1:0] clear_take;
  logic [BANKS-1:0] make_dirty;
  logic active_bank;
  logic pending;
  logic overrun;
  logic [BANKS-1:0] closed;
  logic [BANKS-1:0] cleaned;
  logic [COUNT_W-1:0] counter_word;
  logic counter_mapped;

  thy_hist_ctrl_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .cfg           (cfg),
      .idle          (idle),
      .bank_state    (bank_state_q),
      .active_bank   (active_bank),
      .pending       (pending),
      .closed        (closed),
      .cleaned       (cleaned),
      .bank_error    (bank_error),
      .overrun       (overrun),
      .protocol_error(count.protocol_error),
      .counter_word  (counter_word),
      .counter_mapped(counter_mapped),
      .enable_set    (enable_set),
      .enable_bank   (enable_bank),
      .enable_clear  (enable_clear),
      .swap_write    (swap_write),
      .snapshot      (snapshot),
      .clear_take    (clear_take),
      .make_dirty    (make_dirty),
      .irq           (irq)
  );

  // Step the banks and swaps
  logic swap_taken;
  logic swap_ignored;
  logic cancelled;
  logic [BANKS-1:0] activated;

  thy_hist_ctrl_bank u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .frame       (frame),
      .enable      (cfg.enable),
      .enable_set  (enable_set),
      .enable_bank (enable_bank),
      .enable_clear(enable_clear),
      .swap_write  (swap_write),
      .clear_take  (clear_take),
      .make_dirty  (make_dirty),
      .drained     (drained),
      .bank_base   (cfg.bank_base),
      .bank_size   (cfg.bank_size),
      .bank        (bank),
      .state       (bank_state_q),
      .active_bank (active_bank),
      .pending     (pending),
      .swap_taken  (swap_taken),
      .swap_ignored(swap_ignored),
      .overrun     (overrun),
      .cancelled   (cancelled),
      .activated   (activated),
      .closed      (closed),
      .cleaned     (cleaned),
      .clear_failed(clear_failed)
  );

  // Count the events and take snapshots
  logic [GLOBAL_COUNTERS-1:0] global_step;

  always_comb begin
    global_step = '0;
    global_step[CNT_DISCARDED] = count.discard;
    global_step[CNT_SWAPS] = swap_taken;
    global_step[CNT_SWAP_IGNORED] = swap_ignored;
    global_step[CNT_OVERRUNS] = overrun;
    global_step[CNT_SWAP_CANCELLED] = cancelled;
    global_step[CNT_HELD_CYCLES] = pending;
    global_step[CNT_PROTOCOL_ERRORS] = count.protocol_error;
    global_step[CNT_CLEAR_ERRORS] = clear_failed != '0;
  end

  thy_hist_ctrl_count u_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .count      (count),
      .global_step(global_step),
      .activated  (activated),
      .snapshot   (snapshot),
      .read_addr  (paddr),
      .outstanding(outstanding),
      .read_word  (counter_word),
      .read_mapped(counter_mapped)
  );

endmodule
