// Norm unit checker

module thy_norm_chk
  import thy_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          thy_beat_if.dst    beat,
          thy_verdict_if.src verdict,
          thy_head_if.dst    head,
          thy_query_if.src   query,
          thy_prep_if.src    prep
);

  logic last_beat;
  logic held;

  assign last_beat = beat.valid && beat.last;

  // Track the held event independently of the design
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else if (head.take) begin
      held <= 1'b1;
    end else if (query.load) begin
      held <= 1'b0;
    end
  end

  // Verdict timing
  assert_verdict_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) last_beat |-> ##2 verdict.valid);

  assert_verdict_has_last :
  assert property (@(posedge clk) disable iff (!rst_n) verdict.valid |-> $past(last_beat, 2));

  assert_verdict_slot :
  assert property (@(posedge clk) disable iff (!rst_n) verdict.valid |-> verdict.slot == $past(
      beat.slot, 2
  ));

  assert_accept_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict.valid && verdict.accept |-> verdict.energy != '0);

  // Take handshake
  assert_take_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head.take |-> head.valid);

  assert_take_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) head.take |-> !held);

  assert_load_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) query.load |-> held);

  // Prep latency
  assert_query_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) head.take |-> ##LAT_NORM query.valid);

  assert_query_has_take :
  assert property (@(posedge clk) disable iff (!rst_n) query.valid |-> $past(head.take, LAT_NORM));

  assert_prep_with_query :
  assert property (@(posedge clk) disable iff (!rst_n) prep.valid == query.valid);

  assert_prep_energy_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) prep.valid |-> prep.energy != '0);

  // Control lines are never unknown
  assert_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {verdict.valid, head.take, query.valid, prep.valid}
  ));

endmodule

bind thy_norm thy_norm_chk u_chk (.*);
