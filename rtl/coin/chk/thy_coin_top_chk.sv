// Coincidence processor port checker

module thy_coin_top_chk
  import thy_coin_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [ N_STREAMS-1:0] s_axis_tready,
    input logic                  pready,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [AXIS_OUT_W-1:0] m_axis_tdata,
    input logic                  m_axis_tlast
);

  default clocking cb @(posedge clk);
  endclocking

  // Reset and the first cycle after it
  logic rst_n_past_q;
  logic settling;

  always_ff @(posedge clk) begin
    rst_n_past_q <= rst_n;
  end

  assign settling = !rst_n || !rst_n_past_q;

  // Input ports
  a_ready_in_reset :
  assert property (settling |-> (s_axis_tready == '0) && !pready)
  else $error("input port ready in reset or the first cycle after it");

  a_ready_after_reset :
  assert property (!settling |-> (s_axis_tready == '1) && pready)
  else $error("input port not ready outside reset");

  // Record output
  a_axis_quiet :
  assert property (settling |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset or the first cycle after it");

  a_axis_hold :
  assert property (disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ))
  else $error("m_axis record changed while stalled");

  a_axis_last :
  assert property (disable iff (!rst_n) m_axis_tlast == m_axis_tvalid)
  else $error("m_axis_tlast differs from tvalid");

  // Record layout
  logic [MODULE_W-1:0] module_a;
  logic [MODULE_W-1:0] module_b;

  assign module_a = m_axis_tdata[REC_MODULE_A_LSB+:MODULE_W];
  assign module_b = m_axis_tdata[REC_MODULE_B_LSB+:MODULE_W];

  a_record_modules :
  assert property (disable iff (!rst_n)
      m_axis_tvalid |-> (module_a <= module_b) && (32'(module_b) < N_STREAMS))
  else $error("record modules %0d and %0d out of order or range", module_a, module_b);

  a_record_reserved :
  assert property (disable iff (!rst_n)
      m_axis_tvalid |-> (m_axis_tdata[REC_A_LSB-1:REC_SIZE_LSB+SIZE_W] == '0) &&
                        (m_axis_tdata[AXIS_OUT_W-1:REC_B_LSB+REC_SIDE_W] == '0) &&
                        (m_axis_tdata[REC_A_LSB+REC_SIDE_W-1:REC_A_LSB+PAYLOAD_W] == '0) &&
                        (m_axis_tdata[REC_B_LSB+REC_SIDE_W-1:REC_B_LSB+PAYLOAD_W] == '0))
  else $error("record reserved bits set");

endmodule

bind thy_coin_top thy_coin_top_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tready(s_axis_tready),
    .pready       (pready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast)
);
