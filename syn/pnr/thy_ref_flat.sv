// Library unit with flat ports

module thy_ref_flat
  import thy_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      addr_valid,
    input  thy_tag_t                  addr_tag,
    output logic                      pat_valid,
    output thy_tag_t                  pat_tag,
    output logic     [     PAT_W-1:0] pat_pattern,
    input  logic     [  AXI_ID_W-1:0] s_axi_awid,
    input  logic     [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic     [           7:0] s_axi_awlen,
    input  logic     [           2:0] s_axi_awsize,
    input  logic     [           1:0] s_axi_awburst,
    input  logic                      s_axi_awvalid,
    output logic                      s_axi_awready,
    input  logic     [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic     [           7:0] s_axi_wstrb,
    input  logic                      s_axi_wlast,
    input  logic                      s_axi_wvalid,
    output logic                      s_axi_wready,
    output logic     [  AXI_ID_W-1:0] s_axi_bid,
    output logic     [           1:0] s_axi_bresp,
    output logic                      s_axi_bvalid,
    input  logic                      s_axi_bready,
    input  logic     [  AXI_ID_W-1:0] s_axi_arid,
    input  logic     [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic     [           7:0] s_axi_arlen,
    input  logic     [           2:0] s_axi_arsize,
    input  logic     [           1:0] s_axi_arburst,
    input  logic                      s_axi_arvalid,
    output logic                      s_axi_arready,
    output logic     [  AXI_ID_W-1:0] s_axi_rid,
    output logic     [AXI_DATA_W-1:0] s_axi_rdata,
    output logic     [           1:0] s_axi_rresp,
    output logic                      s_axi_rlast,
    output logic                      s_axi_rvalid,
    input  logic                      s_axi_rready,
    input  logic                      load_ready,
    output logic                      load_port_busy,
    output logic                      tbl_chan_ingest_req,
    output logic                      tbl_chan_ingest_we,
    output logic     [ TBL_IDX_W-1:0] tbl_chan_ingest_index,
    output logic     [          63:0] tbl_chan_ingest_wdata,
    input  logic     [          63:0] tbl_chan_ingest_rdata,
    output logic                      tbl_chan_time_req,
    output logic                      tbl_chan_time_we,
    output logic     [ TBL_IDX_W-1:0] tbl_chan_time_index,
    output logic     [          63:0] tbl_chan_time_wdata,
    input  logic     [          63:0] tbl_chan_time_rdata,
    output logic                      tbl_corr_req,
    output logic                      tbl_corr_we,
    output logic     [ TBL_IDX_W-1:0] tbl_corr_index,
    output logic     [          63:0] tbl_corr_wdata,
    input  logic     [          63:0] tbl_corr_rdata,
    output logic                      tbl_offset_req,
    output logic                      tbl_offset_we,
    output logic     [ TBL_IDX_W-1:0] tbl_offset_index,
    output logic     [          63:0] tbl_offset_wdata,
    input  logic     [          63:0] tbl_offset_rdata
);

  thy_addr_if addr ();
  thy_pat_if pat ();
  thy_load_if load ();
  thy_table_if tbl_chan_ingest ();
  thy_table_if tbl_chan_time ();
  thy_table_if tbl_corr ();
  thy_table_if tbl_offset ();

  // Addresses, load handshake and table data in
  assign addr.valid            = addr_valid;
  assign addr.tag              = addr_tag;
  assign load.load_ready       = load_ready;
  assign tbl_chan_ingest.rdata = tbl_chan_ingest_rdata;
  assign tbl_chan_time.rdata   = tbl_chan_time_rdata;
  assign tbl_corr.rdata        = tbl_corr_rdata;
  assign tbl_offset.rdata      = tbl_offset_rdata;

  thy_ref u_ref (
      .clk            (clk),
      .rst_n          (rst_n),
      .addr           (addr),
      .pat            (pat),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .load           (load),
      .tbl_chan_ingest(tbl_chan_ingest),
      .tbl_chan_time  (tbl_chan_time),
      .tbl_corr       (tbl_corr),
      .tbl_offset     (tbl_offset)
  );

  // Patterns and load state out
  assign pat_valid             = pat.valid;
  assign pat_tag               = pat.tag;
  assign pat_pattern           = pat.pattern;
  assign load_port_busy        = load.port_busy;

  // Table buses out
  assign tbl_chan_ingest_req   = tbl_chan_ingest.req;
  assign tbl_chan_ingest_we    = tbl_chan_ingest.we;
  assign tbl_chan_ingest_index = tbl_chan_ingest.index;
  assign tbl_chan_ingest_wdata = tbl_chan_ingest.wdata;
  assign tbl_chan_time_req     = tbl_chan_time.req;
  assign tbl_chan_time_we      = tbl_chan_time.we;
  assign tbl_chan_time_index   = tbl_chan_time.index;
  assign tbl_chan_time_wdata   = tbl_chan_time.wdata;
  assign tbl_corr_req          = tbl_corr.req;
  assign tbl_corr_we           = tbl_corr.we;
  assign tbl_corr_index        = tbl_corr.index;
  assign tbl_corr_wdata        = tbl_corr.wdata;
  assign tbl_offset_req        = tbl_offset.req;
  assign tbl_offset_we         = tbl_offset.we;
  assign tbl_offset_index      = tbl_offset.index;
  assign tbl_offset_wdata      = tbl_offset.wdata;

endmodule
