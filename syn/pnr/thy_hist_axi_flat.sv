// Histogrammer AXI4 master with flat ports

module thy_hist_axi_flat
  import thy_hist_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               mem_read_valid,
    output logic               mem_read_ready,
    input  logic [ENTRY_W-1:0] mem_read_id,
    input  logic [ WORD_W-1:0] mem_read_word,
    input  logic               mem_write_valid,
    output logic               mem_write_ready,
    input  logic [ENTRY_W-1:0] mem_write_id,
    input  logic [ WORD_W-1:0] mem_write_word,
    input  logic [ DATA_W-1:0] mem_write_data,
    output logic               mem_rvalid,
    input  logic               mem_rready,
    output logic [ENTRY_W-1:0] mem_rid,
    output logic [ DATA_W-1:0] mem_rdata,
    output logic               mem_rerror,
    output logic               mem_bvalid,
    output logic [ENTRY_W-1:0] mem_bid,
    output logic               mem_berror,
    input  logic               clear_burst_valid,
    output logic               clear_burst_ready,
    input  logic [ ADDR_W-1:0] clear_burst_addr,
    output logic               clear_bvalid,
    output logic               clear_berror,
    output logic               count_protocol_error,
    output logic [   ID_W-1:0] m_axi_awid,
    output logic [ ADDR_W-1:0] m_axi_awaddr,
    output logic [  LEN_W-1:0] m_axi_awlen,
    output logic [ SIZE_W-1:0] m_axi_awsize,
    output logic [BURST_W-1:0] m_axi_awburst,
    output logic               m_axi_awvalid,
    input  logic               m_axi_awready,
    output logic [ DATA_W-1:0] m_axi_wdata,
    output logic [ STRB_W-1:0] m_axi_wstrb,
    output logic               m_axi_wlast,
    output logic               m_axi_wvalid,
    input  logic               m_axi_wready,
    input  logic [   ID_W-1:0] m_axi_bid,
    input  logic [ RESP_W-1:0] m_axi_bresp,
    input  logic               m_axi_bvalid,
    output logic               m_axi_bready,
    output logic [   ID_W-1:0] m_axi_arid,
    output logic [ ADDR_W-1:0] m_axi_araddr,
    output logic [  LEN_W-1:0] m_axi_arlen,
    output logic [ SIZE_W-1:0] m_axi_arsize,
    output logic [BURST_W-1:0] m_axi_arburst,
    output logic               m_axi_arvalid,
    input  logic               m_axi_arready,
    input  logic [   ID_W-1:0] m_axi_rid,
    input  logic [ DATA_W-1:0] m_axi_rdata,
    input  logic [ RESP_W-1:0] m_axi_rresp,
    input  logic               m_axi_rvalid,
    output logic               m_axi_rready
);

  thy_hist_mem_if mem ();
  thy_hist_clear_if clear ();
  thy_hist_count_if count ();

  // Table transactions and clear bursts in
  assign mem.read_valid    = mem_read_valid;
  assign mem.read_id       = mem_read_id;
  assign mem.read_word     = mem_read_word;
  assign mem.write_valid   = mem_write_valid;
  assign mem.write_id      = mem_write_id;
  assign mem.write_word    = mem_write_word;
  assign mem.write_data    = mem_write_data;
  assign mem.rready        = mem_rready;
  assign clear.burst_valid = clear_burst_valid;
  assign clear.burst_addr  = clear_burst_addr;

  thy_hist_axi u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .mem          (mem),
      .clear        (clear),
      .count        (count),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // Table responses, clear responses and the protocol error out
  assign mem_read_ready       = mem.read_ready;
  assign mem_write_ready      = mem.write_ready;
  assign mem_rvalid           = mem.rvalid;
  assign mem_rid              = mem.rid;
  assign mem_rdata            = mem.rdata;
  assign mem_rerror           = mem.rerror;
  assign mem_bvalid           = mem.bvalid;
  assign mem_bid              = mem.bid;
  assign mem_berror           = mem.berror;
  assign clear_burst_ready    = clear.burst_ready;
  assign clear_bvalid         = clear.bvalid;
  assign clear_berror         = clear.berror;
  assign count_protocol_error = count.protocol_error;

endmodule
