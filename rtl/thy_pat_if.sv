// Library pattern stream

interface thy_pat_if;
  import thy_pkg::*;

  logic                 valid;
  thy_tag_t             tag;
  logic     [PAT_W-1:0] pattern;

  modport src(output valid, tag, pattern);
  modport dst(input valid, tag, pattern);
endinterface
