// Coincidence records from a pair unit

interface thy_coin_record_if;
  import thy_coin_pkg::*;

  logic                  valid;
  logic                  ready;
  logic [AXIS_OUT_W-1:0] data;

  modport src(output valid, data, input ready);
  modport dst(input valid, data, output ready);
endinterface
