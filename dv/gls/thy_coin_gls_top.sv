// Coincidence processor netlist shell

// Clock the netlist 0.1 ns after the testbench and move its reset 0.2 ns
// after the testbench's. The monitors then read the outputs of the cycle
// before, whatever order Verilator evaluates the partitions and cells in.
module thy_coin_top
  import thy_coin_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           sync,
    input  logic [          N_STREAMS-1:0] s_axis_tvalid,
    output logic [          N_STREAMS-1:0] s_axis_tready,
    input  logic [AXIS_IN_W*N_STREAMS-1:0] s_axis_tdata,
    output logic                           m_axis_tvalid,
    input  logic                           m_axis_tready,
    output logic [         AXIS_OUT_W-1:0] m_axis_tdata,
    output logic                           m_axis_tlast,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic [         APB_ADDR_W-1:0] paddr,
    input  logic [                   31:0] pwdata,
    input  logic [                    3:0] pstrb,
    input  logic [                    2:0] pprot,
    output logic [                   31:0] prdata,
    output logic                           pready,
    output logic                           pslverr
);
  timeunit 1ns; timeprecision 1ps;

  localparam realtime CLOCK_SKEW = 0.1ns;
  localparam realtime RESET_SKEW = 0.2ns;

  logic netlist_clk;
  logic netlist_rst_n;

  assign #(CLOCK_SKEW) netlist_clk   = clk;
  assign #(RESET_SKEW) netlist_rst_n = rst_n;

  // Synthesized netlist
  thy_coin_gls_netlist u_netlist (
      .clk          (netlist_clk),
      .rst_n        (netlist_rst_n),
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

endmodule
