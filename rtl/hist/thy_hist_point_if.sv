// Both ends of a record in scanner coordinates

interface thy_hist_point_if;
  import thy_hist_pkg::*;

  logic                   valid;
  cause_e                 cause;
  logic                   bank;
  logic                   kind;
  logic signed [DT_W-1:0] dt;
  point_t                 point_a;
  point_t                 point_b;

  modport src(output valid, cause, bank, kind, dt, point_a, point_b);
  modport dst(input valid, cause, bank, kind, dt, point_a, point_b);
endinterface
