// Coincidence processor control unit checker

module thy_coin_ctrl_chk
  import thy_coin_pkg::*;
#(
    parameter int unsigned WINDOW_WORDS = N_COUNTERS + 4
) (
    input logic                                                               clk,
    input logic                                                               rst_n,
    input logic                                                               psel,
    input logic                                                               penable,
    input logic                                                               pwrite,
    input logic [                              APB_ADDR_W-1:0]                paddr,
    input logic [                                        31:0]                pwdata,
    input logic [                                        31:0]                prdata,
    input logic                                                               pready,
    input logic                                                               pslverr,
    input logic                                                               mapped,
    input logic                                                               sel_config,
    input logic                                                               sel_ctrl,
    input logic                                                               unmapped_q,
    input logic                                                               config_sel_q,
    input logic                                                               ctrl_sel_q,
    input logic                                                               m_axis_tvalid,
    input logic                                                               m_axis_tready,
    input logic [                              AXIS_OUT_W-1:0]                m_axis_tdata,
    input logic                                                               m_axis_tlast,
    input logic                                                               prompt_valid,
    input logic                                                               prompt_ready,
    input logic [                              AXIS_OUT_W-1:0]                prompt_data,
    input logic                                                               delay_valid,
    input logic                                                               delay_ready,
    input logic [                              AXIS_OUT_W-1:0]                delay_data,
    input logic                                                               out_push,
    input logic                                                               out_pop,
    input logic                                                               out_full,
    input logic                                                               out_empty,
    input logic                                                               enable,
    input logic                                                               idle,
    input logic                                                               config_open,
    input logic [STATUS_REFUSED_POLICY-STATUS_REFUSED_DELAY:0]                rule_failed,
    input logic                                                               sync_taken,
    input logic [                                  TIME_W-1:0]                sync_value,
    input logic [                                  TIME_W-1:0]                now,
    input logic [                                  TIME_W-1:0]                floor_time,
    input logic                                                               reload,
    input logic                                                               reload_pending,
    input logic [                                 LIMIT_W-1:0]                late_limit,
    input logic [                                  TICK_W-1:0]                tick,
    input logic [                                 LIMIT_W+1:0]                margin,
    input logic [                                         9:0][         31:0] config_words,
    input logic [                               N_STREAMS-1:0][N_STREAMS-1:0] accept_table,
    // verilator lint_off UNUSEDSIGNAL // only the counters of the identities are checked
    input logic [                              N_COUNTERS-1:0][  COUNT_W-1:0] global_live,
    // verilator lint_on UNUSEDSIGNAL
    input logic [                                 COUNT_W-1:0]                held_live,
    input logic [                                MEMBER_W-1:0]                open_members,
    input logic [                               N_STREAMS-1:0][  COUNT_W-1:0] dropped_live,
    // verilator lint_off UNUSEDSIGNAL // only the counters of the identities are checked
    input logic [                            WINDOW_WORDS-1:0][  COUNT_W-1:0] counter_snap,
    // verilator lint_on UNUSEDSIGNAL
    input logic [                               N_STREAMS-1:0][  COUNT_W-1:0] dropped_snap
);

  default clocking cb @(posedge clk);
  endclocking

  // Reset and the first cycle after it
  logic rst_n_past_q;
  logic settling;

  always_ff @(posedge clk) begin
    rst_n_past_q <= rst_n;
  end

  assign settling = !rst_n || !rst_n_past_q;

  // Add up the outcomes of the identities
  logic [COUNT_W-1:0] snap_held;
  logic [COUNT_W-1:0] snap_open;
  logic [COUNT_W-1:0] live_outcomes;
  logic [COUNT_W-1:0] snap_outcomes;
  logic [COUNT_W-1:0] live_drops;
  logic [COUNT_W-1:0] snap_drops;
  logic [COUNT_W-1:0] live_stream_drops;
  logic [COUNT_W-1:0] snap_stream_drops;

  assign snap_held = counter_snap[N_COUNTERS];
  assign snap_open = counter_snap[N_COUNTERS+1];

  assign live_drops = global_live[CNT_DROP_BUFFER] + global_live[CNT_DROP_REGION] +
                      global_live[CNT_DROP_DISABLED];
  assign snap_drops = counter_snap[CNT_DROP_BUFFER] + counter_snap[CNT_DROP_REGION] +
                      counter_snap[CNT_DROP_DISABLED];
  assign live_outcomes = live_drops + global_live[CNT_LATE] + global_live[CNT_EARLY] +
                         global_live[CNT_ORDER] + global_live[CNT_NO_TIME] +
                         global_live[CNT_ENERGY] + global_live[CNT_MERGED] + held_live;
  assign snap_outcomes = snap_drops + counter_snap[CNT_LATE] + counter_snap[CNT_EARLY] +
                         counter_snap[CNT_ORDER] + counter_snap[CNT_NO_TIME] +
                         counter_snap[CNT_ENERGY] + counter_snap[CNT_MERGED] + snap_held;

  always_comb begin
    live_stream_drops = '0;
    snap_stream_drops = '0;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      live_stream_drops = live_stream_drops + dropped_live[stream];
      snap_stream_drops = snap_stream_drops + dropped_snap[stream];
    end
  end

  // Counter identities, live and in the snapshot
  a_taken_identity :
  assert property (disable iff (!rst_n) global_live[CNT_TAKEN] == live_outcomes)
  else
    $error(
        "taken %0d differs from dropped, discarded, merged and held %0d",
        global_live[CNT_TAKEN],
        live_outcomes
    );

  a_merged_identity :
  assert property (disable iff (!rst_n)
      global_live[CNT_MERGED] == global_live[CNT_MEMBERS] + COUNT_W'(open_members))
  else
    $error(
        "merged %0d differs from members %0d plus open members %0d",
        global_live[CNT_MERGED],
        global_live[CNT_MEMBERS],
        open_members
    );

  a_dropped_sum :
  assert property (disable iff (!rst_n) live_stream_drops == live_drops)
  else $error("per-stream drops differ from the drop counters");

  a_snap_taken_identity :
  assert property (disable iff (!rst_n) counter_snap[CNT_TAKEN] == snap_outcomes)
  else $error("snapshot breaks the taken identity");

  a_snap_merged_identity :
  assert property (disable iff (!rst_n)
      counter_snap[CNT_MERGED] == counter_snap[CNT_MEMBERS] + snap_open)
  else $error("snapshot breaks the merged identity");

  a_snap_dropped_sum :
  assert property (disable iff (!rst_n) snap_stream_drops == snap_drops)
  else $error("snapshot per-stream drops differ from the drop counters");

  // Time base
  logic [TIME_W-1:0] margin_exact;
  logic [TIME_W-1:0] floor_gap;

  assign margin_exact = TIME_W'(late_limit) + TIME_W'(P_WAIT) * TIME_W'(tick);
  assign floor_gap = now - floor_time - margin_exact;

  a_margin :
  assert property (disable iff (!rst_n) TIME_W'(margin) == margin_exact)
  else $error("floor margin %0d, expected %0d", margin, margin_exact);

  a_now_advance :
  assert property (disable iff (!rst_n) !sync_taken |=> now == $past(now) + TIME_W'($past(tick)))
  else $error("now did not advance by TICK");

  a_now_sync :
  assert property (disable iff (!rst_n) sync_taken |=> now == $past(sync_value))
  else $error("now not loaded by a taken sync");

  a_sync_when_idle :
  assert property (disable iff (!rst_n) sync_taken |-> !enable && idle)
  else $error("sync taken while enabled or busy");

  a_floor_enabled :
  assert property (disable iff (!rst_n)
      enable |-> !floor_gap[TIME_W-1] && (floor_gap <= TIME_W'(tick)))
  else $error("floor time off by %0d while enabled", $signed(floor_gap));

  a_floor_reload :
  assert property (disable iff (!rst_n)
      reload && !reload_pending |-> !floor_gap[TIME_W-1] && (floor_gap <= TIME_W'(tick)))
  else $error("floor time off by %0d at reload", $signed(floor_gap));

  a_reload_after_reset :
  assert property (rst_n && !rst_n_past_q |-> reload)
  else $error("no reload in the first cycle after reset");

  // Configuration only changes through an accepted write
  a_config_stable :
  assert property (disable iff (!rst_n) !config_open |=> $stable(
      config_words
  ) && $stable(
      accept_table
  ))
  else $error("configuration changed while enabled or busy");

  a_enable_rules :
  assert property (disable iff (!rst_n) !enable && (rule_failed != '0) |=> !enable)
  else $error("ENABLE set with a failing configuration rule");

  // APB requester
  a_apb_enable_with_select :
  assert property (disable iff (!rst_n) penable |-> psel)
  else $error("penable without psel");

  a_apb_setup_then_access :
  assert property (disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by access");

  a_apb_stable :
  assert property (disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("APB address or data changed between setup and access");

  a_apb_hold :
  assert property (disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ))
  else $error("APB access dropped before pready");

  // The read word and the decode are registered in the cycle before the access cycle, so every
  // access phase must follow a cycle of the same transfer
  a_apb_access_after_setup :
  assert property (disable iff (!rst_n) psel && penable |-> $past(psel) && $stable(
      paddr
  ) && $stable(
      pwrite
  ))
  else $error("APB access phase without a setup phase at its address");

  // APB completer
  a_apb_ready_in_reset :
  assert property (settling |-> !pready)
  else $error("pready high in reset or the first cycle after it");

  a_apb_no_wait :
  assert property (!settling |-> pready)
  else $error("pready low outside reset");

  a_apb_error_in_access :
  assert property (disable iff (!rst_n) pslverr |-> psel && penable && pready)
  else $error("pslverr outside an access phase");

  a_apb_decode_held :
  assert property (disable iff (!rst_n) psel && penable && pready |->
      unmapped_q == !mapped && config_sel_q == sel_config && ctrl_sel_q == sel_ctrl)
  else $error("decode registered in the setup phase differs from the access's address");

  a_apb_error_data :
  assert property (disable iff (!rst_n) pslverr && !pwrite |-> prdata == '0)
  else $error("refused read returned data");

  // Record ports from the pair units
  a_prompt_hold :
  assert property (disable iff (!rst_n) prompt_valid && !prompt_ready |=> prompt_valid && $stable(
      prompt_data
  ))
  else $error("prompt record changed while stalled");

  a_delay_hold :
  assert property (disable iff (!rst_n) delay_valid && !delay_ready |=> delay_valid && $stable(
      delay_data
  ))
  else $error("delayed record changed while stalled");

  a_one_kind :
  assert property (disable iff (!rst_n) !(prompt_valid && prompt_ready && delay_valid && delay_ready))
  else $error("both record kinds taken in one cycle");

  // Output FIFO
  a_out_push :
  assert property (disable iff (!rst_n) out_push |-> !out_full)
  else $error("record pushed into a full output FIFO");

  a_out_pop :
  assert property (disable iff (!rst_n) out_pop |-> !out_empty)
  else $error("record popped from an empty output FIFO");

  // Output stream
  a_axis_quiet :
  assert property (settling |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset or the first cycle after it");

  a_axis_hold :
  assert property (disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ))
  else $error("m_axis record changed while stalled");

  a_axis_last :
  assert property (disable iff (!rst_n) m_axis_tlast == m_axis_tvalid)
  else $error("m_axis_tlast differs from tvalid");

endmodule

bind thy_coin_ctrl thy_coin_ctrl_chk #(
    .WINDOW_WORDS(WINDOW_WORDS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .mapped(mapped),
    .sel_config(sel_config),
    .sel_ctrl(sel_ctrl),
    .unmapped_q(unmapped_q),
    .config_sel_q(config_sel_q),
    .ctrl_sel_q(ctrl_sel_q),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .prompt_valid(prompt_record.valid),
    .prompt_ready(prompt_record.ready),
    .prompt_data(prompt_record.data),
    .delay_valid(delay_record.valid),
    .delay_ready(delay_record.ready),
    .delay_data(delay_record.data),
    .out_push(u_out.push),
    .out_pop(u_out.pop),
    .out_full(u_out.out_full),
    .out_empty(out_empty),
    .enable(enable_q),
    .idle(idle),
    .config_open(config_open),
    .rule_failed(rule_failed),
    .sync_taken(sync_taken),
    .sync_value(sync_value),
    .now(now_q),
    .floor_time(floor_q),
    .reload(reload_q),
    .reload_pending(time_write_q),
    .late_limit(late_limit_q),
    .tick(tick_q),
    .margin(margin_q),
    .config_words({
      32'(window_q),
      32'(delay_q),
      32'(policy_q),
      32'(late_limit_q),
      32'(lead_q),
      32'(tick_q),
      32'(e_low_q),
      32'(e_high_q),
      sync_lo_q,
      32'(sync_hi_q)
    }),
    .accept_table(table_q),
    .global_live(u_count.global_live),
    .held_live(u_count.held_live),
    .open_members(count.open_members),
    .dropped_live(u_count.dropped_live),
    .counter_snap(u_count.counter_snap_q),
    .dropped_snap(u_count.dropped_snap_q)
);
