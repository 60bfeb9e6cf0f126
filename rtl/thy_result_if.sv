// Search result and neighbor monitor tap

interface thy_result_if;
  import thy_pkg::*;

  logic                              valid;
  logic [     POS_W-1:0]             pos_x;
  logic [     POS_W-1:0]             pos_y;
  logic [DOI_MEAN_W-1:0]             doi;
  logic [    DIST_W-1:0]             quality;
  logic [     IDX_W-1:0]             nearest;
  logic                              recentered;
  // The k code and the entry tap feed only the testbench's neighbor monitor
  // verilator lint_off UNUSEDSIGNAL
  logic [   KCODE_W-1:0]             kcode;
  logic [     K_MAX-1:0]             entry_valid;
  logic [     K_MAX-1:0][DIST_W-1:0] entry_dist;
  logic [     K_MAX-1:0][ IDX_W-1:0] entry_index;
  // verilator lint_on UNUSEDSIGNAL

  modport src(
      output valid, pos_x, pos_y, doi, quality, nearest, recentered, kcode,
      output entry_valid, entry_dist, entry_index
  );
  modport dst(
      input valid, pos_x, pos_y, doi, quality, nearest, recentered, kcode,
      input entry_valid, entry_dist, entry_index
  );
endinterface
