// Norm unit checker

module thy_norm_chk
  import thy_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
          thy_beat_if.dst                               beat,
          thy_verdict_if.src                            verdict,
          thy_head_if.dst                               head,
          thy_query_if.src                              query,
          thy_prep_if.src                               prep,
    input logic              [width_of(NORM_STEPS)-1:0] step,
    input logic              [          NORM_STEPS-1:0] group_write
);

  localparam int unsigned SCALE_STAGE = LAT_NORM_BASE - 2;
  localparam int unsigned WRITE_STAGE = LAT_NORM_BASE;

  logic last_beat;
  logic held;
  logic ready;
  logic [LAT_NORM:1] take_history;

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

  // Delay the take by the norm latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_history <= '0;
    end else begin
      take_history <= {take_history[LAT_NORM-1:1], head.take};
    end
  end

  // Track the query from its pulse to the next take
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else if (head.take) begin
      ready <= 1'b0;
    end else if (query.valid) begin
      ready <= 1'b1;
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
  assert property (@(posedge clk) disable iff (!rst_n) query.valid |-> take_history[LAT_NORM]);

  assert_prep_with_query :
  assert property (@(posedge clk) disable iff (!rst_n) prep.valid == query.valid);

  assert_prep_energy_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) prep.valid |-> prep.energy != '0);

  // Group steps
  for (genvar group = 0; group < NORM_STEPS; group++) begin : g_group
    assert_step_after_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        head.take |-> ##(SCALE_STAGE + group) step == group);

    assert_write_after_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        head.take |-> ##(WRITE_STAGE + group) group_write == NORM_STEPS'(1 << group));
  end

  assert_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(step) < NORM_STEPS);

  assert_write_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(group_write));

  assert_write_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) group_write != '0 |-> held);

  assert_no_write_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> group_write == '0);

  // Prepared event held until the next take
  assert_query_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> $stable(
      {query.query, query.mask}
  ));

  assert_prep_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> $stable(
      {prep.cell_x, prep.cell_y, prep.energy, prep.sat_count, prep.kcode}
  ));

  // Control lines are never unknown
  assert_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {verdict.valid, head.take, query.valid, prep.valid, step, group_write}
  ));

endmodule

bind thy_norm thy_norm_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .beat       (beat),
    .verdict    (verdict),
    .head       (head),
    .query      (query),
    .prep       (prep),
    .step       (step),
    .group_write(group_write)
);
