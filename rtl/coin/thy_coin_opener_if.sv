// Prompt group openers into the delayed unit

interface thy_coin_opener_if;
  import thy_coin_pkg::*;

  logic    valid;
  single_t single;

  modport src(output valid, single);
  modport dst(input valid, single);
endinterface
