// Candidate distance stream

interface thy_cand_if;
  import thy_pkg::*;

  logic                  valid;
  // The selector keys on first_event and last_pass, so first_pass ends here
  // verilator lint_off UNUSEDSIGNAL
  thy_tag_t              tag;
  // verilator lint_on UNUSEDSIGNAL
  logic     [DIST_W-1:0] distance;

  modport src(output valid, tag, distance);
  modport dst(input valid, tag, distance);
endinterface
