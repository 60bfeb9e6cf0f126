// Accepted records into the geometry pipeline

interface thy_hist_record_if;
  import thy_hist_pkg::*;

  logic    valid;
  cause_e  cause;
  record_t record;

  modport src(output valid, cause, record);
  modport dst(input valid, cause, record);
endinterface
