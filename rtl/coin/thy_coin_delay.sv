// Delayed coincidence groups

module thy_coin_delay
  import thy_coin_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          thy_coin_cfg_if.dst      cfg,
          thy_coin_merged_if.delay merged,
          thy_coin_opener_if.dst   opener,
          thy_coin_accept_if.src   accept,
          thy_coin_record_if.src   record,
          thy_coin_count_if.delay  count
);

  // The oldest openers wait in a short line with their windows placed, the rest in the queue
  localparam int unsigned LINE = 4;
  localparam int unsigned LINE_W = $clog2(LINE + 1);
  localparam int unsigned QUEUE_DEPTH = OPENER_DEPTH - LINE;
  localparam int unsigned QUEUE_W = width_of(QUEUE_DEPTH);
  localparam int unsigned OWED_W = OPENER_W + 1;
  localparam int unsigned SPAN_W = DELAY_W + 1;
  localparam logic [MEMBER_W-1:0] SIZE_LIMIT = '1;

  // Opener with the first and last time of its delayed window
  typedef struct packed {
    single_t           single;
    logic [TIME_W-1:0] first;
    logic [TIME_W-1:0] last;
  } window_t;

  // True when time_a lies after time_b on the wrapped time line
  function automatic logic is_after(input logic [TIME_W-1:0] time_a,
                                    input logic [TIME_W-1:0] time_b);
    logic [TIME_W-1:0] difference;
    difference = time_a - time_b;
    return !difference[TIME_W-1] && (time_a != time_b);
  endfunction

  // Delay plus window, settled long before the first opener after a write
  logic [SPAN_W-1:0] span_q;

  always_ff @(posedge clk) begin
    span_q <= SPAN_W'(cfg.delay) + SPAN_W'(cfg.window);
  end

  // Place an opener's window
  function automatic window_t frame(input single_t single, input logic [DELAY_W-1:0] shift,
                                    input logic [SPAN_W-1:0] span);
    window_t placed;
    placed.single = single;
    placed.first  = single.time_ext + TIME_W'(shift);
    placed.last   = single.time_ext + TIME_W'(span);
    return placed;
  endfunction

  // Advance a queue pointer with wrap
  function automatic logic [QUEUE_W-1:0] step(input logic [QUEUE_W-1:0] pointer);
    return (pointer == QUEUE_W'(QUEUE_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  // Opener line and queue
  window_t [       LINE-1:0] line_q;
  window_t [       LINE-1:0] line_next;
  logic    [     LINE_W-1:0] lined_q;
  logic    [     LINE_W-1:0] lined_next;
  logic    [       LINE-1:0] lined;
  single_t [QUEUE_DEPTH-1:0] queue_q;
  logic    [    QUEUE_W-1:0] read_q;
  logic    [    QUEUE_W-1:0] write_q;
  logic    [   OPENER_W-1:0] queued_q;
  logic                      queue_filled;
  logic                      queue_read;
  logic                      queue_write;
  window_t                   pushed;
  window_t                   dequeued;
  logic                      push;
  logic    [     LINE_W-1:0] pops;

  assign pushed = frame(opener.single, cfg.delay, span_q);
  assign dequeued = frame(queue_q[read_q], cfg.delay, span_q);
  assign push = opener.valid;
  assign queue_filled = queued_q != '0;

  for (genvar slot = 0; slot < LINE; slot++) begin : g_lined
    assign lined[slot] = lined_q > LINE_W'(slot);
  end

  // Drop the closed openers, refill one from the queue, then append the pushed one
  always_comb begin
    logic [LINE_W-1:0] fill;

    line_next   = line_q;
    queue_read  = 1'b0;
    queue_write = 1'b0;
    for (int slot = 0; slot < LINE; slot++) begin
      for (int shift = 1; shift < LINE - slot; shift++) begin
        if (pops == LINE_W'(shift)) begin
          line_next[slot] = line_q[slot+shift];
        end
      end
    end

    fill = lined_q - pops;
    if (queue_filled && (fill != LINE_W'(LINE))) begin
      queue_read = 1'b1;
      for (int slot = 0; slot < LINE; slot++) begin
        if (fill == LINE_W'(slot)) begin
          line_next[slot] = dequeued;
        end
      end
      fill = fill + 1'b1;
    end

    if (push) begin
      if ((queued_q > OPENER_W'(queue_read)) || (fill == LINE_W'(LINE))) begin
        queue_write = 1'b1;
      end else begin
        for (int slot = 0; slot < LINE; slot++) begin
          if (fill == LINE_W'(slot)) begin
            line_next[slot] = pushed;
          end
        end
        fill = fill + 1'b1;
      end
    end

    lined_next = fill;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lined_q  <= '0;
      read_q   <= '0;
      write_q  <= '0;
      queued_q <= '0;
    end else begin
      lined_q <= lined_next;
      if (queue_read) begin
        read_q <= step(read_q);
      end
      if (queue_write) begin
        write_q <= step(write_q);
      end
      if (queue_write && !queue_read) begin
        queued_q <= queued_q + 1'b1;
      end else if (queue_read && !queue_write) begin
        queued_q <= queued_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    line_q <= line_next;
    if (queue_write) begin
      queue_q[write_q] <= opener.single;
    end
  end

  // Place the single against every opener in the line
  thy_coin_group_if closed ();
  logic                    pairs_refused;
  logic                    pairs_busy;
  logic    [     LINE-1:0] ahead;
  logic    [     LINE-1:0] passed;
  logic    [   LINE_W-1:0] passed_count;
  logic                    known;
  logic                    in_window;
  logic                    bound_after;
  logic                    lone;
  logic                    close_due;
  logic                    head_free;
  logic                    take;
  logic                    joins_head;
  logic                    joins_new;
  logic    [   TIME_W-1:0] placed_time;
  logic    [ MEMBER_W-1:0] size_q;
  logic    [  GROUP_W-1:0] kept_q;
  single_t [MAX_GROUP-2:0] members_q;
  logic    [   OWED_W-1:0] owed_q;
  logic                    owed_close;

  always_comb begin
    for (int slot = 0; slot < LINE; slot++) begin
      ahead[slot] = is_after(line_q[slot].first, merged.single.time_ext);
      passed[slot] = merged.valid && lined[slot] &&
          is_after(merged.single.time_ext, line_q[slot].last);
    end

    passed_count = '0;
    for (int slot = 0; slot < LINE; slot++) begin
      if (passed[slot] && (passed_count == LINE_W'(slot))) begin
        passed_count = LINE_W'(slot + 1);
      end
    end

    // The single is placed once it meets a waiting opener it has not passed, or the end of
    // the line with nothing queued behind it
    known = !queue_filled;
    in_window = 1'b0;
    placed_time = line_q[0].single.time_ext;
    for (int slot = 0; slot < LINE; slot++) begin
      if (passed_count == LINE_W'(slot)) begin
        known = lined[slot] || !queue_filled;
        in_window = lined[slot] && !ahead[slot];
        placed_time = line_q[slot].single.time_ext;
      end
    end
  end

  assign bound_after = is_after(merged.bound, line_q[0].last);
  assign lone = size_q == MEMBER_W'(1);
  assign close_due = lined[0] && (bound_after || passed[0]);
  assign head_free = lone || closed.ready;

  // Close the head and every lone opener the single has passed
  always_comb begin
    pops = '0;
    if (close_due && head_free) begin
      pops = passed[0] ? passed_count : LINE_W'(1);
    end
  end

  assign merged.delay_ready = known && (!passed[0] || head_free);

  assign take = merged.valid && merged.prompt_ready && merged.delay_ready;
  assign joins_head = take && in_window && !passed[0];
  assign joins_new = take && in_window && passed[0];

  // Count the head group, the opener included
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_q <= MEMBER_W'(1);
      kept_q <= GROUP_W'(1);
    end else if (joins_new) begin
      size_q <= MEMBER_W'(2);
      kept_q <= GROUP_W'(2);
    end else if (pops != '0) begin
      size_q <= MEMBER_W'(1);
      kept_q <= GROUP_W'(1);
    end else if (joins_head) begin
      if (size_q != SIZE_LIMIT) begin
        size_q <= size_q + 1'b1;
      end
      if (kept_q != GROUP_W'(MAX_GROUP)) begin
        kept_q <= kept_q + 1'b1;
      end
    end
  end

  // Keep the first delayed members
  always_ff @(posedge clk) begin
    for (int member = 0; member < MAX_GROUP - 1; member++) begin
      if ((joins_new && (member == 0)) || (joins_head && (kept_q == GROUP_W'(member + 1)))) begin
        members_q[member] <= merged.single;
      end
    end
  end

  // Hand the closed group over, opener first
  assign closed.valid = close_due && !lone;
  assign closed.kind = KIND_DELAYED;
  assign closed.size = size_q;
  assign closed.count = kept_q;
  assign closed.members = {members_q, line_q[0].single};

  thy_coin_pairs u_pairs (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .group  (closed),
      .accept (accept),
      .record (record),
      .refused(pairs_refused),
      .busy   (pairs_busy)
  );

  // Count the extra lone closes of a multiple pop in later cycles without a close
  assign owed_close = (pops == '0) && (owed_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (pops > LINE_W'(1)) begin
      owed_q <= owed_q + OWED_W'(pops) - OWED_W'(1);
    end else if (owed_close) begin
      owed_q <= owed_q - 1'b1;
    end
  end

  // Counts
  assign count.delayed_close   = (pops != '0) || owed_close;
  assign count.delayed_size    = (pops != '0) ? size_q : MEMBER_W'(1);
  assign count.delayed_refused = pairs_refused;
  assign count.delay_busy      = lined[0] || queue_filled || (owed_q != '0) || pairs_busy;

endmodule
