// Normalization unit with flat ports

module thy_norm_flat
  import thy_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    beat_valid,
    input  logic                                    beat_first,
    input  logic                                    beat_last,
    input  logic       [  BEAT_W-1:0]               beat_beat,
    input  logic       [  SLOT_W-1:0]               beat_slot,
    input  logic       [   LANES-1:0][CHARGE_W-1:0] beat_charge,
    input  thy_evcfg_t                              beat_cfg,
    output logic                                    verdict_valid,
    output logic                                    verdict_accept,
    output logic       [  SLOT_W-1:0]               verdict_slot,
    output logic       [  ESUM_W-1:0]               verdict_energy,
    input  logic                                    head_valid,
    output logic                                    head_take,
    input  logic       [    N_CH-1:0][CHARGE_W-1:0] head_charge,
    input  logic       [    N_CH-1:0]               head_mask,
    input  logic       [  ESUM_W-1:0]               head_energy,
    input  logic       [SATCNT_W-1:0]               head_sat_count,
    input  logic       [ KCODE_W-1:0]               head_kcode,
    output logic                                    query_valid,
    output logic       [    N_CH-1:0][    U8_W-1:0] query_query,
    output logic       [    N_CH-1:0]               query_mask,
    input  logic                                    query_load,
    output logic                                    prep_valid,
    output logic       [  CELL_W-1:0]               prep_cell_x,
    output logic       [  CELL_W-1:0]               prep_cell_y,
    output logic       [  ESUM_W-1:0]               prep_energy,
    output logic       [SATCNT_W-1:0]               prep_sat_count,
    output logic       [ KCODE_W-1:0]               prep_kcode
);

  thy_beat_if cal_beat ();
  thy_verdict_if verdict ();
  thy_head_if head ();
  thy_query_if norm_query ();
  thy_prep_if prep ();

  // Beats in, without the saturation, stamp and hit lanes
  assign cal_beat.valid  = beat_valid;
  assign cal_beat.first  = beat_first;
  assign cal_beat.last   = beat_last;
  assign cal_beat.beat   = beat_beat;
  assign cal_beat.slot   = beat_slot;
  assign cal_beat.charge = beat_charge;
  assign cal_beat.cfg    = beat_cfg;

  // Queue head and staging strobe in
  assign head.valid      = head_valid;
  assign head.charge     = head_charge;
  assign head.mask       = head_mask;
  assign head.energy     = head_energy;
  assign head.sat_count  = head_sat_count;
  assign head.kcode      = head_kcode;
  assign norm_query.load = query_load;

  thy_norm u_norm (
      .clk    (clk),
      .rst_n  (rst_n),
      .beat   (cal_beat),
      .verdict(verdict),
      .head   (head),
      .query  (norm_query),
      .prep   (prep)
  );

  // Verdict and take out
  assign verdict_valid  = verdict.valid;
  assign verdict_accept = verdict.accept;
  assign verdict_slot   = verdict.slot;
  assign verdict_energy = verdict.energy;
  assign head_take      = head.take;

  // Query and prepared event out
  assign query_valid    = norm_query.valid;
  assign query_query    = norm_query.query;
  assign query_mask     = norm_query.mask;
  assign prep_valid     = prep.valid;
  assign prep_cell_x    = prep.cell_x;
  assign prep_cell_y    = prep.cell_y;
  assign prep_energy    = prep.energy;
  assign prep_sat_count = prep.sat_count;
  assign prep_kcode     = prep.kcode;

endmodule
