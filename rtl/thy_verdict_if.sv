// Energy verdict per complete frame

interface thy_verdict_if;
  import thy_pkg::*;

  logic              valid;
  logic              accept;
  logic [SLOT_W-1:0] slot;
  logic [ESUM_W-1:0] energy;

  modport src(output valid, accept, slot, energy);
  modport dst(input valid, accept, slot, energy);
endinterface
