// Window and schedule unit with flat ports

module thy_coarse_flat
  import thy_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     prep_valid,
    input  logic     [   CELL_W-1:0] prep_cell_x,
    input  logic     [   CELL_W-1:0] prep_cell_y,
    input  logic     [   ESUM_W-1:0] prep_energy,
    input  logic     [ SATCNT_W-1:0] prep_sat_count,
    input  logic     [  KCODE_W-1:0] prep_kcode,
    output logic                     launch_valid,
    output logic     [   ESUM_W-1:0] launch_energy,
    output logic     [ SATCNT_W-1:0] launch_sat_count,
    input  logic                     launch_credit_avail,
    output logic                     addr_valid,
    output thy_tag_t                 addr_tag,
    input  logic                     decision_valid,
    input  logic                     decision_recenter,
    input  logic     [   GRID_W-1:0] decision_origin_x,
    input  logic     [   GRID_W-1:0] decision_origin_y,
    input  logic     [    IDX_W-1:0] decision_nearest,
    input  logic                     tbl_req,
    input  logic                     tbl_we,
    input  logic     [TBL_IDX_W-1:0] tbl_index,
    input  logic     [         63:0] tbl_wdata,
    output logic     [         63:0] tbl_rdata
);

  thy_prep_if prep ();
  thy_launch_if launch ();
  thy_addr_if addr ();
  thy_decision_if decision ();
  thy_table_if tbl ();

  // Prepared event and decision in
  assign prep.valid          = prep_valid;
  assign prep.cell_x         = prep_cell_x;
  assign prep.cell_y         = prep_cell_y;
  assign prep.energy         = prep_energy;
  assign prep.sat_count      = prep_sat_count;
  assign prep.kcode          = prep_kcode;
  assign launch.credit_avail = launch_credit_avail;
  assign decision.valid      = decision_valid;
  assign decision.recenter   = decision_recenter;
  assign decision.origin_x   = decision_origin_x;
  assign decision.origin_y   = decision_origin_y;
  assign decision.nearest    = decision_nearest;

  // Table bus in
  assign tbl.req             = tbl_req;
  assign tbl.we              = tbl_we;
  assign tbl.index           = tbl_index;
  assign tbl.wdata           = tbl_wdata;

  thy_coarse u_coarse (
      .clk     (clk),
      .rst_n   (rst_n),
      .prep    (prep),
      .launch  (launch),
      .addr    (addr),
      .decision(decision),
      .tbl     (tbl)
  );

  // Launch, addresses and table data out
  assign launch_valid     = launch.valid;
  assign launch_energy    = launch.energy;
  assign launch_sat_count = launch.sat_count;
  assign addr_valid       = addr.valid;
  assign addr_tag         = addr.tag;
  assign tbl_rdata        = tbl.rdata;

endmodule
