// Ingest counter strobes and queue level

interface thy_count_if;
  import thy_pkg::*;

  logic                      accepted;
  logic                      drop_full;
  logic [COUNTER_STEP_W-1:0] drop_load;
  logic                      drop_disabled;
  logic                      err_length;
  logic [COUNTER_STEP_W-1:0] err_trunc;
  logic                      err_order;
  logic [       LEVEL_W-1:0] level;

  modport src(
      output accepted, drop_full, drop_load, drop_disabled, err_length, err_trunc, err_order,
      output level
  );
  modport dst(
      input accepted, drop_full, drop_load, drop_disabled, err_length, err_trunc, err_order,
      input level
  );
endinterface
