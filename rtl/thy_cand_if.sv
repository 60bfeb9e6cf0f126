// Candidate distance stream

interface thy_cand_if;
  import thy_pkg::*;

  logic              valid;
  thy_tag_t          tag;
  logic [DIST_W-1:0] distance;

  modport src(output valid, tag, distance);
  modport dst(input valid, tag, distance);
endinterface
