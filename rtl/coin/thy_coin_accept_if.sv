// Acceptance table lookup, answered in the next cycle

interface thy_coin_accept_if;
  import thy_coin_pkg::*;

  logic [STREAM_W-1:0] module_a;
  logic [STREAM_W-1:0] module_b;
  logic                accept;

  modport src(output module_a, module_b, input accept);
  modport dst(input module_a, module_b, output accept);
endinterface
