// Thyone-PET top level

module thy_top
  import thy_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [     AXIS_W-1:0] s_axis_tdata,
    input  logic [    TUSER_W-1:0] s_axis_tuser,
    input  logic                   s_axis_tlast,
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [     AXIS_W-1:0] m_axis_tdata,
    output logic                   m_axis_tlast,
    input  logic [   AXI_ID_W-1:0] s_axi_awid,
    input  logic [ AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic [AXI_BURST_W-1:0] s_axi_awburst,
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [ AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [ AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                   s_axi_wlast,
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,
    output logic [   AXI_ID_W-1:0] s_axi_bid,
    output logic [ AXI_RESP_W-1:0] s_axi_bresp,
    output logic                   s_axi_bvalid,
    input  logic                   s_axi_bready,
    input  logic [   AXI_ID_W-1:0] s_axi_arid,
    input  logic [ AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic [AXI_BURST_W-1:0] s_axi_arburst,
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    output logic [   AXI_ID_W-1:0] s_axi_rid,
    output logic [ AXI_DATA_W-1:0] s_axi_rdata,
    output logic [ AXI_RESP_W-1:0] s_axi_rresp,
    output logic                   s_axi_rlast,
    output logic                   s_axi_rvalid,
    input  logic                   s_axi_rready,
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  logic [ APB_ADDR_W-1:0] paddr,
    input  logic [ APB_DATA_W-1:0] pwdata,
    input  logic [ APB_STRB_W-1:0] pstrb,
    input  logic [ APB_PROT_W-1:0] pprot,
    output logic [ APB_DATA_W-1:0] prdata,
    output logic                   pready,
    output logic                   pslverr
);

  // Unit links
  thy_cfg_if cfg ();
  thy_count_if count ();
  thy_beat_if cal_beat ();
  thy_verdict_if verdict ();
  thy_head_if head ();
  thy_query_if norm_query ();
  thy_prep_if prep ();
  thy_launch_if launch ();
  thy_addr_if addr ();
  thy_pat_if pat ();
  thy_cand_if cand ();
  thy_decision_if decision ();
  thy_result_if result ();
  thy_time_if time_result ();
  thy_load_if load ();

  // Table buses
  thy_table_if tbl_chan_ingest ();
  thy_table_if tbl_chan_time ();
  thy_table_if tbl_corr ();
  thy_table_if tbl_offset ();

  // Frames, calibration and queue
  thy_ingest u_ingest (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .cfg          (cfg),
      .beat         (cal_beat),
      .verdict      (verdict),
      .head         (head),
      .launch       (launch),
      .tbl          (tbl_chan_ingest),
      .count        (count)
  );

  // Energy, query and centroid
  thy_norm u_norm (
      .clk    (clk),
      .rst_n  (rst_n),
      .beat   (cal_beat),
      .verdict(verdict),
      .head   (head),
      .query  (norm_query),
      .prep   (prep)
  );

  // Window and schedule
  thy_coarse u_coarse (
      .clk     (clk),
      .rst_n   (rst_n),
      .prep    (prep),
      .launch  (launch),
      .addr    (addr),
      .decision(decision),
      .tbl     (tbl_corr)
  );

  // Library and load port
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

  // Distance lanes
  thy_dist u_dist (
      .clk  (clk),
      .rst_n(rst_n),
      .query(norm_query),
      .pat  (pat),
      .cand (cand)
  );

  // Selector and pass decision
  thy_knn u_knn (
      .clk     (clk),
      .rst_n   (rst_n),
      .cand    (cand),
      .decision(decision),
      .result  (result)
  );

  // Event time
  thy_time u_time (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat      (cal_beat),
      .verdict   (verdict),
      .decision  (decision),
      .time_out  (time_result),
      .tbl_chan  (tbl_chan_time),
      .tbl_offset(tbl_offset)
  );

  // Registers, counters and output
  thy_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .cfg          (cfg),
      .count        (count),
      .verdict      (verdict),
      .launch       (launch),
      .decision     (decision),
      .result       (result),
      .time_in      (time_result),
      .load         (load)
  );

endmodule
