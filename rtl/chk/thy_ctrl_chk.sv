// Control unit checker

module thy_ctrl_chk
  import thy_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        psel,
    input logic                                        penable,
    input logic                                        pwrite,
    input logic [       APB_ADDR_W-1:0]                paddr,
    input logic [       APB_DATA_W-1:0]                pwdata,
    input logic [       APB_DATA_W-1:0]                prdata,
    input logic                                        pready,
    input logic                                        pslverr,
    input logic                                        m_axis_tvalid,
    input logic                                        m_axis_tready,
    input logic [           AXIS_W-1:0]                m_axis_tdata,
    input logic                                        m_axis_tlast,
    /* verilator lint_off UNUSEDSIGNAL */  // The re-centered count stands outside the counter identity.
    input logic [         COUNTERS-2:0][COUNTER_W-1:0] counter,
    // verilator lint_on UNUSEDSIGNAL
    input logic [          LEVEL_W-1:0]                level,
    input logic [$clog2(CREDITS+1)-1:0]                credits_used,
    input logic                                        launch_valid,
    input logic                                        credit_avail,
    input logic                                        result_valid,
    input logic                                        time_valid,
    input logic                                        descriptor_empty,
    input logic                                        descriptor_full,
    input logic                                        record_full
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Every frame in flight or counted once
  logic [31:0] closed;

  assign closed = counter[1] + counter[2] + counter[3] + counter[4] + counter[5] + counter[6] +
                  counter[7] + counter[8] + 32'(level) + 32'(credits_used);

  a_conservation :
  assert property (counter[0] == closed)
  else $error("counters do not close: accepted %0d, other terms %0d", counter[0], closed);

  // Credits and FIFOs
  a_credit_bound :
  assert property (32'(credits_used) <= CREDITS)
  else $error("more credits in use than exist");

  a_launch_credit :
  assert property (launch_valid |-> $past(credit_avail))
  else $error("launch without a credit in the cycle before");

  a_descriptor_push :
  assert property (launch_valid |-> !descriptor_full)
  else $error("descriptor pushed into a full FIFO");

  a_descriptor_pop :
  assert property (result_valid |-> !descriptor_empty)
  else $error("record packed with no descriptor queued");

  a_record_push :
  assert property (result_valid |-> !record_full)
  else $error("record written into a full output FIFO");

  a_time_with_result :
  assert property (time_valid == result_valid)
  else $error("time and search result out of step");

  // Output stream
  a_axis_hold :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata))
  else $error("m_axis payload changed while stalled");

  a_axis_last :
  assert property (m_axis_tlast == m_axis_tvalid)
  else $error("m_axis_tlast differs from tvalid");

  // APB requester side
  a_apb_enable_with_select :
  assert property (penable |-> psel)
  else $error("penable without psel");

  a_apb_setup_then_access :
  assert property (psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by access");

  a_apb_stable :
  assert property (psel && !penable |=> $stable(paddr) && $stable(pwrite) && $stable(pwdata))
  else $error("APB address or data changed between setup and access");

  a_apb_hold :
  assert property (psel && penable && !pready |=> psel && penable && $stable(paddr))
  else $error("APB access dropped before pready");

  // APB completer side
  a_apb_no_wait :
  assert property ($past(rst_n) |-> pready)
  else $error("pready low outside reset");

  a_apb_error_in_access :
  assert property (pslverr |-> psel && penable && pready)
  else $error("pslverr outside an access phase");

  a_apb_error_data :
  assert property (pslverr && !pwrite |-> prdata == '0)
  else $error("unmapped read returned data");

endmodule

bind thy_ctrl thy_ctrl_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tlast    (m_axis_tlast),
    .counter         (counter),
    .level           (count.level),
    .credits_used    (credits_used),
    .launch_valid    (launch.valid),
    .credit_avail    (launch.credit_avail),
    .result_valid    (result.valid),
    .time_valid      (time_in.valid),
    .descriptor_empty(u_out.descriptor_empty),
    .descriptor_full (u_out.descriptor_full),
    .record_full     (u_out.out_full)
);
