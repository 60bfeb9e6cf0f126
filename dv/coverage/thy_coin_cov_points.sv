// Coincidence processor cover points

module thy_coin_cov_points
  import thy_coin_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              sync,
    input logic                                              psel,
    input logic                                              pready,
    input logic                                              m_axis_tvalid,
    input logic                                              m_axis_tready,
    input logic                                              enable,
    input logic [                              POLICY_W-1:0] policy,
    input logic [                             N_STREAMS-1:0] drop_buffer,
    input logic [                             N_STREAMS-1:0] grant,
    input logic [                             N_STREAMS-1:0] drop_disabled,
    input logic                                              verdict_valid,
    input logic [                 $bits(VERDICT_STORED)-1:0] verdict,
    input logic                                              merged_take,
    input logic [                                TIME_W-1:0] merged_time,
    input logic [                              STREAM_W-1:0] merged_stream,
    input logic                                              prompt_close,
    input logic [                              MEMBER_W-1:0] prompt_size,
    input logic                                              prompt_lone,
    input logic                                              prompt_single_after,
    input logic                                              merged_valid,
    input logic                                              prompt_group_valid,
    input logic                                              prompt_group_ready,
    input logic [                              MEMBER_W-1:0] prompt_group_size,
    input logic                                              prompt_refused,
    input logic                                              delayed_close,
    input logic [                              MEMBER_W-1:0] delayed_size,
    input logic                                              delayed_group_valid,
    input logic                                              delayed_group_ready,
    input logic [                              MEMBER_W-1:0] delayed_group_size,
    input logic                                              delayed_refused,
    input logic                                              head_waiting,
    input logic [                                TIME_W-1:0] head_first,
    input logic [                                TIME_W-1:0] head_last,
    input logic                                              several_closes,
    input logic                                              opener_queued,
    input logic                                              enable_refused,
    input logic [STATUS_REFUSED_POLICY:STATUS_REFUSED_DELAY] rule_failed,
    input logic                                              config_refused,
    input logic                                              sync_taken,
    input logic                                              sync_clear,
    input logic                                              apb_access,
    input logic                                              ctrl_write,
    input logic                                              enable_written,
    input logic                                              time_write,
    input logic                                              config_access,
    input logic                                              snapshot,
    input logic                                              counter_event,
    input logic                                              units_busy,
    input logic                                              idle,
    input logic                                              out_full,
    input logic                                              prompt_record_valid,
    input logic                                              delayed_record_valid
);

  localparam logic [MEMBER_W-1:0] SIZE_FIELD_MAX = MEMBER_W'(2 ** SIZE_W - 1);

  default clocking cb @(posedge clk);
  endclocking

  // Discard reasons
  c_discard_no_time :
  cover property (rst_n && verdict_valid && (verdict == VERDICT_NO_TIME));
  c_discard_late :
  cover property (rst_n && verdict_valid && (verdict == VERDICT_LATE));
  c_discard_early :
  cover property (rst_n && verdict_valid && (verdict == VERDICT_EARLY));
  c_discard_order :
  cover property (rst_n && verdict_valid && (verdict == VERDICT_ORDER));
  c_discard_energy :
  cover property (rst_n && verdict_valid && (verdict == VERDICT_ENERGY));

  // Drops by cause
  c_drop_buffer :
  cover property (rst_n && (drop_buffer != '0));
  c_drop_region :
  cover property (rst_n && verdict_valid && (verdict == VERDICT_REGION));
  c_drop_disabled :
  cover property (rst_n && (drop_disabled != '0));

  // Equal times at the merge output, across streams and within one
  logic                last_valid_q;
  logic [  TIME_W-1:0] last_time_q;
  logic [STREAM_W-1:0] last_stream_q;
  logic                same_time;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else if (merged_take) begin
      last_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (merged_take) begin
      last_time_q   <= merged_time;
      last_stream_q <= merged_stream;
    end
  end

  assign same_time = rst_n && merged_take && last_valid_q && (merged_time == last_time_q);

  c_equal_times_streams :
  cover property (same_time && (merged_stream != last_stream_q));
  c_equal_times_one_stream :
  cover property (same_time && (merged_stream == last_stream_q));

  // Prompt group closes
  c_prompt_close_single :
  cover property (rst_n && prompt_close && !prompt_lone && merged_valid && prompt_single_after);
  c_prompt_close_bound :
  cover property (rst_n && prompt_close && !prompt_lone && !(merged_valid && prompt_single_after));

  // Group sizes up to MAX_GROUP, then overflow. Verilator names array bins by
  // index, so bin size[0] counts the groups of one. The formatter would join
  // the bins into one line, so it is kept off the covergroup.
  // verilog_format: off
  covergroup size_cg @(posedge clk);
    prompt_size_cp: coverpoint prompt_size iff (rst_n && prompt_close) {
      bins size[] = {[1 : MAX_GROUP]};
      bins overflow = {[MAX_GROUP + 1 : $]};
    }
    delayed_size_cp: coverpoint delayed_size iff (rst_n && delayed_close) {
      bins size[] = {[1 : MAX_GROUP]};
      bins overflow = {[MAX_GROUP + 1 : $]};
    }
  endgroup
  // verilog_format: on

  size_cg size_cover = new();

  c_prompt_size_saturated :
  cover property (rst_n && prompt_close && (prompt_size > SIZE_FIELD_MAX));

  // Policies on multiples at the hand-off to the pair units
  logic prompt_multiple;
  logic delayed_multiple;

  assign prompt_multiple = rst_n && prompt_group_valid && prompt_group_ready &&
                           (prompt_group_size >= MEMBER_W'(3));
  assign delayed_multiple = rst_n && delayed_group_valid && delayed_group_ready &&
                            (delayed_group_size >= MEMBER_W'(3));

  c_prompt_kill :
  cover property (prompt_multiple && (policy == POLICY_KILL));
  c_prompt_all_pairs :
  cover property (prompt_multiple && (policy == POLICY_ALL_PAIRS));
  c_prompt_highest :
  cover property (prompt_multiple && (policy == POLICY_HIGHEST));
  c_delayed_kill :
  cover property (delayed_multiple && (policy == POLICY_KILL));
  c_delayed_all_pairs :
  cover property (delayed_multiple && (policy == POLICY_ALL_PAIRS));
  c_delayed_highest :
  cover property (delayed_multiple && (policy == POLICY_HIGHEST));

  // Refused lookups
  c_prompt_pair_refused :
  cover property (rst_n && prompt_refused);
  c_delayed_pair_refused :
  cover property (rst_n && delayed_refused);

  // Delayed window edges of the oldest opener
  logic at_head;

  assign at_head = rst_n && merged_take && head_waiting;

  c_delayed_before_first :
  cover property (at_head && (merged_time == head_first - 1'b1));
  c_delayed_at_first :
  cover property (at_head && (merged_time == head_first));
  c_delayed_at_last :
  cover property (at_head && (merged_time == head_last));
  c_delayed_past_last :
  cover property (at_head && (merged_time == head_last + 1'b1));

  // Several openers closed by one single, and openers behind the line
  c_delayed_multiple_closes :
  cover property (rst_n && several_closes);
  c_opener_queued :
  cover property (rst_n && opener_queued);

  // Joint rules refused at enable, one point per STATUS bit
  c_refused_delay :
  cover property (rst_n && enable_refused && rule_failed[STATUS_REFUSED_DELAY]);
  c_refused_opener :
  cover property (rst_n && enable_refused && rule_failed[STATUS_REFUSED_OPENER]);
  c_refused_limits :
  cover property (rst_n && enable_refused && rule_failed[STATUS_REFUSED_LIMITS]);
  c_refused_tick :
  cover property (rst_n && enable_refused && rule_failed[STATUS_REFUSED_TICK]);
  c_refused_policy :
  cover property (rst_n && enable_refused && rule_failed[STATUS_REFUSED_POLICY]);
  c_config_write_refused :
  cover property (rst_n && config_refused);

  // Sync requests
  c_sync_taken :
  cover property (rst_n && sync_taken);
  c_sync_ignored :
  cover property (rst_n && sync && !sync_taken);

  // Requests that meet. APB needs a setup cycle between two accesses, so the
  // write after a disable is the next access rather than the next cycle.
  logic after_disable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_disable_q <= 1'b0;
    end else if (apb_access) begin
      after_disable_q <= ctrl_write && enable && !enable_written;
    end
  end

  c_take_full_at_grant :
  cover property (rst_n && ((drop_buffer & grant) != '0));
  c_sync_with_ctrl_write :
  cover property (rst_n && sync && ctrl_write);
  c_sync_with_time_write :
  cover property (rst_n && sync_taken && time_write);
  c_sync_ignored_at_clear :
  cover property (rst_n && sync && !sync_taken && sync_clear);
  c_config_after_disable :
  cover property (rst_n && after_disable_q && config_access);
  c_snapshot_with_events :
  cover property (rst_n && snapshot && counter_event);
  c_access_after_reset :
  cover property (rst_n && psel && !pready);

  // Drain and output
  c_drain_stalled :
  cover property (rst_n && !enable && units_busy && m_axis_tvalid && !m_axis_tready);
  c_output_full :
  cover property (rst_n && out_full);
  c_records_both_kinds :
  cover property (rst_n && prompt_record_valid && delayed_record_valid);

  // Reset while busy, judged on the last cycle before reset because the
  // initial reset starts from random flop values
  c_reset_busy :
  cover property ((rst_n && !idle) ##1 !rst_n);

endmodule

bind thy_coin_top thy_coin_cov_points u_cov (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sync                (sync),
    .psel                (psel),
    .pready              (pready),
    .m_axis_tvalid       (m_axis_tvalid),
    .m_axis_tready       (m_axis_tready),
    .enable              (cfg.enable),
    .policy              (cfg.policy),
    .drop_buffer         (count.drop_buffer),
    .grant               (u_in.grant),
    .drop_disabled       (count.drop_disabled),
    .verdict_valid       (count.verdict_valid),
    .verdict             (count.verdict),
    .merged_take         (count.merged),
    .merged_time         (merged.single.time_ext),
    .merged_stream       (merged.single.stream),
    .prompt_close        (count.prompt_close),
    .prompt_size         (count.prompt_size),
    .prompt_lone         (u_prompt.lone),
    .prompt_single_after (u_prompt.single_after),
    .merged_valid        (merged.valid),
    .prompt_group_valid  (u_prompt.closed.valid),
    .prompt_group_ready  (u_prompt.closed.ready),
    .prompt_group_size   (u_prompt.closed.size),
    .prompt_refused      (count.prompt_refused),
    .delayed_close       (count.delayed_close),
    .delayed_size        (count.delayed_size),
    .delayed_group_valid (u_delay.closed.valid),
    .delayed_group_ready (u_delay.closed.ready),
    .delayed_group_size  (u_delay.closed.size),
    .delayed_refused     (count.delayed_refused),
    .head_waiting        (u_delay.lined[0]),
    .head_first          (u_delay.line_q[0].first),
    .head_last           (u_delay.line_q[0].last),
    .several_closes      (u_delay.pops > 1),
    .opener_queued       (u_delay.queue_write),
    .enable_refused      (u_ctrl.enable_refused),
    .rule_failed         (u_ctrl.rule_failed),
    .config_refused      (u_ctrl.config_refused),
    .sync_taken          (u_ctrl.sync_taken),
    .sync_clear          (u_ctrl.sync_clear),
    .apb_access          (u_ctrl.access),
    .ctrl_write          (u_ctrl.ctrl_write),
    .enable_written      (pwdata[CTRL_ENABLE]),
    .time_write          (u_ctrl.time_write),
    .config_access       (u_ctrl.write_access && u_ctrl.sel_config),
    .snapshot            (u_ctrl.snapshot),
    .counter_event       ((count.take != '0) || count.verdict_valid || count.merged),
    .units_busy          (u_ctrl.units_busy),
    .idle                (u_ctrl.idle),
    .out_full            (u_ctrl.u_out.out_full),
    .prompt_record_valid (prompt_record.valid),
    .delayed_record_valid(delay_record.valid)
);
