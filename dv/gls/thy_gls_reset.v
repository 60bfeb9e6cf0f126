// Gate-level reset check from X

`timescale 1ns / 1ps

module thy_gls_reset;

  localparam real HALF_PERIOD = 1.302;
  localparam integer RESET_CYCLES = 8;
  localparam integer AFTER_CYCLES = 16;

  localparam integer AXIS_W = 128;
  localparam integer TUSER_W = 12;
  localparam integer AXI_ID_W = 4;
  localparam integer AXI_ADDR_W = 24;
  localparam integer AXI_DATA_W = 64;
  localparam integer APB_ADDR_W = 12;

  localparam integer CONTROLS = 9;

  reg clk;
  reg rst_n;
  integer edges;
  integer errors;
  integer checked;
  integer i;

  reg s_axis_tvalid;
  wire s_axis_tready;
  reg [AXIS_W-1:0] s_axis_tdata;
  reg [TUSER_W-1:0] s_axis_tuser;
  reg s_axis_tlast;
  wire m_axis_tvalid;
  reg m_axis_tready;
  wire [AXIS_W-1:0] m_axis_tdata;
  wire m_axis_tlast;

  reg [AXI_ID_W-1:0] s_axi_awid;
  reg [AXI_ADDR_W-1:0] s_axi_awaddr;
  reg [7:0] s_axi_awlen;
  reg [2:0] s_axi_awsize;
  reg [1:0] s_axi_awburst;
  reg s_axi_awvalid;
  wire s_axi_awready;
  reg [AXI_DATA_W-1:0] s_axi_wdata;
  reg [7:0] s_axi_wstrb;
  reg s_axi_wlast;
  reg s_axi_wvalid;
  wire s_axi_wready;
  wire [AXI_ID_W-1:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  wire s_axi_bvalid;
  reg s_axi_bready;
  reg [AXI_ID_W-1:0] s_axi_arid;
  reg [AXI_ADDR_W-1:0] s_axi_araddr;
  reg [7:0] s_axi_arlen;
  reg [2:0] s_axi_arsize;
  reg [1:0] s_axi_arburst;
  reg s_axi_arvalid;
  wire s_axi_arready;
  wire [AXI_ID_W-1:0] s_axi_rid;
  wire [AXI_DATA_W-1:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_rvalid;
  reg s_axi_rready;

  reg psel;
  reg penable;
  reg pwrite;
  reg [APB_ADDR_W-1:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  wire [CONTROLS-1:0] controls;
  wire [AXIS_W+AXI_DATA_W+31:0] data_outputs;
  integer unknown_at_start;

  // Netlist under test
  thy_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  // Control outputs in report order
  assign controls = {
    s_axis_tready,
    m_axis_tvalid,
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    pready,
    pslverr
  };

  assign data_outputs = {m_axis_tdata, s_axi_rdata, prdata};

  function automatic integer unknown_bits;
    input [AXIS_W+AXI_DATA_W+31:0] value;
    integer bit_index;
    begin
      unknown_bits = 0;
      for (bit_index = 0; bit_index < AXIS_W + AXI_DATA_W + 32; bit_index = bit_index + 1)
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) unknown_bits = unknown_bits + 1;
    end
  endfunction

  function automatic [8*16-1:0] control_name;
    input integer index;
    begin
      case (index)
        8: control_name = "s_axis_tready";
        7: control_name = "m_axis_tvalid";
        6: control_name = "s_axi_awready";
        5: control_name = "s_axi_wready";
        4: control_name = "s_axi_bvalid";
        3: control_name = "s_axi_arready";
        2: control_name = "s_axi_rvalid";
        1: control_name = "pready";
        default: control_name = "pslverr";
      endcase
    end
  endfunction

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Count rising edges
  initial edges = 0;

  always @(posedge clk) edges = edges + 1;

  // Check the controls half a period after every edge in the window
  always @(negedge clk) begin
    if (edges >= 1 && edges <= RESET_CYCLES + AFTER_CYCLES) begin
      checked = checked + 1;
      for (i = 0; i < CONTROLS; i = i + 1) begin
        if (controls[i] !== 1'b0 && controls[i] !== 1'b1) begin
          errors = errors + 1;
          $display("reset: ERROR edge %0d (rst_n %b): %0s is %b", edges, rst_n, control_name(i),
                   controls[i]);
        end
      end
      $display("reset: edge %0d rst_n %b controls %b", edges, rst_n, controls);
    end
  end

  // Idle inputs, reset, release
  initial begin
    errors = 0;
    checked = 0;

    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = {AXIS_W{1'b0}};
    s_axis_tuser = {TUSER_W{1'b0}};
    s_axis_tlast = 1'b0;
    m_axis_tready = 1'b1;
    s_axi_awid = {AXI_ID_W{1'b0}};
    s_axi_awaddr = {AXI_ADDR_W{1'b0}};
    s_axi_awlen = 8'd0;
    s_axi_awsize = 3'd0;
    s_axi_awburst = 2'd0;
    s_axi_awvalid = 1'b0;
    s_axi_wdata = {AXI_DATA_W{1'b0}};
    s_axi_wstrb = 8'd0;
    s_axi_wlast = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_bready = 1'b1;
    s_axi_arid = {AXI_ID_W{1'b0}};
    s_axi_araddr = {AXI_ADDR_W{1'b0}};
    s_axi_arlen = 8'd0;
    s_axi_arsize = 3'd0;
    s_axi_arburst = 2'd0;
    s_axi_arvalid = 1'b0;
    s_axi_rready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = {APB_ADDR_W{1'b0}};
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;

    // Confirm that the flops start unknown, or the check proves nothing
    #(HALF_PERIOD / 2);
    unknown_at_start = unknown_bits(data_outputs);
    $display("reset: before edge 1, %0d of %0d data output bits unknown, controls %b",
             unknown_at_start, AXIS_W + AXI_DATA_W + 32, controls);
    if (unknown_at_start == 0) begin
      errors = errors + 1;
      $display("reset: ERROR no unknown data output bit before the first edge");
    end

    // Release rst_n between edges, after the last edge that samples it low
    wait (edges == RESET_CYCLES);
    @(negedge clk);
    #(HALF_PERIOD / 2);
    rst_n = 1'b1;
    $display("reset: rst_n released after edge %0d", edges);

    wait (edges == RESET_CYCLES + AFTER_CYCLES);
    @(negedge clk);
    #(HALF_PERIOD / 2);
    $display("reset: after edge %0d, %0d data output bits unknown", edges, unknown_bits(
             data_outputs));
    $display("reset: edges 1 to %0d checked with rst_n low, %0d to %0d after release",
             RESET_CYCLES, RESET_CYCLES + 1, RESET_CYCLES + AFTER_CYCLES);
    if (errors == 0 && checked == RESET_CYCLES + AFTER_CYCLES) $display("reset: PASS");
    else $display("reset: FAIL, %0d unknown values in %0d checked edges", errors, checked);
    $finish;
  end

endmodule
