// Checked singles into the store, region space back

interface thy_coin_store_if;
  import thy_coin_pkg::*;

  logic                 valid;
  single_t              single;
  logic [N_STREAMS-1:0] full;

  modport src(output valid, single, input full);
  modport dst(input valid, single, output full);
endinterface
