// Pending table with flat ports

module thy_hist_rmw_flat
  import thy_hist_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 update_valid,
    output logic                 update_ready,
    input  logic                 update_bank,
    input  logic                 update_kind,
    input  logic [ WORD_W-1:0]   update_word,
    input  logic [ LANE_W-1:0]   update_lane,
    output logic                 mem_read_valid,
    input  logic                 mem_read_ready,
    output logic [ENTRY_W-1:0]   mem_read_id,
    output logic [ WORD_W-1:0]   mem_read_word,
    output logic                 mem_write_valid,
    input  logic                 mem_write_ready,
    output logic [ENTRY_W-1:0]   mem_write_id,
    output logic [ WORD_W-1:0]   mem_write_word,
    output logic [ DATA_W-1:0]   mem_write_data,
    input  logic                 mem_rvalid,
    output logic                 mem_rready,
    input  logic [ENTRY_W-1:0]   mem_rid,
    input  logic [ DATA_W-1:0]   mem_rdata,
    input  logic                 mem_rerror,
    input  logic                 mem_bvalid,
    input  logic [ENTRY_W-1:0]   mem_bid,
    input  logic                 mem_berror,
    output logic                 count_binned,
    output logic                 count_binned_bank,
    output logic                 count_binned_kind,
    output logic                 count_written,
    output logic                 count_written_bank,
    output logic [RETIRE_W-1:0]  count_written_amount,
    output logic                 count_saturated,
    output logic                 count_saturated_bank,
    output logic [RETIRE_W-1:0]  count_saturated_amount,
    output logic                 count_lost_read,
    output logic                 count_lost_read_bank,
    output logic [RETIRE_W-1:0]  count_lost_read_amount,
    output logic                 count_lost_write,
    output logic                 count_lost_write_bank,
    output logic [RETIRE_W-1:0]  count_lost_write_amount,
    output logic                 count_table_empty
);

  thy_hist_update_if update ();
  thy_hist_mem_if mem ();
  thy_hist_count_if count ();

  // Updates in
  assign update.valid       = update_valid;
  assign update.update.bank = update_bank;
  assign update.update.kind = update_kind;
  assign update.update.word = update_word;
  assign update.update.lane = update_lane;
  assign update_ready       = update.ready;

  // Table transactions and responses
  assign mem.read_ready     = mem_read_ready;
  assign mem.write_ready    = mem_write_ready;
  assign mem.rvalid         = mem_rvalid;
  assign mem.rid            = mem_rid;
  assign mem.rdata          = mem_rdata;
  assign mem.rerror         = mem_rerror;
  assign mem.bvalid         = mem_bvalid;
  assign mem.bid            = mem_bid;
  assign mem.berror         = mem_berror;

  thy_hist_rmw u_rmw (
      .clk   (clk),
      .rst_n (rst_n),
      .update(update),
      .mem   (mem),
      .count (count)
  );

  assign mem_read_valid     = mem.read_valid;
  assign mem_read_id        = mem.read_id;
  assign mem_read_word      = mem.read_word;
  assign mem_write_valid    = mem.write_valid;
  assign mem_write_id       = mem.write_id;
  assign mem_write_word     = mem.write_word;
  assign mem_write_data     = mem.write_data;
  assign mem_rready         = mem.rready;

  // Counted events out, without the held increments that only the checkers read
  assign count_binned            = count.binned;
  assign count_binned_bank       = count.binned_bank;
  assign count_binned_kind       = count.binned_kind;
  assign count_written           = count.written;
  assign count_written_bank      = count.written_bank;
  assign count_written_amount    = count.written_amount;
  assign count_saturated         = count.saturated;
  assign count_saturated_bank    = count.saturated_bank;
  assign count_saturated_amount  = count.saturated_amount;
  assign count_lost_read         = count.lost_read;
  assign count_lost_read_bank    = count.lost_read_bank;
  assign count_lost_read_amount  = count.lost_read_amount;
  assign count_lost_write        = count.lost_write;
  assign count_lost_write_bank   = count.lost_write_bank;
  assign count_lost_write_amount = count.lost_write_amount;
  assign count_table_empty       = count.table_empty;

endmodule
