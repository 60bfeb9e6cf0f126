// End-of-pass decision

interface thy_decision_if;
  import thy_pkg::*;

  logic              valid;
  logic              recenter;
  logic [GRID_W-1:0] origin_x;
  logic [GRID_W-1:0] origin_y;
  logic [ IDX_W-1:0] nearest;

  modport src(output valid, recenter, origin_x, origin_y, nearest);
  modport dst(input valid, recenter, origin_x, origin_y, nearest);
endinterface
