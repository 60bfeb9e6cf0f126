// Merged singles in time order, taken by prompt and delay together

interface thy_coin_merged_if;
  import thy_coin_pkg::*;

  logic              valid;
  single_t           single;
  logic [TIME_W-1:0] bound;
  logic              prompt_ready;
  logic              delay_ready;

  modport src(output valid, single, bound, input prompt_ready, delay_ready);
  modport prompt(input valid, single, bound, delay_ready, output prompt_ready);
  modport delay(input valid, single, bound, prompt_ready, output delay_ready);
endinterface
