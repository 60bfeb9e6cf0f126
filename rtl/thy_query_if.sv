// Query vector into the staging register

interface thy_query_if;
  import thy_pkg::*;

  logic                      valid;
  logic [N_CH-1:0][U8_W-1:0] query;
  logic [N_CH-1:0]           mask;
  logic                      load;

  modport src(output valid, query, mask, input load);
  modport dst(input valid, query, mask, output load);
endinterface
