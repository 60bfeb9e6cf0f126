// Coincidence processor control unit

module thy_coin_ctrl
  import thy_coin_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   sync,
    input  logic                                   psel,
    input  logic                                   penable,
    input  logic                                   pwrite,
    // verilator lint_off UNUSEDSIGNAL // bits 1:0 are ignored
    input  logic                  [APB_ADDR_W-1:0] paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  [          31:0] pwdata,
    input  logic                  [           3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL // protection is ignored
    input  logic                  [           2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                  [          31:0] prdata,
    output logic                                   pready,
    output logic                                   pslverr,
    output logic                                   m_axis_tvalid,
    input  logic                                   m_axis_tready,
    output logic                  [AXIS_OUT_W-1:0] m_axis_tdata,
    output logic                                   m_axis_tlast,
           thy_coin_cfg_if.src                     cfg,
           thy_coin_accept_if.dst                  prompt_accept,
           thy_coin_accept_if.dst                  delay_accept,
           thy_coin_record_if.dst                  prompt_record,
           thy_coin_record_if.dst                  delay_record,
           thy_coin_count_if.ctrl                  count
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned ROW_W = APB_ADDR_W - 4;
  localparam int unsigned WINDOW_WORDS = ((32'(REG_SNAP_NOW_HI) - 32'(REG_CNT_TAKEN)) >> 2) + 1;
  localparam int unsigned WINDOW_INDEX_W = $clog2(WINDOW_WORDS);
  localparam int unsigned RULES = STATUS_REFUSED_POLICY - STATUS_REFUSED_DELAY + 1;
  localparam int unsigned MARGIN_W = LIMIT_W + 2;
  localparam int unsigned SPAN_W = WINDOW_W + 8;
  localparam int unsigned TABLE_W = 64;

  localparam logic [MARGIN_W-1:0] MARGIN_RESET =
      MARGIN_W'(RESET_LATE_LIMIT) + MARGIN_W'(P_WAIT) * MARGIN_W'(RESET_TICK);
  localparam logic [TIME_W-1:0] FLOOR_RESET = TIME_W'(0) - TIME_W'(MARGIN_RESET);
  localparam logic [LIMIT_W:0] LIMITS_CAP = (LIMIT_W + 1)'(2 ** 19);
  localparam logic [SPAN_W-1:0] OPENER_SPAN = SPAN_W'(OPENER_DEPTH - 1);

  // Merge a write into a register byte by byte
  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  // Match a word address against a register offset
  function automatic logic word_is(input logic [WORD_W-1:0] word,
                                   input logic [APB_ADDR_W-1:0] offset);
    return {word, 2'b00} == offset;
  endfunction

  // Raise ready in the second cycle after reset
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready = ready_q && rst_n;

  // Decode the access
  logic access;
  logic write_access;
  logic [WORD_W-1:0] word;
  logic [STREAM_W-1:0] stream_index;
  logic [ROW_W-1:0] row_index;
  logic [WINDOW_INDEX_W-1:0] window_index;

  assign access = psel && penable && pready;
  assign write_access = access && pwrite;
  assign word = paddr[APB_ADDR_W-1:2];
  assign stream_index = paddr[2+:STREAM_W];
  assign row_index = paddr[APB_ADDR_W-2:3];
  assign window_index = WINDOW_INDEX_W'(word - REG_CNT_TAKEN[APB_ADDR_W-1:2]);

  logic sel_id;
  logic sel_param;
  logic sel_ctrl;
  logic sel_status;
  logic sel_window;
  logic sel_delay;
  logic sel_policy;
  logic sel_late_limit;
  logic sel_lead;
  logic sel_tick;
  logic sel_e_low;
  logic sel_e_high;
  logic sel_sync_lo;
  logic sel_sync_hi;
  logic sel_counters;
  logic sel_stored;
  logic sel_dropped;
  logic sel_accept;
  logic sel_config;
  logic mapped;

  assign sel_id = word_is(word, REG_ID);
  assign sel_param = word_is(word, REG_PARAM);
  assign sel_ctrl = word_is(word, REG_CTRL);
  assign sel_status = word_is(word, REG_STATUS);
  assign sel_window = word_is(word, REG_WINDOW);
  assign sel_delay = word_is(word, REG_DELAY);
  assign sel_policy = word_is(word, REG_POLICY);
  assign sel_late_limit = word_is(word, REG_LATE_LIMIT);
  assign sel_lead = word_is(word, REG_LEAD);
  assign sel_tick = word_is(word, REG_TICK);
  assign sel_e_low = word_is(word, REG_E_LOW);
  assign sel_e_high = word_is(word, REG_E_HIGH);
  assign sel_sync_lo = word_is(word, REG_SYNC_LO);
  assign sel_sync_hi = word_is(word, REG_SYNC_HI);
  assign sel_counters = (word >= REG_CNT_TAKEN[APB_ADDR_W-1:2]) &&
                        (word <= REG_SNAP_NOW_HI[APB_ADDR_W-1:2]);

  // Decode only the stream and table rows that exist
  assign sel_stored = (paddr[APB_ADDR_W-1:8] == REG_CNT_STORED_BASE[APB_ADDR_W-1:8]) &&
                      (32'(paddr[7:2]) < N_STREAMS);
  assign sel_dropped = (paddr[APB_ADDR_W-1:8] == REG_CNT_DROPPED_BASE[APB_ADDR_W-1:8]) &&
                       (32'(paddr[7:2]) < N_STREAMS);
  assign sel_accept = (paddr[APB_ADDR_W-1] == REG_ACCEPT_BASE[APB_ADDR_W-1]) &&
                      (32'(row_index) < N_STREAMS);

  assign sel_config = sel_window || sel_delay || sel_policy || sel_late_limit || sel_lead ||
                      sel_tick || sel_e_low || sel_e_high || sel_sync_lo || sel_sync_hi ||
                      sel_accept;
  assign mapped = sel_id || sel_param || sel_ctrl || sel_status || sel_config || sel_counters ||
                  sel_stored || sel_dropped;

  // Register the decode that reaches pslverr in every cycle of a transfer but its last. APB puts
  // a setup phase before every access and holds paddr and pwrite until the access completes, so
  // in the access cycle these flops hold the decode of the access's own address, and pslverr
  // does not depend on paddr.
  logic decode_load;
  logic unmapped_q;
  logic config_sel_q;
  logic ctrl_sel_q;

  assign decode_load = psel && !access;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unmapped_q   <= 1'b0;
      config_sel_q <= 1'b0;
      ctrl_sel_q   <= 1'b0;
    end else begin
      unmapped_q   <= decode_load && !mapped;
      config_sel_q <= decode_load && sel_config;
      ctrl_sel_q   <= decode_load && sel_ctrl;
    end
  end

  // Form IDLE from the busy flags and the output FIFO
  logic out_empty;
  logic units_busy;
  logic idle;
  logic enable_q;
  logic config_open;

  assign units_busy = count.in_busy || count.store_busy || count.merge_busy ||
                      count.prompt_busy || count.delay_busy;
  assign idle = !units_busy && out_empty;
  assign config_open = !enable_q && idle;

  // Accept configuration writes only while disabled and idle
  logic config_write;
  logic config_refused;
  logic time_write;

  assign config_write = write_access && config_sel_q && config_open;
  assign config_refused = write_access && config_sel_q && !config_open;
  assign time_write = config_write && (sel_late_limit || sel_lead || sel_tick);

  logic [WINDOW_W-1:0] window_q;
  logic [WINDOW_W-1:0] window_d;
  logic [DELAY_W-1:0] delay_q;
  logic [DELAY_W-1:0] delay_d;
  logic [POLICY_W-1:0] policy_q;
  logic [POLICY_W-1:0] policy_d;
  logic [LIMIT_W-1:0] late_limit_q;
  logic [LIMIT_W-1:0] late_limit_d;
  logic [LIMIT_W-1:0] lead_q;
  logic [LIMIT_W-1:0] lead_d;
  logic [TICK_W-1:0] tick_q;
  logic [TICK_W-1:0] tick_d;
  logic [ENERGY_W-1:0] e_low_q;
  logic [ENERGY_W-1:0] e_low_d;
  logic [ENERGY_W-1:0] e_high_q;
  logic [ENERGY_W-1:0] e_high_d;
  logic [31:0] sync_lo_q;
  logic [31:0] sync_lo_d;
  logic [SYNC_HI_W-1:0] sync_hi_q;
  logic [SYNC_HI_W-1:0] sync_hi_d;

  always_comb begin
    window_d     = window_q;
    delay_d      = delay_q;
    policy_d     = policy_q;
    late_limit_d = late_limit_q;
    lead_d       = lead_q;
    tick_d       = tick_q;
    e_low_d      = e_low_q;
    e_high_d     = e_high_q;
    sync_lo_d    = sync_lo_q;
    sync_hi_d    = sync_hi_q;
    if (config_write) begin
      if (sel_window) begin
        window_d = WINDOW_W'(merge_bytes(32'(window_q), pwdata, pstrb));
      end
      if (sel_delay) begin
        delay_d = DELAY_W'(merge_bytes(32'(delay_q), pwdata, pstrb));
      end
      if (sel_policy) begin
        policy_d = POLICY_W'(merge_bytes(32'(policy_q), pwdata, pstrb));
      end
      if (sel_late_limit) begin
        late_limit_d = LIMIT_W'(merge_bytes(32'(late_limit_q), pwdata, pstrb));
      end
      if (sel_lead) begin
        lead_d = LIMIT_W'(merge_bytes(32'(lead_q), pwdata, pstrb));
      end
      if (sel_tick) begin
        tick_d = TICK_W'(merge_bytes(32'(tick_q), pwdata, pstrb));
      end
      if (sel_e_low) begin
        e_low_d = ENERGY_W'(merge_bytes(32'(e_low_q), pwdata, pstrb));
      end
      if (sel_e_high) begin
        e_high_d = ENERGY_W'(merge_bytes(32'(e_high_q), pwdata, pstrb));
      end
      if (sel_sync_lo) begin
        sync_lo_d = merge_bytes(sync_lo_q, pwdata, pstrb);
      end
      if (sel_sync_hi) begin
        sync_hi_d = SYNC_HI_W'(merge_bytes(32'(sync_hi_q), pwdata, pstrb));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q     <= RESET_WINDOW;
      delay_q      <= RESET_DELAY;
      policy_q     <= POLICY_KILL;
      late_limit_q <= RESET_LATE_LIMIT;
      lead_q       <= RESET_LEAD;
      tick_q       <= RESET_TICK;
      e_low_q      <= '0;
      e_high_q     <= RESET_E_HIGH;
      sync_lo_q    <= '0;
      sync_hi_q    <= '0;
    end else begin
      window_q     <= window_d;
      delay_q      <= delay_d;
      policy_q     <= policy_d;
      late_limit_q <= late_limit_d;
      lead_q       <= lead_d;
      tick_q       <= tick_d;
      e_low_q      <= e_low_d;
      e_high_q     <= e_high_d;
      sync_lo_q    <= sync_lo_d;
      sync_hi_q    <= sync_hi_d;
    end
  end

  // Hold the acceptance table, one row per lower module
  logic [N_STREAMS-1:0][N_STREAMS-1:0] table_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_q <= '1;
    end else if (config_write && sel_accept) begin
      for (int column = 0; column < N_STREAMS; column++) begin
        if ((column / 32 == int'(paddr[2])) && pstrb[(column%32)/8]) begin
          table_q[row_index[STREAM_W-1:0]][column] <= pwdata[column%32];
        end
      end
    end
  end

  // Answer the pair lookups one cycle later
  logic prompt_accept_q;
  logic delay_accept_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prompt_accept_q <= 1'b0;
      delay_accept_q  <= 1'b0;
    end else begin
      prompt_accept_q <= (32'(prompt_accept.module_a) < N_STREAMS) &&
                         (32'(prompt_accept.module_b) < N_STREAMS) &&
                         table_q[prompt_accept.module_a][prompt_accept.module_b];
      delay_accept_q  <= (32'(delay_accept.module_a) < N_STREAMS) &&
                         (32'(delay_accept.module_b) < N_STREAMS) &&
                         table_q[delay_accept.module_a][delay_accept.module_b];
    end
  end

  assign prompt_accept.accept = prompt_accept_q;
  assign delay_accept.accept  = delay_accept_q;

  // Check the joint rules for a write that sets ENABLE
  logic [ RULES-1:0] rule_failed;
  logic [SPAN_W-1:0] opener_need;
  logic [SPAN_W-1:0] opener_room;
  logic [ LIMIT_W:0] limits_sum;

  assign opener_need = SPAN_W'(delay_q) + SPAN_W'(window_q) + SPAN_W'(1);
  assign opener_room = OPENER_SPAN * (SPAN_W'(window_q) + SPAN_W'(1));
  assign limits_sum  = (LIMIT_W + 1)'(late_limit_q) + (LIMIT_W + 1)'(lead_q);

  always_comb begin
    rule_failed = '0;
    rule_failed[STATUS_REFUSED_DELAY-STATUS_REFUSED_DELAY] = delay_q <= DELAY_W'(window_q);
    rule_failed[STATUS_REFUSED_OPENER-STATUS_REFUSED_DELAY] = opener_need > opener_room;
    rule_failed[STATUS_REFUSED_LIMITS-STATUS_REFUSED_DELAY] = limits_sum >= LIMITS_CAP;
    rule_failed[STATUS_REFUSED_TICK-STATUS_REFUSED_DELAY] = tick_q == '0;
    rule_failed[STATUS_REFUSED_POLICY-STATUS_REFUSED_DELAY] = policy_q > POLICY_W'(POLICY_HIGHEST);
  end

  // Apply CTRL writes
  logic ctrl_write;
  logic enable_request;
  logic enable_refused;
  logic snapshot;
  logic [RULES-1:0] refused_q;

  assign ctrl_write = write_access && ctrl_sel_q && pstrb[0];
  assign enable_request = ctrl_write && pwdata[CTRL_ENABLE] && !enable_q;
  assign enable_refused = enable_request && (rule_failed != '0);
  assign snapshot = ctrl_write && pwdata[CTRL_SNAPSHOT] && !enable_refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q  <= 1'b0;
      refused_q <= '0;
    end else if (enable_refused) begin
      refused_q <= refused_q | rule_failed;
    end else if (ctrl_write) begin
      enable_q <= pwdata[CTRL_ENABLE];
      if (enable_request) begin
        refused_q <= '0;
      end
    end
  end

  // Take a sync only while disabled and idle
  logic sync_taken;
  logic sync_ignored_q;
  logic sync_clear;
  logic [TIME_W-1:0] sync_value;

  assign sync_taken = sync && config_open;
  assign sync_clear = write_access && sel_status && pstrb[0] && pwdata[STATUS_SYNC_IGNORED];
  assign sync_value = {sync_hi_q, sync_lo_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_ignored_q <= 1'b0;
    end else if (sync && !sync_taken) begin
      sync_ignored_q <= 1'b1;
    end else if (sync_clear) begin
      sync_ignored_q <= 1'b0;
    end
  end

  // Advance the local time
  logic [TIME_W-1:0] now_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else if (sync_taken) begin
      now_q <= sync_value;
    end else begin
      now_q <= now_q + TIME_W'(tick_q);
    end
  end

  // Form the floor margin from the next register values. A sync can follow a LATE_LIMIT or TICK
  // write in the very next cycle, and its floor must already use the new margin.
  logic [MARGIN_W-1:0] margin_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      margin_q <= MARGIN_RESET;
    end else begin
      margin_q <= MARGIN_W'(late_limit_d) + MARGIN_W'(P_WAIT) * MARGIN_W'(tick_d);
    end
  end

  // Keep the floor one tick behind now, and exact after a taken sync
  logic [TIME_W-1:0] floor_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_q <= FLOOR_RESET;
    end else begin
      floor_q <= (sync_taken ? sync_value : now_q) - TIME_W'(margin_q);
    end
  end

  // Pulse reload in the first cycle after reset, after a taken sync, and two cycles after a
  // LATE_LIMIT, LEAD or TICK write. The floor follows such a write one cycle late, so an earlier
  // pulse would load every floor from the old settings.
  logic time_write_q;
  logic reload_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_write_q <= 1'b0;
      reload_q     <= 1'b1;
    end else begin
      time_write_q <= time_write;
      reload_q     <= sync_taken || time_write_q;
    end
  end

  assign cfg.enable     = enable_q;
  assign cfg.window     = window_q;
  assign cfg.delay      = delay_q;
  assign cfg.policy     = policy_e'(policy_q);
  assign cfg.late_limit = late_limit_q;
  assign cfg.lead       = lead_q;
  assign cfg.e_low      = e_low_q;
  assign cfg.e_high     = e_high_q;
  assign cfg.now        = now_q;
  assign cfg.floor_time = floor_q;
  assign cfg.reload     = reload_q;

  // Queue the records
  logic prompt_taken;
  logic delayed_taken;

  thy_coin_ctrl_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .prompt_record(prompt_record),
      .delay_record (delay_record),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .prompt_taken (prompt_taken),
      .delayed_taken(delayed_taken),
      .out_empty    (out_empty)
  );

  // Count and snapshot
  logic [WINDOW_WORDS-1:0][COUNT_W-1:0] counter_words;
  logic [N_STREAMS-1:0][COUNT_W-1:0] stored_words;
  logic [N_STREAMS-1:0][COUNT_W-1:0] dropped_words;

  thy_coin_ctrl_count #(
      .WINDOW_WORDS(WINDOW_WORDS)
  ) u_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .count        (count),
      .prompt_taken (prompt_taken),
      .delayed_taken(delayed_taken),
      .snapshot     (snapshot),
      .now          (now_q),
      .counter_words(counter_words),
      .stored_words (stored_words),
      .dropped_words(dropped_words)
  );

  // Read a register. The word is formed from the address in the cycle before the access cycle,
  // the setup phase or a cycle the access waited for pready, and registered, so prdata comes
  // from a flop and reads return the registers as they were at the start of that cycle.
  logic [31:0] read_value;
  logic [31:0] read_q;
  logic [TABLE_W-1:0] table_row;

  assign table_row = TABLE_W'(table_q[row_index[STREAM_W-1:0]]);

  always_comb begin
    read_value = '0;
    if (sel_id) begin
      read_value = ID_VALUE;
    end else if (sel_param) begin
      read_value[PARAM_N_STREAMS_LSB+:7]    = 7'(N_STREAMS);
      read_value[PARAM_STREAM_DEPTH_LSB+:7] = 7'(STREAM_DEPTH);
      read_value[PARAM_MAX_GROUP_LSB+:5]    = 5'(MAX_GROUP);
      read_value[PARAM_OPENER_DEPTH_LSB+:7] = 7'(OPENER_DEPTH);
    end else if (sel_ctrl) begin
      read_value[CTRL_ENABLE] = enable_q;
    end else if (sel_status) begin
      read_value[STATUS_IDLE] = idle;
      read_value[STATUS_ENABLED] = enable_q;
      read_value[STATUS_SYNC_IGNORED] = sync_ignored_q;
      read_value[STATUS_REFUSED_DELAY+:RULES] = refused_q;
    end else if (sel_window) begin
      read_value = 32'(window_q);
    end else if (sel_delay) begin
      read_value = 32'(delay_q);
    end else if (sel_policy) begin
      read_value = 32'(policy_q);
    end else if (sel_late_limit) begin
      read_value = 32'(late_limit_q);
    end else if (sel_lead) begin
      read_value = 32'(lead_q);
    end else if (sel_tick) begin
      read_value = 32'(tick_q);
    end else if (sel_e_low) begin
      read_value = 32'(e_low_q);
    end else if (sel_e_high) begin
      read_value = 32'(e_high_q);
    end else if (sel_sync_lo) begin
      read_value = sync_lo_q;
    end else if (sel_sync_hi) begin
      read_value = 32'(sync_hi_q);
    end else if (sel_counters) begin
      read_value = counter_words[window_index];
    end else if (sel_stored) begin
      read_value = stored_words[stream_index];
    end else if (sel_dropped) begin
      read_value = dropped_words[stream_index];
    end else if (sel_accept) begin
      read_value = table_row[32*paddr[2]+:32];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (decode_load && !pwrite) begin
      read_q <= read_value;
    end else begin
      read_q <= '0;
    end
  end

  assign prdata  = read_q;
  assign pslverr = access && (unmapped_q || config_refused || enable_refused);

endmodule
