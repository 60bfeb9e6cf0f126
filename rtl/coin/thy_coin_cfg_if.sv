// Configuration and time base

interface thy_coin_cfg_if;
  import thy_coin_pkg::*;

  logic                enable;
  logic [WINDOW_W-1:0] window;
  logic [ DELAY_W-1:0] delay;
  policy_e             policy;
  logic [ LIMIT_W-1:0] late_limit;
  logic [ LIMIT_W-1:0] lead;
  logic [ENERGY_W-1:0] e_low;
  logic [ENERGY_W-1:0] e_high;
  logic [  TIME_W-1:0] now;
  logic [  TIME_W-1:0] floor_time;
  logic                reload;

  modport src(
      output enable, window, delay, policy, late_limit, lead, e_low, e_high,
      output now, floor_time, reload
  );
  modport dst(
      input enable, window, delay, policy, late_limit, lead, e_low, e_high,
      input now, floor_time, reload
  );
endinterface
