// Active configuration and load gate

interface thy_cfg_if;
  import thy_pkg::*;

  logic                      enable;
  logic [       KCODE_W-1:0] kcode;
  logic [ENERGY_FIELD_W-1:0] e_low;
  logic [ENERGY_FIELD_W-1:0] e_high;
  logic                      load_gate;

  modport src(output enable, kcode, e_low, e_high, load_gate);
  modport dst(input enable, kcode, e_low, e_high, load_gate);
endinterface
