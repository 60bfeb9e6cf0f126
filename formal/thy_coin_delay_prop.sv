// Opener queue occupancy proof

module thy_coin_delay_prop
  import thy_coin_pkg::*;
#(
    parameter int unsigned VALUE_W = 7,
    parameter int unsigned WINDOW  = 0,
    parameter int unsigned DELAY   = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    load,
    input logic                    step,
    input logic                    raise,
    input logic                    dip,
    input logic                    open,
    input logic                    prompt_ready,
    input logic     [STREAM_W-1:0] stream_pick,
    input payload_t                payload_pick,
    input logic                    accept_pick,
    input logic                    record_ready,
    input logic     [ VALUE_W-1:0] start
);

  `include "thy_coin_small_time.svh"

  localparam int unsigned LINE = 4;
  localparam int unsigned WAITING_W = OPENER_W + 1;
  localparam int unsigned SPAN_W = DELAY_W + 1;

  thy_coin_cfg_if cfg ();
  thy_coin_merged_if merged ();
  thy_coin_opener_if opener ();
  thy_coin_accept_if accept ();
  thy_coin_record_if record ();
  thy_coin_count_if count ();

  thy_coin_delay u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .merged(merged),
      .opener(opener),
      .accept(accept),
      .record(record),
      .count (count)
  );

  // Hold one configuration that the joint rules accept
  localparam logic [WINDOW_W-1:0] WINDOW_FIELD = WINDOW_W'(WINDOW);
  localparam logic [DELAY_W-1:0] DELAY_FIELD = DELAY_W'(DELAY);
  localparam bit ACCEPTED = (DELAY > WINDOW) &&
      (DELAY + WINDOW + 1 <= (OPENER_DEPTH - 1) * (WINDOW + 1));

  if (!ACCEPTED) begin : g_refused
    $error("WINDOW %0d and DELAY %0d fail the joint rules", WINDOW, DELAY);
  end

  assign cfg.enable = 1'b1;
  assign cfg.window = WINDOW_FIELD;
  assign cfg.delay = DELAY_FIELD;
  assign cfg.policy = POLICY_ALL_PAIRS;
  assign cfg.late_limit = RESET_LATE_LIMIT;
  assign cfg.lead = RESET_LEAD;
  assign cfg.e_low = '0;
  assign cfg.e_high = RESET_E_HIGH;
  assign cfg.now = '0;
  assign cfg.floor_time = '0;
  assign cfg.reload = 1'b0;

  assign accept.accept = accept_pick;
  assign record.ready = record_ready;

  // Merged singles in time order, each held until taken, with the bound below them
  logic   head_valid;
  value_t head_value;
  value_t limit;
  logic   take;

  assign take = merged.valid && merged.prompt_ready && merged.delay_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      limit <= value_t'(start);
    end else begin
      if (load && (!head_valid || take)) begin
        head_valid <= 1'b1;
        head_value <= step ? moved(limit, 1'b1) : limit;
        limit <= step ? moved(limit, 1'b1) : limit;
      end else if (take) begin
        head_valid <= 1'b0;
      end else if (!head_valid && raise) begin
        limit <= moved(limit, 1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load && (!head_valid || take)) begin
      merged.single.stream  <= stream_pick;
      merged.single.payload <= payload_pick;
    end
  end

  assign merged.valid = head_valid;
  assign merged.single.time_ext = time_of(head_value);
  assign merged.bound = time_of(dip ? moved(limit, 1'b0) : limit);
  assign merged.prompt_ready = prompt_ready;

  // Open a group at a take more than WINDOW after the last opener, as the prompt unit does
  logic   opened;
  value_t opener_value;
  logic   opening;

  assign opening = take && open &&
      (!opened || (sum_t'(head_value) - sum_t'(opener_value) > sum_t'(WINDOW_FIELD)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened <= 1'b0;
    end else if (opening) begin
      opened <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (opening) begin
      opener_value <= head_value;
    end
  end

  assign opener.valid  = opening;
  assign opener.single = merged.single;

  // Count the waiting openers
  logic [WAITING_W-1:0] waiting;

  assign waiting = WAITING_W'(u_dut.lined_q) + WAITING_W'(u_dut.queued_q);

  // Place each waiting opener by its line slot or its queue slot
  localparam int unsigned LINE_W = $clog2(LINE + 1);
  localparam int unsigned QUEUE_DEPTH = OPENER_DEPTH - LINE;
  localparam int unsigned QUEUE_W = width_of(QUEUE_DEPTH);
  localparam int unsigned GAP_W = VALUE_W + WAITING_W + $clog2(WINDOW + 2) + 1;

  typedef logic signed [GAP_W-1:0] gap_t;

  localparam gap_t WINDOW_GAP = gap_t'(WINDOW);
  localparam gap_t SPAN_GAP = gap_t'(DELAY + WINDOW);

  // Distance from an earlier value to a later one
  function automatic gap_t gap(input value_t later, input value_t earlier);
    return gap_t'(later) - gap_t'(earlier);
  endfunction

  // Least distance from an opener to the newest when that many openers follow it
  function automatic gap_t least_gap(input logic [WAITING_W-1:0] behind);
    return gap_t'(behind) * (WINDOW_GAP + 1);
  endfunction

  // Step a queue pointer with wrap
  function automatic logic [QUEUE_W-1:0] step_slot(input logic [QUEUE_W-1:0] pointer);
    return (pointer == QUEUE_W'(QUEUE_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  logic   [QUEUE_DEPTH-1:0][QUEUE_W-1:0] queue_place;
  logic   [QUEUE_DEPTH-1:0]              queue_live;
  value_t [QUEUE_DEPTH-1:0]              queue_value;
  value_t [       LINE-1:0]              line_value;
  value_t                                line_newest;
  logic   [      QUEUE_W:0]              write_sum;
  logic   [    QUEUE_W-1:0]              write_expected;

  // Count each queue slot's place behind the read pointer
  always_comb begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (QUEUE_W'(slot) >= u_dut.read_q) begin
        queue_place[slot] = QUEUE_W'(slot) - u_dut.read_q;
      end else begin
        queue_place[slot] = QUEUE_W'(slot + QUEUE_DEPTH) - u_dut.read_q;
      end
      queue_live[slot]  = OPENER_W'(queue_place[slot]) < u_dut.queued_q;
      queue_value[slot] = value_of(u_dut.queue_q[slot].time_ext);
    end

    line_newest = value_of(u_dut.line_q[0].single.time_ext);
    for (int slot = 0; slot < LINE; slot++) begin
      line_value[slot] = value_of(u_dut.line_q[slot].single.time_ext);
      if (LINE_W'(slot + 1) == u_dut.lined_q) begin
        line_newest = line_value[slot];
      end
    end

    write_sum = (QUEUE_W + 1)'(u_dut.read_q) + (QUEUE_W + 1)'(u_dut.queued_q);
    write_expected = QUEUE_W'(write_sum);
    if (write_sum >= (QUEUE_W + 1)'(QUEUE_DEPTH)) begin
      write_expected = QUEUE_W'(write_sum - (QUEUE_W + 1)'(QUEUE_DEPTH));
    end
  end

  // Remember the last single taken
  logic   taken_valid;
  value_t taken_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid <= 1'b0;
    end else if (take) begin
      taken_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      taken_value <= head_value;
    end
  end

  // Openers wait in time order more than WINDOW apart, the oldest within the span of the last
  // single taken. Each also lies far enough below the newest opener to bound the count without
  // adding up the gaps, which keeps the induction step small at large depths.
  logic counts_agree;
  logic frames_agree;
  logic spacing_agrees;
  logic source_agrees;

  always_comb begin
    counts_agree = (u_dut.lined_q <= LINE) && (u_dut.queued_q <= QUEUE_DEPTH) &&
        ((u_dut.queued_q == '0) || (u_dut.lined_q != '0)) && (u_dut.read_q < QUEUE_DEPTH) &&
        (u_dut.write_q == write_expected) &&
        (!(head_valid || taken_valid) || (u_dut.span_q == SPAN_W'(DELAY + WINDOW)));

    // Check the line against its frames and the newest opener
    frames_agree = 1'b1;
    spacing_agrees = (waiting == '0) ||
        (opened && taken_valid && (gap(taken_value, line_value[0]) <= SPAN_GAP));
    for (int slot = 0; slot < LINE; slot++) begin
      if (LINE_W'(slot) < u_dut.lined_q) begin
        frames_agree = frames_agree && is_small(u_dut.line_q[slot].single.time_ext) &&
            (u_dut.line_q[slot].last ==
             u_dut.line_q[slot].single.time_ext + TIME_W'(DELAY + WINDOW));
        spacing_agrees = spacing_agrees &&
            (gap(opener_value, line_value[slot]) >= least_gap(waiting - WAITING_W'(slot + 1)));
      end
      if (LINE_W'(slot + 1) < u_dut.lined_q) begin
        spacing_agrees = spacing_agrees && (gap(line_value[slot+1], line_value[slot]) > WINDOW_GAP);
      end
    end

    // Check the queue slot by slot, then its oldest against the newest in the line
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (queue_live[slot]) begin
        frames_agree = frames_agree && is_small(u_dut.queue_q[slot].time_ext);
        spacing_agrees = spacing_agrees &&
            (gap(opener_value, queue_value[slot]) >=
             least_gap(WAITING_W'(u_dut.queued_q) - WAITING_W'(queue_place[slot]) - 1'b1));
      end
      if (OPENER_W'(queue_place[slot]) + 1'b1 < u_dut.queued_q) begin
        spacing_agrees = spacing_agrees &&
            (gap(queue_value[step_slot(QUEUE_W'(slot))], queue_value[slot]) > WINDOW_GAP);
      end
    end
    if (u_dut.queued_q != '0) begin
      spacing_agrees = spacing_agrees && (gap(queue_value[u_dut.read_q], line_newest) > WINDOW_GAP);
    end

    source_agrees = (!taken_valid || (!head_valid || head_value >= taken_value)) &&
        (!taken_valid || limit >= taken_value) && (!head_valid || head_value <= limit) &&
        (!opened || (taken_valid && opener_value <= taken_value));
  end

`ifdef FORMAL

  logic reset_seen = 1'b0;

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    if (!reset_seen) begin
      assume (!rst_n);
    end
  end

  // Opener queue never fills
  always_comb begin
    if (reset_seen && rst_n) begin
      p_never_full : assert (waiting < WAITING_W'(OPENER_DEPTH));
      p_counts : assert (counts_agree);
      p_frames : assert (frames_agree);
      p_spacing : assert (spacing_agrees);
      p_source : assert (source_agrees);
    end
  end

`else

  // Opener queue never fills
  a_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) waiting < WAITING_W'(OPENER_DEPTH));

  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n) counts_agree);

  a_frames :
  assert property (@(posedge clk) disable iff (!rst_n) frames_agree);

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) spacing_agrees);

  a_source :
  assert property (@(posedge clk) disable iff (!rst_n) source_agrees);

  // Reach the interesting cases
  c_most_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) waiting == WAITING_W'(OPENER_DEPTH - 1));

`endif

endmodule
