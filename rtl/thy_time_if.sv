// Corrected event time

interface thy_time_if;
  import thy_pkg::*;

  logic               valid;
  logic [STAMP_W-1:0] time_value;
  logic               time_valid;

  modport src(output valid, time_value, time_valid);
  modport dst(input valid, time_value, time_valid);
endinterface
