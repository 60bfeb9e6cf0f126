// Updates from the FIFO head into the pending table

interface thy_hist_update_if;
  import thy_hist_pkg::*;

  logic    valid;
  logic    ready;
  update_t update;

  modport src(output valid, update, input ready);
  modport dst(input valid, update, output ready);
endinterface
