// Prepared event from norm to coarse

interface thy_prep_if;
  import thy_pkg::*;

  logic                valid;
  logic [  CELL_W-1:0] cell_x;
  logic [  CELL_W-1:0] cell_y;
  logic [  ESUM_W-1:0] energy;
  logic [SATCNT_W-1:0] sat_count;
  logic [ KCODE_W-1:0] kcode;

  modport src(output valid, cell_x, cell_y, energy, sat_count, kcode);
  modport dst(input valid, cell_x, cell_y, energy, sat_count, kcode);
endinterface
