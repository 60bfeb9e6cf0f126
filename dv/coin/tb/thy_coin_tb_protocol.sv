// Port protocol checks

module thy_coin_tb_protocol
  import thy_coin_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [ N_STREAMS-1:0] s_axis_tready,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [AXIS_OUT_W-1:0] m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic                  psel,
    input logic                  penable,
    input logic                  pready,
    input logic                  pslverr
);

  int errors;
  string first_error;
  logic rst_n_past;

  initial begin
    errors = 0;
    first_error = "";
    rst_n_past = 1'b0;
  end

  always @(posedge clk) rst_n_past <= rst_n;

  // Count every failure and show the first few
  function automatic void report(input string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 10) $display("[%0t] protocol: %s", $time, message);
  endfunction

  // Quiet in reset and the first cycle after it
  property reset_no_tready_p;
    @(posedge clk) !rst_n || !rst_n_past |-> s_axis_tready == '0;
  endproperty

  reset_no_tready_a :
  assert property (reset_no_tready_p)
  else report("s_axis_tready high in reset or the first cycle after it");

  property reset_no_pready_p;
    @(posedge clk) !rst_n || !rst_n_past |-> !pready;
  endproperty

  reset_no_pready_a :
  assert property (reset_no_pready_p)
  else report("pready high in reset or the first cycle after it");

  property reset_no_record_p;
    @(posedge clk) !rst_n || !rst_n_past |-> !m_axis_tvalid;
  endproperty

  reset_no_record_a :
  assert property (reset_no_record_p)
  else report("m_axis_tvalid high in reset or the first cycle after it");

  // Inputs always ready after that
  property inputs_ready_p;
    @(posedge clk) rst_n && rst_n_past |-> s_axis_tready == '1;
  endproperty

  inputs_ready_a :
  assert property (inputs_ready_p)
  else report("s_axis_tready low outside reset");

  // Access phase without wait states
  // Outside an access phase pready is left free, as APB allows, and the
  // design may hold it high.
  property access_ready_p;
    @(posedge clk) rst_n && rst_n_past && psel && penable |-> pready;
  endproperty

  access_ready_a :
  assert property (access_ready_p)
  else report("pready low in an access phase");

  property error_in_access_p;
    @(posedge clk) pslverr |-> psel && penable && pready;
  endproperty

  error_in_access_a :
  assert property (error_in_access_p)
  else report("pslverr high outside the last cycle of an access");

  // Records held until taken
  property record_hold_p;
    @(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && !m_axis_tready |=>
        m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tlast
    );
  endproperty

  record_hold_a :
  assert property (record_hold_p)
  else report("m_axis record dropped or changed before it was taken");

  property record_last_p;
    @(posedge clk) m_axis_tvalid |-> m_axis_tlast;
  endproperty

  record_last_a :
  assert property (record_last_p)
  else report("m_axis_tlast low with m_axis_tvalid");

endmodule
