// Pattern address stream

interface thy_addr_if;
  import thy_pkg::*;

  logic     valid;
  thy_tag_t tag;

  modport src(output valid, tag);
  modport dst(input valid, tag);
endinterface
