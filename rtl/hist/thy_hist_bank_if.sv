// Bank clear commands and their completion

interface thy_hist_bank_if;
  import thy_hist_pkg::*;

  logic              start;
  logic              bank;
  logic [ADDR_W-1:0] base;
  logic [ADDR_W-1:0] size;
  logic              busy;
  logic              done;
  logic              error;

  modport ctrl(output start, bank, base, size, input busy, done, error);
  modport clear(input start, bank, base, size, output busy, done, error);
endinterface
