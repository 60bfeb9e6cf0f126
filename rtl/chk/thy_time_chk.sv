// Time unit checker

module thy_time_chk
  import thy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic beat_valid,
    input logic beat_last,
    input logic final_decision,
    input logic time_valid,
    input logic result_push,
    input logic result_empty,
    input logic result_full,
    input logic mean_valid,
    input logic verdict_due,
    input logic early_done,
    input logic table_offset_req,
    input logic table_chan_req,
    input logic table_chan_we
);

  localparam int unsigned EARLY_DONE_LAT = 6;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Result queue
  a_no_overflow :
  assert property (result_push |-> !result_full)
  else $error("time result pushed into a full queue");

  a_no_underflow :
  assert property (final_decision |-> !result_empty)
  else $error("final decision with no time result queued");

  // Verdict meets the mean of its own frame
  a_verdict_aligned :
  assert property (verdict_due == mean_valid)
  else $error("delayed verdict and time mean out of step");

  a_mean_follows_last :
  assert property (beat_valid && beat_last |-> ##EARLY_DONE_LAT early_done)
  else $error("frame end not seen by the earliest-stamp stage");

  // Latency to the time interface
  a_time_latency :
  assert property (final_decision |-> ##LAT_RESULT time_valid)
  else $error("time result missing two cycles after a final decision");

  a_time_cause :
  assert property (time_valid |-> $past(final_decision, LAT_RESULT))
  else $error("time result without a final decision");

  // Table bus and engine never share a table port
  a_offset_port_free :
  assert property (!(table_offset_req && final_decision))
  else $error("offset table bus access during a final decision");

  a_chan_port_free :
  assert property (!(table_chan_req && table_chan_we && beat_valid))
  else $error("channel table write during a beat lookup");

endmodule

bind thy_time thy_time_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .beat_valid      (beat.valid),
    .beat_last       (beat.last),
    .final_decision  (final_decision),
    .time_valid      (time_out.valid),
    .result_push     (result_push),
    .result_empty    (result_empty),
    .result_full     (result_full),
    .mean_valid      (mean_valid),
    .verdict_due     (verdict_due),
    .early_done      (early_done),
    .table_offset_req(tbl_offset.req),
    .table_chan_req  (tbl_chan.req),
    .table_chan_we   (tbl_chan.we)
);
