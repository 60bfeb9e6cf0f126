// Histogrammer top level

module thy_hist_top
  import thy_hist_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  frame,
    output logic                  irq,
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [    AXIS_W-1:0] s_axis_tdata,
    input  logic                  s_axis_tlast,
    output logic [      ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [     LEN_W-1:0] m_axi_awlen,
    output logic [    SIZE_W-1:0] m_axi_awsize,
    output logic [   BURST_W-1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [    DATA_W-1:0] m_axi_wdata,
    output logic [    STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [      ID_W-1:0] m_axi_bid,
    input  logic [    RESP_W-1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [      ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [     LEN_W-1:0] m_axi_arlen,
    output logic [    SIZE_W-1:0] m_axi_arsize,
    output logic [   BURST_W-1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [      ID_W-1:0] m_axi_rid,
    input  logic [    DATA_W-1:0] m_axi_rdata,
    input  logic [    RESP_W-1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr
);

  // Handshake outputs before the reset gate
  logic s_axis_tready_unit;
  logic m_axi_awvalid_unit;
  logic m_axi_wvalid_unit;
  logic m_axi_bready_unit;
  logic m_axi_arvalid_unit;
  logic m_axi_rready_unit;
  logic pready_unit;

  // Hold every handshake low while rst_n is low, because the registers that
  // drive them take their reset value only at the next clock edge
  assign s_axis_tready = s_axis_tready_unit && rst_n;
  assign m_axi_awvalid = m_axi_awvalid_unit && rst_n;
  assign m_axi_wvalid = m_axi_wvalid_unit && rst_n;
  assign m_axi_bready = m_axi_bready_unit && rst_n;
  assign m_axi_arvalid = m_axi_arvalid_unit && rst_n;
  assign m_axi_rready = m_axi_rready_unit && rst_n;
  assign pready = pready_unit && rst_n;

  // Unit links
  thy_hist_cfg_if cfg ();
  thy_hist_record_if record ();
  thy_hist_point_if point ();
  thy_hist_bin_if bin ();
  thy_hist_update_if update ();
  thy_hist_credit_if credit ();
  thy_hist_mem_if mem ();
  thy_hist_clear_if clear ();
  thy_hist_bank_if bank_link ();
  thy_hist_count_if count ();

  // Record decode, bank tag and credits
  thy_hist_in u_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready_unit),
      .s_axis_tdata (s_axis_tdata),
      .cfg          (cfg),
      .record       (record),
      .credit       (credit),
      .count        (count)
  );

  // Module table and scanner points
  thy_hist_geom u_geom (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .record(record),
      .point (point),
      .count (count)
  );

  // Fold, CORDIC and bins
  thy_hist_lor u_lor (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .point(point),
      .bin  (bin),
      .count(count)
  );

  // Strides, bank range and update FIFO
  thy_hist_addr u_addr (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .bin   (bin),
      .update(update),
      .credit(credit),
      .count (count)
  );

  // Pending table and data RAM
  thy_hist_rmw u_rmw (
      .clk   (clk),
      .rst_n (rst_n),
      .update(update),
      .mem   (mem),
      .count (count)
  );

  // Bank clear bursts
  thy_hist_clear u_clear (
      .clk  (clk),
      .rst_n(rst_n),
      .bank (bank_link),
      .clear(clear)
  );

  // AXI4 master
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
      .m_axi_awvalid(m_axi_awvalid_unit),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid_unit),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready_unit),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid_unit),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready_unit)
  );

  // Registers, banks, swap and counters
  thy_hist_ctrl u_ctrl (
      .clk    (clk),
      .rst_n  (rst_n),
      .frame  (frame),
      .irq    (irq),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready_unit),
      .pslverr(pslverr),
      .cfg    (cfg),
      .bank   (bank_link),
      .count  (count)
  );

endmodule
