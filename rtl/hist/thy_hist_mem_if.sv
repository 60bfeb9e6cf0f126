// Table transactions to the AXI master and their responses

interface thy_hist_mem_if;
  import thy_hist_pkg::*;

  // Reads and writes of one word, ID is the entry
  logic                read_valid;
  logic                read_ready;
  logic [ ENTRY_W-1:0] read_id;
  logic [  WORD_W-1:0] read_word;
  logic                write_valid;
  logic                write_ready;
  logic [ ENTRY_W-1:0] write_id;
  logic [  WORD_W-1:0] write_word;
  logic [  DATA_W-1:0] write_data;

  // Responses routed by ID, B is always taken
  logic                rvalid;
  logic                rready;
  logic [ ENTRY_W-1:0] rid;
  logic [  DATA_W-1:0] rdata;
  logic                rerror;
  logic                bvalid;
  logic [ ENTRY_W-1:0] bid;
  logic                berror;

  modport table_side(
      output read_valid, read_id, read_word, write_valid, write_id, write_word, write_data, rready,
      input read_ready, write_ready, rvalid, rid, rdata, rerror, bvalid, bid, berror
  );
  modport port_side(
      input read_valid, read_id, read_word, write_valid, write_id, write_word, write_data, rready,
      output read_ready, write_ready, rvalid, rid, rdata, rerror, bvalid, bid, berror
  );
endinterface
