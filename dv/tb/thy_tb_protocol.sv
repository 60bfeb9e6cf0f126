// Port protocol assertions

module thy_tb_protocol
  import thy_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axis_tvalid,
    input logic                  s_axis_tready,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [    AXIS_W-1:0] m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [           7:0] s_axi_awlen,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [  AXI_ID_W-1:0] s_axi_bid,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [  AXI_ID_W-1:0] s_axi_rid,
    input logic [AXI_DATA_W-1:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,
    input logic                  s_axi_rlast,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,
    input logic                  psel,
    input logic                  penable,
    input logic                  pready
);

  int errors;
  int first_offers;
  logic armed;
  logic rst_n_past;
  longint writes_open;
  longint write_data_done;
  longint reads_open;
  logic [7:0] write_len;
  longint write_beats;
  logic [7:0] data_len;
  logic write_data_end;

  initial begin
    errors = 0;
    first_offers = 0;
    armed = 1'b0;
    rst_n_past = 1'b0;
  end

  // Count the data of a write burst by awlen, because the port does not check wlast
  assign data_len = (s_axi_awvalid && s_axi_awready) ? s_axi_awlen : write_len;
  assign write_data_end = s_axi_wvalid && s_axi_wready && write_beats == longint'(data_len);

  // Track reset and open bursts
  // The check of the reset state starts after the first edge, because flops
  // hold their random power-up value until the first edge with rst_n low.
  always @(posedge clk) begin
    armed <= 1'b1;
    rst_n_past <= rst_n;
    if (!rst_n) begin
      writes_open <= 0;
      write_data_done <= 0;
      reads_open <= 0;
      write_len <= '0;
      write_beats <= 0;
    end else begin
      writes_open <= writes_open + longint'(s_axi_awvalid && s_axi_awready)
          - longint'(s_axi_bvalid && s_axi_bready);
      write_data_done <= write_data_done + longint'(write_data_end)
          - longint'(s_axi_bvalid && s_axi_bready);
      if (s_axi_awvalid && s_axi_awready) write_len <= s_axi_awlen;
      if (s_axi_wvalid && s_axi_wready) write_beats <= write_data_end ? 0 : write_beats + 1;
      reads_open <= reads_open + longint'(s_axi_arvalid && s_axi_arready)
          - longint'(s_axi_rvalid && s_axi_rready && s_axi_rlast);
    end
  end

  // Count every failure and show the first few
  function automatic void report(input string message);
    errors++;
    if (errors <= 10) $display("[%0t] protocol: %s", $time, message);
  endfunction

  // Reset state
  property reset_quiet_p;
    @(posedge clk) armed && (!rst_n || !rst_n_past) |->
        !s_axis_tready && !s_axi_awready && !s_axi_wready && !s_axi_arready && !pready
        && !m_axis_tvalid && !s_axi_bvalid && !s_axi_rvalid;
  endproperty

  reset_quiet_a :
  assert property (reset_quiet_p)
  else report("ready or valid high in reset or the first cycle after it");

  property always_ready_p;
    @(posedge clk) armed && rst_n && rst_n_past |-> s_axis_tready && pready;
  endproperty

  always_ready_a :
  assert property (always_ready_p)
  else report("s_axis_tready or pready low outside reset");

  // Count the ports offered a transfer in the first cycle after reset
  always @(posedge clk) begin
    if (armed && rst_n && !rst_n_past)
      first_offers <= first_offers + int'(s_axis_tvalid) + int'(psel) + int'(s_axi_awvalid)
          + int'(s_axi_arvalid);
  end

  // Requests offered in the first cycle after reset
  // A write and a read offered together may take turns, so the read is only
  // checked when it comes alone.
  property first_write_taken_p;
    @(posedge clk) disable iff (!rst_n) armed && !rst_n_past && s_axi_awvalid |=> s_axi_awready;
  endproperty

  first_write_taken_a :
  assert property (first_write_taken_p)
  else report("AW offered in the first cycle after reset not taken one cycle later");

  property first_read_taken_p;
    @(posedge clk) disable iff (!rst_n)
        armed && !rst_n_past && s_axi_arvalid && !s_axi_awvalid |=> s_axi_arready;
  endproperty

  first_read_taken_a :
  assert property (first_read_taken_p)
  else report("AR offered in the first cycle after reset not taken one cycle later");

  // Output stream
  property stream_hold_p;
    @(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && !m_axis_tready |=>
        m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tlast
    );
  endproperty

  stream_hold_a :
  assert property (stream_hold_p)
  else report("m_axis record dropped or changed before it was taken");

  property stream_last_p;
    @(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tlast;
  endproperty

  stream_last_a :
  assert property (stream_last_p)
  else report("m_axis_tlast low with m_axis_tvalid");

  // Load port responses
  property write_response_hold_p;
    @(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
        s_axi_bid
    ) && $stable(
        s_axi_bresp
    );
  endproperty

  write_response_hold_a :
  assert property (write_response_hold_p)
  else report("B response dropped or changed before it was taken");

  property read_response_hold_p;
    @(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
        s_axi_rid
    ) && $stable(
        s_axi_rdata
    ) && $stable(
        s_axi_rresp
    ) && $stable(
        s_axi_rlast
    );
  endproperty

  read_response_hold_a :
  assert property (read_response_hold_p)
  else report("R beat dropped or changed before it was taken");

  property write_response_requested_p;
    @(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> writes_open > 0 && write_data_done > 0;
  endproperty

  write_response_requested_a :
  assert property (write_response_requested_p)
  else report("B response without a write burst whose data is complete");

  property read_response_requested_p;
    @(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> reads_open > 0;
  endproperty

  read_response_requested_a :
  assert property (read_response_requested_p)
  else report("R beat without an open read burst");

endmodule
