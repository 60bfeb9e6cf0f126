// Launch strobe, event descriptor and output credit

interface thy_launch_if;
  import thy_pkg::*;

  logic                valid;
  logic [  ESUM_W-1:0] energy;
  logic [SATCNT_W-1:0] sat_count;
  logic                credit_avail;

  modport src(output valid, energy, sat_count, input credit_avail);
  modport dst(input valid, energy, sat_count, output credit_avail);
  modport mon(input valid, energy, sat_count, credit_avail);
endinterface
