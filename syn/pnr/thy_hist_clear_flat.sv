// Histogrammer bank clear engine with flat ports

module thy_hist_clear_flat
  import thy_hist_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              bank_start,
    input  logic              bank_bank,
    input  logic [ADDR_W-1:0] bank_base,
    input  logic [ADDR_W-1:0] bank_size,
    output logic              bank_busy,
    output logic              bank_done,
    output logic              bank_error,
    output logic              clear_burst_valid,
    input  logic              clear_burst_ready,
    output logic [ADDR_W-1:0] clear_burst_addr,
    input  logic              clear_bvalid,
    input  logic              clear_berror
);

  thy_hist_bank_if bank_link ();
  thy_hist_clear_if clear ();

  // Clear commands and responses in
  assign bank_link.start   = bank_start;
  assign bank_link.bank    = bank_bank;
  assign bank_link.base    = bank_base;
  assign bank_link.size    = bank_size;
  assign clear.burst_ready = clear_burst_ready;
  assign clear.bvalid      = clear_bvalid;
  assign clear.berror      = clear_berror;

  thy_hist_clear u_clear (
      .clk  (clk),
      .rst_n(rst_n),
      .bank (bank_link),
      .clear(clear)
  );

  // Completion and bursts out
  assign bank_busy         = bank_link.busy;
  assign bank_done         = bank_link.done;
  assign bank_error        = bank_link.error;
  assign clear_burst_valid = clear.burst_valid;
  assign clear_burst_addr  = clear.burst_addr;

endmodule
