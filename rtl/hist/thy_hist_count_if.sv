// Counted events of every unit

interface thy_hist_count_if;
  import thy_hist_pkg::*;

  // Input
  logic                                         accept;
  logic                                         accept_bank;
  logic [REC_TIME_W-1:0]                        accept_time;
  logic                                         discard;

  // End of the pipelines
  logic                                         reject;
  logic                                         reject_bank;
  cause_e                                       reject_cause;

  // Pending table
  logic                                         binned;
  logic                                         binned_bank;
  logic                                         binned_kind;
  logic                                         written;
  logic                                         written_bank;
  logic [  RETIRE_W-1:0]                        written_amount;
  logic                                         saturated;
  logic                                         saturated_bank;
  logic [  RETIRE_W-1:0]                        saturated_amount;
  logic                                         lost_read;
  logic                                         lost_read_bank;
  logic [  RETIRE_W-1:0]                        lost_read_amount;
  logic                                         lost_write;
  logic                                         lost_write_bank;
  logic [  RETIRE_W-1:0]                        lost_write_amount;
  logic                                         table_empty;

  // AXI port
  logic                                         protocol_error;

  // Records and increments held, for the identities only
  logic [     BANKS-1:0][OUTSTANDING_W-1:0]     in_held;
  logic [     BANKS-1:0][OUTSTANDING_W-1:0]     geom_held;
  logic [     BANKS-1:0][OUTSTANDING_W-1:0]     lor_held;
  logic [     BANKS-1:0][OUTSTANDING_W-1:0]     addr_held;
  logic [     BANKS-1:0][OUTSTANDING_W-1:0]     table_held;

  modport in_side(output accept, accept_bank, accept_time, discard, in_held);
  modport geom_side(output geom_held);
  modport lor_side(output lor_held);
  modport addr_side(output reject, reject_bank, reject_cause, addr_held);
  modport table_side(
      output binned, binned_bank, binned_kind, written, written_bank, written_amount, saturated,
      saturated_bank, saturated_amount, lost_read, lost_read_bank, lost_read_amount, lost_write,
      lost_write_bank, lost_write_amount, table_empty, table_held
  );
  modport port_side(output protocol_error);
  modport ctrl(
      input accept, accept_bank, accept_time, discard, reject, reject_bank, reject_cause, binned,
      binned_bank, binned_kind, written, written_bank, written_amount, saturated, saturated_bank,
      saturated_amount, lost_read, lost_read_bank, lost_read_amount, lost_write, lost_write_bank,
      lost_write_amount, table_empty, protocol_error, in_held, geom_held, lor_held, addr_held,
      table_held
  );
endinterface
