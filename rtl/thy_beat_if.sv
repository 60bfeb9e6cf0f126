// Calibrated beat stream

interface thy_beat_if;
  import thy_pkg::*;

  logic                                  valid;
  logic                                  first;
  logic                                  last;
  logic       [BEAT_W-1:0]               beat;
  logic       [SLOT_W-1:0]               slot;
  logic       [ LANES-1:0][CHARGE_W-1:0] charge;
  logic       [ LANES-1:0]               sat;
  logic       [ LANES-1:0][ STAMP_W-1:0] stamp;
  logic       [ LANES-1:0]               hit;
  thy_evcfg_t                            cfg;

  modport src(output valid, first, last, beat, slot, charge, sat, stamp, hit, cfg);
  modport dst(input valid, first, last, beat, slot, charge, sat, stamp, hit, cfg);
endinterface
