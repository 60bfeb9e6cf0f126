// Queue head event

interface thy_head_if;
  import thy_pkg::*;

  logic                              valid;
  logic                              take;
  logic [    N_CH-1:0][CHARGE_W-1:0] charge;
  logic [    N_CH-1:0]               mask;
  logic [  ESUM_W-1:0]               energy;
  logic [SATCNT_W-1:0]               sat_count;
  logic [ KCODE_W-1:0]               kcode;

  modport src(output valid, charge, mask, energy, sat_count, kcode, input take);
  modport dst(input valid, charge, mask, energy, sat_count, kcode, output take);
endinterface
