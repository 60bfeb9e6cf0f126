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

  localparam int unsigned LINE = 4;
  localparam int unsigned WAITING_W = OPENER_W + 1;
  localparam int unsigned SPAN_W = DELAY_W + 1;

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [VALUE_W:0] sum_t;

  localparam sum_t SUM_HIGH = sum_t'(2 ** (VALUE_W - 1) - 1);
  localparam sum_t SUM_LOW = -sum_t'(2 ** (VALUE_W - 1));

  // Widen a small signed value to a time, so the values around zero cross the time wrap
  function automatic logic [TIME_W-1:0] time_of(input value_t value);
    return {{(TIME_W - VALUE_W) {value[VALUE_W-1]}}, value};
  endfunction

  // Move a value up or down by one, held inside its range
  function automatic value_t moved(input value_t value, input logic up);
    sum_t sum;
    sum = up ? sum_t'(value) + 1 : sum_t'(value) - 1;
    if (sum > SUM_HIGH) begin
      return value_t'(SUM_HIGH);
    end else if (sum < SUM_LOW) begin
      return value_t'(SUM_LOW);
    end
    return value_t'(sum);
  endfunction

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

  // Line the waiting openers up, oldest first
  localparam int unsigned QUEUE_DEPTH = OPENER_DEPTH - LINE;
  localparam int unsigned QUEUE_W = width_of(QUEUE_DEPTH);

  logic   [OPENER_DEPTH-1:0][TIME_W-1:0] order;
  logic   [OPENER_DEPTH-1:0][TIME_W-1:0] offset;
  logic                                  taken_valid;
  value_t                                taken_value;
  logic   [      TIME_W-1:0]             reach;
  logic   [      TIME_W-1:0]             span;
  logic                                  counts_agree;
  logic                                  frames_agree;
  logic                                  spacing_agrees;
  logic                                  source_agrees;

  // Step a queue pointer with wrap
  function automatic logic [QUEUE_W-1:0] step_slot(input logic [QUEUE_W-1:0] pointer);
    return (pointer == QUEUE_W'(QUEUE_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  logic [QUEUE_DEPTH-1:0][QUEUE_W-1:0] queue_pointer;
  logic [    QUEUE_W-1:0]              write_expected;

  always_comb begin
    queue_pointer[0] = u_dut.read_q;
    for (int j = 1; j < QUEUE_DEPTH; j++) begin
      queue_pointer[j] = step_slot(queue_pointer[j-1]);
    end
    write_expected = u_dut.read_q;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (j < u_dut.queued_q) begin
        write_expected = step_slot(write_expected);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < OPENER_DEPTH; k++) begin
      order[k] = '0;
      if (k < LINE && k < u_dut.lined_q) begin
        order[k] = u_dut.line_q[k].single.time_ext;
      end
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (k == u_dut.lined_q + j) begin
          order[k] = u_dut.queue_q[queue_pointer[j]].time_ext;
        end
      end
      offset[k] = order[k] - order[0];
    end
  end

  // Remember the last single taken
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

  assign span  = TIME_W'(DELAY_FIELD) + TIME_W'(WINDOW_FIELD);
  assign reach = time_of(taken_value) - order[0];

  // Openers sit more than WINDOW apart, none passed by the last single taken
  always_comb begin
    counts_agree = (u_dut.lined_q <= LINE) && (u_dut.queued_q <= QUEUE_DEPTH) &&
        ((u_dut.queued_q == '0) || (u_dut.lined_q != '0)) && (u_dut.read_q < QUEUE_DEPTH) &&
        (u_dut.write_q == write_expected) &&
        (!(head_valid || taken_valid) || (u_dut.span_q == SPAN_W'(span)));
    frames_agree = 1'b1;
    for (int k = 0; k < LINE; k++) begin
      if (k < u_dut.lined_q) begin
        frames_agree = frames_agree &&
            (u_dut.line_q[k].first == u_dut.line_q[k].single.time_ext + TIME_W'(DELAY_FIELD)) &&
            (u_dut.line_q[k].last == u_dut.line_q[k].single.time_ext + span);
      end
    end
    spacing_agrees = (waiting == '0) || (taken_valid && (reach <= span));
    for (int k = 1; k < OPENER_DEPTH; k++) begin
      if (k < waiting) begin
        spacing_agrees = spacing_agrees && (offset[k] > offset[k-1] + TIME_W'(WINDOW_FIELD)) &&
            (offset[k] <= reach);
      end
    end
    source_agrees = (!taken_valid || (!head_valid || head_value >= taken_value)) &&
        (!taken_valid || limit >= taken_value) && (!head_valid || head_value <= limit) &&
        (!opened || (taken_valid && opener_value <= taken_value)) &&
        ((waiting == '0) || (opened && order[waiting-1] == time_of(opener_value)));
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
