// Coincidence processor reset check from X

`timescale 1ns / 1ps

`ifndef THY_COIN_N_STREAMS
`define THY_COIN_N_STREAMS 48
`endif

module thy_coin_gls_reset;

  localparam real HALF_PERIOD = 1.302;
  localparam integer RESET_CYCLES = 8;
  localparam integer AFTER_CYCLES = 16;

  localparam integer N_STREAMS = `THY_COIN_N_STREAMS;
  localparam integer AXIS_IN_W = 128;
  localparam integer AXIS_OUT_W = 256;
  localparam integer APB_ADDR_W = 12;

  localparam integer CONTROLS = N_STREAMS + 3;
  localparam integer DATA_W = AXIS_OUT_W + 32;

  reg clk;
  reg rst_n;
  reg sync;
  integer edges;
  integer errors;
  integer checked;
  integer unknown_at_start;
  integer i;

  reg [N_STREAMS-1:0] s_axis_tvalid;
  wire [N_STREAMS-1:0] s_axis_tready;
  reg [AXIS_IN_W*N_STREAMS-1:0] s_axis_tdata;
  wire m_axis_tvalid;
  reg m_axis_tready;
  wire [AXIS_OUT_W-1:0] m_axis_tdata;
  wire m_axis_tlast;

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
  wire [DATA_W-1:0] data_outputs;

  // Netlist under test
  thy_coin_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sync         (sync),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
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

  // Gather the control and data outputs
  assign controls = {s_axis_tready, m_axis_tvalid, pready, pslverr};
  assign data_outputs = {m_axis_tdata, prdata};

  function automatic integer unknown_bits;
    input [DATA_W-1:0] value;
    integer bit_index;
    begin
      unknown_bits = 0;
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1)
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) unknown_bits = unknown_bits + 1;
    end
  endfunction

  function automatic [8*16-1:0] control_name;
    input integer index;
    begin
      case (index)
        2: control_name = "m_axis_tvalid";
        1: control_name = "pready";
        0: control_name = "pslverr";
        default: control_name = "s_axis_tready";
      endcase
    end
  endfunction

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Count rising edges
  initial edges = 0;

  always @(posedge clk) edges = edges + 1;

  // Check the controls half a period after each edge in the window
  always @(negedge clk) begin
    if (edges >= 1 && edges <= RESET_CYCLES + AFTER_CYCLES) begin
      checked = checked + 1;
      for (i = 0; i < CONTROLS; i = i + 1) begin
        if (controls[i] !== 1'b0 && controls[i] !== 1'b1) begin
          errors = errors + 1;
          $display("reset: ERROR edge %0d (rst_n %b): %0s bit %0d is %b", edges, rst_n,
                   control_name(i), (i >= 3) ? i - 3 : 0, controls[i]);
        end
      end
      $display("reset: edge %0d rst_n %b s_axis_tready %b m_axis_tvalid %b pready %b pslverr %b",
               edges, rst_n, s_axis_tready, m_axis_tvalid, pready, pslverr);
    end
  end

  initial begin
    errors = 0;
    checked = 0;

    // Hold every input idle
    rst_n = 1'b0;
    sync = 1'b0;
    s_axis_tvalid = {N_STREAMS{1'b0}};
    s_axis_tdata = {AXIS_IN_W * N_STREAMS{1'b0}};
    m_axis_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = {APB_ADDR_W{1'b0}};
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;

    // Require unknown data before the first edge, or the check proves nothing
    #(HALF_PERIOD / 2);
    unknown_at_start = unknown_bits(data_outputs);
    $display("reset: %0d streams, before edge 1 %0d of %0d data output bits unknown", N_STREAMS,
             unknown_at_start, DATA_W);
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

    // Conclude after the last checked edge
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
