// Sinogram bin of a record, or its reject cause

interface thy_hist_bin_if;
  import thy_hist_pkg::*;

  logic   valid;
  cause_e cause;
  logic   bank;
  bin_t   bin;

  modport src(output valid, cause, bank, bin);
  modport dst(input valid, cause, bank, bin);
endinterface
