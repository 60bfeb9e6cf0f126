// Leaf key buffers and stream bounds into the merge tree

interface thy_coin_leaf_if;
  import thy_coin_pkg::*;

  logic [N_STREAMS-1:0]             valid;
  key_t [N_STREAMS-1:0]             key;
  logic [N_STREAMS-1:0][TIME_W-1:0] bound;
  logic [N_STREAMS-1:0]             pop;

  modport src(output valid, key, bound, input pop);
  modport dst(input valid, key, bound, output pop);
endinterface
