// Record latency checker

module thy_coin_latency_chk
  import thy_coin_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     reload,
    input logic    [    TIME_W-1:0] now,
    input logic    [   LIMIT_W-1:0] late_limit,
    input logic    [  WINDOW_W-1:0] window,
    input logic    [   DELAY_W-1:0] delay,
    input policy_e                  policy,
    input logic                     merged_valid,
    input logic    [    TIME_W-1:0] merged_time,
    input logic                     prompt_ready,
    input logic                     delay_ready,
    input logic                     prompt_close,
    input logic    [  MEMBER_W-1:0] prompt_size,
    input logic    [  OPENER_W-1:0] delayed_pops,
    input logic                     prompt_refused,
    input logic                     delayed_refused,
    input logic    [  MEMBER_W-1:0] delayed_size,
    input logic                     prompt_pairs_busy,
    input logic                     delay_pairs_busy,
    input logic                     prompt_record_valid,
    input logic                     prompt_record_ready,
    input logic                     delay_record_valid,
    input logic                     delay_record_ready,
    input logic                     m_axis_tvalid,
    input logic                     m_axis_tready,
    input logic                     record_kind,
    input logic    [REC_TIME_W-1:0] record_time
);

  // Groups followed per kind, at least every waiting opener and the records behind them
  localparam int unsigned KINDS = 2;
  localparam int unsigned TRACK = 128;
  localparam int unsigned TRACK_W = $clog2(TRACK);

  // Cycles of allowance history, far enough back for a group merged long after its C0
  localparam int unsigned HISTORY = 8192;
  localparam int unsigned HISTORY_W = $clog2(HISTORY);
  localparam int unsigned PACE_W = 32;
  localparam int unsigned FIFO_W = $clog2(OUT_DEPTH + 1);
  localparam logic [PACE_W-1:0] PACE_MAX = '1;

  typedef struct packed {
    logic [TIME_W-1:0] opener;
    logic [TIME_W-1:0] close;
    logic              started;
    logic              timed;
    logic [PACE_W-1:0] start_pace;
    logic [PACE_W-1:0] start_cycle;
  } group_t;

  // True when a lies after b on the wrapping time line
  function automatic logic after(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] difference;
    difference = a - b;
    return !difference[TIME_W-1] && (difference != '0);
  endfunction

  // True when t lies in the window that starts at first
  function automatic logic within_window(input logic [TIME_W-1:0] t, input logic [TIME_W-1:0] first,
                                         input logic [WINDOW_W-1:0] span);
    logic [TIME_W-1:0] offset;
    offset = t - first;
    return !offset[TIME_W-1] && (offset <= TIME_W'(span));
  endfunction

  // Cycle and allowance counters. The pace is the cycle count less every merged single, two per
  // record sent and every delayed close, so a deadline reads pace - pace(C0) > LAT_FIXED.
  logic              take;
  logic              depart;
  logic [PACE_W-1:0] cycle_q;
  logic [PACE_W-1:0] pace_q;
  logic [PACE_W-1:0] history_q     [HISTORY];
  logic [PACE_W-1:0] since_clear_q;
  logic [PACE_W-1:0] ready_run_q;
  logic [PACE_W-1:0] ready_run;
  logic [TIME_W-1:0] now_last_q;
  logic [TIME_W-1:0] tick;
  logic [TIME_W-1:0] late_line;

  assign take = merged_valid && prompt_ready && delay_ready;
  assign depart = m_axis_tvalid && m_axis_tready;
  assign tick = now - now_last_q;
  assign late_line = now - TIME_W'(late_limit);
  assign ready_run = !m_axis_tready ? '0 :
      (ready_run_q == PACE_MAX) ? PACE_MAX : ready_run_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q     <= '0;
      pace_q      <= '0;
      ready_run_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      pace_q <= pace_q + 1'b1 - PACE_W'(take) - PACE_W'({depart, 1'b0}) - PACE_W'(delayed_pops)
          - PACE_W'({prompt_refused, 1'b0}) - PACE_W'({delayed_refused, 1'b0});
      ready_run_q <= ready_run;
    end
  end

  always_ff @(posedge clk) begin
    history_q[cycle_q[HISTORY_W-1:0]] <= pace_q;
    now_last_q <= now;
  end

  // Forget every group at a reload or a change of the settings that place the deadlines
  logic    [WINDOW_W-1:0] window_last_q;
  logic    [ DELAY_W-1:0] delay_last_q;
  logic    [ LIMIT_W-1:0] late_limit_last_q;
  policy_e                policy_last_q;
  logic                   clear;
  logic    [  PACE_W-1:0] since_clear;

  always_ff @(posedge clk) begin
    window_last_q     <= window;
    delay_last_q      <= delay;
    late_limit_last_q <= late_limit;
    policy_last_q     <= policy;
  end

  assign clear = reload || (window != window_last_q) || (delay != delay_last_q) ||
      (late_limit != late_limit_last_q) || (policy != policy_last_q);

  assign since_clear = clear ? '0 : since_clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_clear_q <= '0;
    end else if (clear) begin
      since_clear_q <= PACE_W'(1);
    end else if (since_clear_q < PACE_W'(HISTORY)) begin
      since_clear_q <= since_clear_q + 1'b1;
    end
  end

  // True when the sink was ready in every cycle from start_cycle to this one
  function automatic logic held_ready(input logic [PACE_W-1:0] start_cycle);
    return ready_run >= (cycle_q - start_cycle + 1'b1);
  endfunction

  // Cycles left before the deadline, negative once the allowance since C0 has run out
  function automatic logic signed [PACE_W-1:0] margin(input logic [PACE_W-1:0] start_pace);
    return $signed(PACE_W'(LAT_FIXED)) - $signed(pace_q - start_pace);
  endfunction

  // Prompt grouping of the merged stream
  logic              group_q;
  logic [TIME_W-1:0] group_opener_q;
  logic              group_closed_q;
  logic              group_base;
  logic              opens;
  logic              joins;

  assign group_base = group_q && !clear;
  assign opens = take && (!group_base || after(merged_time, group_opener_q + TIME_W'(window)));
  assign joins = take && !opens;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_q        <= 1'b0;
      group_closed_q <= 1'b0;
    end else if (opens) begin
      group_q        <= 1'b1;
      group_closed_q <= 1'b0;
    end else begin
      group_q <= group_base;
      if (prompt_close) begin
        group_closed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (opens) begin
      group_opener_q <= merged_time;
    end
  end

  // Place the new opener's groups and find their C0, which can lie in the past
  group_t [KINDS-1:0] fresh;

  always_comb begin
    for (int kind = 0; kind < int'(KINDS); kind++) begin
      logic [TIME_W-1:0] passed;
      logic [TIME_W-1:0] back;

      fresh[kind].opener = merged_time;
      fresh[kind].close  = merged_time + TIME_W'(window);
      if (kind == int'(KIND_DELAYED)) begin
        fresh[kind].close = fresh[kind].close + TIME_W'(delay);
      end
      fresh[kind].started = after(late_line, fresh[kind].close);
      fresh[kind].timed = 1'b0;
      fresh[kind].start_pace = pace_q;
      fresh[kind].start_cycle = cycle_q;
      passed = late_line - fresh[kind].close - 1'b1;
      back = (tick == '0) ? '1 : passed / tick;
      if (fresh[kind].started && (back < TIME_W'(HISTORY)) && (back <= TIME_W'(since_clear))) begin
        fresh[kind].timed = 1'b1;
        fresh[kind].start_cycle = cycle_q - PACE_W'(back);
        if (back != '0) begin
          fresh[kind].start_pace = history_q[cycle_q[HISTORY_W-1:0]-HISTORY_W'(back)];
        end
      end
    end
  end

  // Groups per kind, oldest first: closed ones that may still send records, then open ones.
  // One place stays empty so that equal pointers always mean an empty ring.
  logic [  TIME_W-1:0]              opener_q     [KINDS][TRACK];
  logic [  TIME_W-1:0]              close_q      [KINDS][TRACK];
  logic                             started_q    [KINDS][TRACK];
  logic                             timed_q      [KINDS][TRACK];
  logic [  PACE_W-1:0]              start_pace_q [KINDS][TRACK];
  logic [  PACE_W-1:0]              start_cycle_q[KINDS][TRACK];
  logic [MEMBER_W-1:0]              size_q       [KINDS][TRACK];
  logic [   KINDS-1:0][TRACK_W-1:0] head_q;
  logic [   KINDS-1:0][TRACK_W-1:0] open_q;
  logic [   KINDS-1:0][TRACK_W-1:0] tail_q;
  logic [   KINDS-1:0][TRACK_W-1:0] head_base;
  logic [   KINDS-1:0][TRACK_W-1:0] open_base;
  logic [   KINDS-1:0][TRACK_W-1:0] tail_base;
  logic [   KINDS-1:0][TRACK_W-1:0] head_next;
  logic [   KINDS-1:0][TRACK_W-1:0] open_next;
  logic [   KINDS-1:0][TRACK_W-1:0] tail_next;
  logic [   KINDS-1:0][ FIFO_W-1:0] queued_q;
  logic [   KINDS-1:0]              pairs_busy;
  logic [   KINDS-1:0]              handed;
  logic [   KINDS-1:0][ OPENER_W:0] closes;

  assign pairs_busy = {delay_pairs_busy, prompt_pairs_busy};
  assign handed = {
    delay_record_valid && delay_record_ready, prompt_record_valid && prompt_record_ready
  };
  assign closes[KIND_PROMPT] = (OPENER_W + 1)'(prompt_close);
  assign closes[KIND_DELAYED] = (OPENER_W + 1)'(delayed_pops);

  assign head_base = clear ? '0 : head_q;
  assign open_base = clear ? '0 : open_q;
  assign tail_base = clear ? '0 : tail_q;

  // Count the records of each kind in the output FIFO
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      for (int kind = 0; kind < int'(KINDS); kind++) begin
        queued_q[kind] <= queued_q[kind] + FIFO_W'(handed[kind])
            - FIFO_W'(depart && (record_kind == 1'(kind)));
      end
    end
  end

  // True when the group's deadline can be judged in this cycle
  function automatic logic judged(input logic kind, input logic [TRACK_W-1:0] index);
    return started_q[kind][index] && timed_q[kind][index] && held_ready(start_cycle_q[kind][index]);
  endfunction

  // True when a closed group can send no record
  function automatic logic silent(input logic kind, input logic [TRACK_W-1:0] index);
    return (size_q[kind][index] == MEMBER_W'(1)) ||
        ((policy == POLICY_KILL) && (size_q[kind][index] >= MEMBER_W'(3)));
  endfunction

  // Close the oldest open groups and judge each against its deadline
  logic        [ KINDS-1:0]             close_untracked;
  logic        [ KINDS-1:0]             close_late;
  logic        [ KINDS-1:0]             close_size_wrong;
  logic        [ KINDS-1:0][OPENER_W:0] close_judged;
  logic        [ KINDS-1:0][OPENER_W:0] close_skipped;
  logic signed [PACE_W-1:0]             close_margin;

  always_comb begin
    close_margin     = PACE_MAX >> 1;
    close_untracked  = '0;
    close_late       = '0;
    close_size_wrong = '0;
    close_judged     = '0;
    close_skipped    = '0;
    for (int kind = 0; kind < int'(KINDS); kind++) begin
      open_next[kind] = open_base[kind] + TRACK_W'(closes[kind]);
      if ((OPENER_W + 1)'(TRACK_W'(tail_base[kind] - open_base[kind])) < closes[kind]) begin
        close_untracked[kind] = 1'b1;
        open_next[kind] = tail_base[kind];
      end
      for (int offset = 0; offset < int'(TRACK); offset++) begin
        logic [TRACK_W-1:0] index;

        index = open_base[kind] + TRACK_W'(offset);
        if (TRACK_W'(offset) < TRACK_W'(open_next[kind] - open_base[kind])) begin
          if (offset != 0) begin
            close_size_wrong[kind] |= size_q[kind][index] != MEMBER_W'(1);
          end else if (kind == int'(KIND_PROMPT)) begin
            close_size_wrong[kind] |= size_q[kind][index] != prompt_size;
          end else begin
            close_size_wrong[kind] |= size_q[kind][index] != delayed_size;
          end
          if (judged(1'(kind), index)) begin
            close_judged[kind] = close_judged[kind] + 1'b1;
            close_late[kind] |= margin(start_pace_q[kind][index]) < 0;
            if (margin(start_pace_q[kind][index]) < close_margin) begin
              close_margin = margin(start_pace_q[kind][index]);
            end
          end else if (started_q[kind][index]) begin
            close_skipped[kind] = close_skipped[kind] + 1'b1;
          end
        end
      end
    end
  end

  // Find the group of the record sent, since each kind sends its records in group order
  logic                      matched;
  logic        [TRACK_W-1:0] match_index;
  logic                      record_late;
  logic                      record_judged;
  logic                      record_skipped;
  logic                      record_early;
  logic signed [ PACE_W-1:0] record_margin;

  logic        [TRACK_W-1:0] closed_count;

  assign closed_count = open_base[record_kind] - head_base[record_kind];

  always_comb begin
    matched = 1'b0;
    match_index = head_base[record_kind];
    for (int offset = 0; offset < int'(TRACK); offset++) begin
      logic [   TRACK_W-1:0] index;
      logic [REC_TIME_W-1:0] record_offset;

      index = head_base[record_kind] + TRACK_W'(offset);
      record_offset = record_time - opener_q[record_kind][index][REC_TIME_W-1:0];
      if (!matched && (TRACK_W'(offset) < closed_count) &&
          ((record_kind == KIND_DELAYED) ? (record_offset == '0) :
          (record_offset <= REC_TIME_W'(window)))) begin
        matched = 1'b1;
        match_index = index;
      end
    end
    record_judged = depart && matched && judged(record_kind, match_index);
    record_margin = margin(start_pace_q[record_kind][match_index]);
    record_late = record_judged && (record_margin < 0);
    record_skipped = depart && matched && !record_judged && started_q[record_kind][match_index];
    record_early = depart && matched && !started_q[record_kind][match_index];
  end

  // Flag a merged single that falls in the window of a group already closed
  logic               joins_closed;
  logic [TRACK_W-1:0] delayed_closed_count;

  assign delayed_closed_count = open_next[KIND_DELAYED] - head_base[KIND_DELAYED];

  always_comb begin
    joins_closed = joins && (group_closed_q || prompt_close);
    for (int offset = 0; offset < int'(TRACK); offset++) begin
      logic [TRACK_W-1:0] index;

      index = head_base[KIND_DELAYED] + TRACK_W'(offset);
      if (take && (TRACK_W'(offset) < delayed_closed_count) && within_window(
              merged_time, opener_q[KIND_DELAYED][index] + TIME_W'(delay), window
          )) begin
        joins_closed = 1'b1;
      end
    end
  end

  // Retire the closed groups that can send no more records
  logic [KINDS-1:0] dropped;
  logic [KINDS-1:0] overflow;

  always_comb begin
    for (int kind = 0; kind < int'(KINDS); kind++) begin
      head_next[kind] = head_base[kind];
      if (depart && (record_kind == 1'(kind)) && matched) begin
        head_next[kind] = match_index;
      end
      if (!pairs_busy[kind] && (queued_q[kind] == '0)) begin
        head_next[kind] = open_base[kind];
      end
      for (int offset = 0; offset < int'(TRACK); offset++) begin
        if ((head_next[kind] != open_next[kind]) && silent(1'(kind), head_next[kind])) begin
          head_next[kind] = head_next[kind] + 1'b1;
        end
      end

      // Make room for the new opener by dropping the oldest closed group
      dropped[kind]   = 1'b0;
      overflow[kind]  = 1'b0;
      tail_next[kind] = tail_base[kind];
      if (opens) begin
        tail_next[kind] = tail_base[kind] + 1'b1;
        if (tail_next[kind] == head_next[kind]) begin
          if (head_next[kind] != open_next[kind]) begin
            head_next[kind] = head_next[kind] + 1'b1;
            dropped[kind]   = 1'b1;
          end else begin
            overflow[kind]  = 1'b1;
            tail_next[kind] = tail_base[kind];
          end
        end
      end
    end
  end

  // Follow every group: start its clock at C0, count its members, push new openers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      open_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_next;
      open_q <= open_next;
      tail_q <= tail_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int kind = 0; kind < int'(KINDS); kind++) begin
      for (int index = 0; index < int'(TRACK); index++) begin
        if (TRACK_W'(index - head_base[kind]) < TRACK_W'(tail_base[kind] - head_base[kind])) begin
          if (!started_q[kind][index] && after(late_line, close_q[kind][index])) begin
            started_q[kind][index]     <= 1'b1;
            timed_q[kind][index]       <= 1'b1;
            start_pace_q[kind][index]  <= pace_q;
            start_cycle_q[kind][index] <= cycle_q;
          end
          if (take &&
              (TRACK_W'(index - head_base[kind]) >= TRACK_W'(open_next[kind] - head_base[kind])) &&
              (size_q[kind][index] != '1)) begin
            if ((kind == int'(KIND_PROMPT)) ? (joins && !joins_closed) : within_window(
                    merged_time, opener_q[kind][index] + TIME_W'(delay), window
                )) begin
              size_q[kind][index] <= size_q[kind][index] + 1'b1;
            end
          end
        end
      end
      if (opens && !overflow[kind]) begin
        opener_q[kind][tail_base[kind]]      <= fresh[kind].opener;
        close_q[kind][tail_base[kind]]       <= fresh[kind].close;
        started_q[kind][tail_base[kind]]     <= fresh[kind].started;
        timed_q[kind][tail_base[kind]]       <= fresh[kind].timed;
        start_pace_q[kind][tail_base[kind]]  <= fresh[kind].start_pace;
        start_cycle_q[kind][tail_base[kind]] <= fresh[kind].start_cycle;
        size_q[kind][tail_base[kind]]        <= MEMBER_W'(1);
      end
    end
  end

  // Tally the checks for the summary
  logic [COUNT_W-1:0] closes_judged_q;
  logic [COUNT_W-1:0] closes_skipped_q;
  logic [COUNT_W-1:0] records_judged_q;
  logic [COUNT_W-1:0] records_skipped_q;
  logic [COUNT_W-1:0] records_early_q;
  logic [COUNT_W-1:0] dropped_q;
  logic [KINDS-1:0] lossy_q;
  logic signed [PACE_W-1:0] close_worst_q;
  logic signed [PACE_W-1:0] record_worst_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closes_judged_q   <= '0;
      closes_skipped_q  <= '0;
      records_judged_q  <= '0;
      records_skipped_q <= '0;
      records_early_q   <= '0;
      close_worst_q     <= PACE_MAX >> 1;
      record_worst_q    <= PACE_MAX >> 1;
      dropped_q         <= '0;
      lossy_q           <= '0;
    end else begin
      closes_judged_q   <= closes_judged_q + COUNT_W'(close_judged[KIND_PROMPT])
          + COUNT_W'(close_judged[KIND_DELAYED]);
      closes_skipped_q  <= closes_skipped_q + COUNT_W'(close_skipped[KIND_PROMPT])
          + COUNT_W'(close_skipped[KIND_DELAYED]);
      records_judged_q <= records_judged_q + COUNT_W'(record_judged);
      records_skipped_q <= records_skipped_q + COUNT_W'(record_skipped);
      records_early_q <= records_early_q + COUNT_W'(record_early);
      if (close_margin < close_worst_q) begin
        close_worst_q <= close_margin;
      end
      if (record_judged && (record_margin < record_worst_q)) begin
        record_worst_q <= record_margin;
      end
      dropped_q <= dropped_q + COUNT_W'($countones(dropped));
      lossy_q   <= (clear ? '0 : lossy_q) | dropped;
    end
  end

  final begin
    $display("thy_coin_latency_chk: %0d closes and %0d records judged against the bound",
             closes_judged_q, records_judged_q);
    if (closes_judged_q != '0) begin
      $display("thy_coin_latency_chk: worst close margin %0d cycles", close_worst_q);
    end
    if (records_judged_q != '0) begin
      $display("thy_coin_latency_chk: worst record margin %0d cycles", record_worst_q);
    end
    $display("thy_coin_latency_chk: %0d closes and %0d records skipped, %0d records before C0",
             closes_skipped_q, records_skipped_q, records_early_q);
    if (dropped_q != '0) begin
      $display("thy_coin_latency_chk: %0d closed groups dropped unchecked for room", dropped_q);
    end
  end

  // Group closes
  a_close_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) close_untracked == '0)
  else $error("group close with no open group followed, kinds %b", close_untracked);

  a_close_size :
  assert property (@(posedge clk) disable iff (!rst_n) close_size_wrong == '0)
  else
    $error(
        "closed group size differs from the merged singles in its window, kinds %b",
        close_size_wrong
    );

  a_close_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      opens && group_base && !group_closed_q |-> prompt_close)
  else $error("prompt group left open when a single after its window was taken");

  a_join_open :
  assert property (@(posedge clk) disable iff (!rst_n) !joins_closed)
  else $error("single at %0d falls in the window of a group already closed", merged_time);

  a_close_bound :
  assert property (@(posedge clk) disable iff (!rst_n) close_late == '0)
  else $error("group closed past the record latency bound, kinds %b", close_late);

  // Records
  a_record_group :
  assert property (@(posedge clk) disable iff (!rst_n) depart && !lossy_q[record_kind] |-> matched)
  else $error("record of kind %0d at time %h matches no closed group", record_kind, record_time);

  a_record_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !record_late)
  else
    $error("record of kind %0d at time %h left past the latency bound", record_kind, record_time);

  a_track_room :
  assert property (@(posedge clk) disable iff (!rst_n) overflow == '0)
  else $error("more than %0d open groups followed", TRACK);

  c_prompt_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_judged && (record_kind == KIND_PROMPT));

  c_delayed_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_judged && (record_kind == KIND_DELAYED));

endmodule

// Take the delayed closes from the unit itself, since its counter strobe trails same-cycle closes.
// Package constants are named in full because the top module's wildcard import does not reach
// names it never uses.
bind thy_coin_top thy_coin_latency_chk u_latency_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .reload             (cfg.reload),
    .now                (cfg.now),
    .late_limit         (cfg.late_limit),
    .window             (cfg.window),
    .delay              (cfg.delay),
    .policy             (cfg.policy),
    .merged_valid       (merged.valid),
    .merged_time        (merged.single.time_ext),
    .prompt_ready       (merged.prompt_ready),
    .delay_ready        (merged.delay_ready),
    .prompt_close       (count.prompt_close),
    .prompt_size        (count.prompt_size),
    .delayed_pops       (thy_coin_pkg::OPENER_W'(u_delay.pops)),
    .prompt_refused     (count.prompt_refused),
    .delayed_refused    (count.delayed_refused),
    .delayed_size       (count.delayed_size),
    .prompt_pairs_busy  (u_prompt.pairs_busy),
    .delay_pairs_busy   (u_delay.pairs_busy),
    .prompt_record_valid(prompt_record.valid),
    .prompt_record_ready(prompt_record.ready),
    .delay_record_valid (delay_record.valid),
    .delay_record_ready (delay_record.ready),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tready      (m_axis_tready),
    .record_kind        (m_axis_tdata[thy_coin_pkg::REC_KIND]),
    .record_time        (m_axis_tdata[thy_coin_pkg::REC_TIME_LSB+:thy_coin_pkg::REC_TIME_W])
);
