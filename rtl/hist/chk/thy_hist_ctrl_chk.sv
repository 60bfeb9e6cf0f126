// Histogrammer control unit checker

module thy_hist_ctrl_chk
  import thy_hist_pkg::*;
(
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic                                                             psel,
    input logic                                                             penable,
    input logic                                                             pwrite,
    input logic        [APB_ADDR_W-1:0]                                     paddr,
    input logic        [          31:0]                                     pwdata,
    input logic        [          31:0]                                     prdata,
    input logic                                                             pready,
    input logic                                                             pslverr,
    input logic                                                             irq,
    input logic        [     IRQ_W-1:0]                                     irq_status,
    input logic        [     IRQ_W-1:0]                                     irq_enable,
    input logic                                                             enable,
    input logic                                                             hold,
    input logic                                                             active_bank,
    input logic                                                             pending,
    input logic                                                             idle,
    input logic        [     BANKS-1:0]                                     make_dirty,
    input logic        [        2047:0]                                     config_bits,
    input bank_state_e [     BANKS-1:0]                                     bank_state,
    input logic        [     BANKS-1:0][    OUTSTANDING_W-1:0]              outstanding,
    input logic        [     BANKS-1:0][FRAME_OUTSTANDING-1:0][COUNT_W-1:0] frame_live,
    input logic        [     BANKS-1:0][   FRAME_COUNTERS-1:0][COUNT_W-1:0] frame_snap,
    input logic                                                             accept,
    input logic                                                             accept_bank,
    input logic        [     BANKS-1:0][    OUTSTANDING_W-1:0]              in_held,
    input logic        [     BANKS-1:0][    OUTSTANDING_W-1:0]              geom_held,
    input logic        [     BANKS-1:0][    OUTSTANDING_W-1:0]              lor_held,
    input logic        [     BANKS-1:0][    OUTSTANDING_W-1:0]              addr_held,
    input logic        [     BANKS-1:0][    OUTSTANDING_W-1:0]              table_held,
    input logic                                                             clear_start,
    input logic                                                             clear_bank,
    input logic                                                             clear_done,
    input logic                                                             clear_busy
);

  default clocking cb @(posedge clk);
  endclocking

  // List the allowed steps of the bank state table
  function automatic logic step_allowed(input bank_state_e from, input bank_state_e to);
    if (from == to) begin
      return 1'b1;
    end
    unique case (from)
      BANK_DIRTY: return to == BANK_CLEARING;
      BANK_CLEARING: return (to == BANK_CLEAN) || (to == BANK_DIRTY);
      BANK_CLEAN: return (to == BANK_ACTIVE) || (to == BANK_DIRTY);
      BANK_ACTIVE: return to == BANK_DRAINING;
      BANK_DRAINING: return to == BANK_CLOSED;
      BANK_CLOSED: return (to == BANK_CLEARING) || (to == BANK_DIRTY);
      default: return 1'b0;
    endcase
  endfunction

  // Keep the last cycle's values
  logic rst_n_past_q;
  logic settling;
  logic checked;
  bank_state_e [BANKS-1:0] state_past_q;
  logic [BANKS-1:0][OUTSTANDING_W-1:0] outstanding_past_q;
  logic [2047:0] config_past_q;
  logic open_past_q;

  always_ff @(posedge clk) begin
    rst_n_past_q <= rst_n;
    state_past_q <= bank_state;
    outstanding_past_q <= outstanding;
    config_past_q <= config_bits;
    open_past_q <= !enable && idle;
  end

  assign settling = !rst_n || !rst_n_past_q;
  assign checked  = rst_n && rst_n_past_q;

  // Check the bank states
  for (genvar index = 0; index < BANKS; index++) begin : g_bank
    a_state_step :
    assert property (checked |-> step_allowed(state_past_q[index], bank_state[index]))
    else
      $error(
          "bank %0d stepped from %s to %s",
          index,
          state_past_q[index].name(),
          bank_state[index].name()
      );

    a_state_known :
    assert property (disable iff (!rst_n) bank_state[index] <= BANK_CLOSED)
    else $error("bank %0d in an unknown state", index);

    a_active_from_clean :
    assert property (checked && (bank_state[index] == BANK_ACTIVE) &&
                     (state_past_q[index] != BANK_ACTIVE) |->
                     (state_past_q[index] == BANK_CLEAN) && enable)
    else $error("bank %0d became active from %s", index, state_past_q[index].name());

    a_close_drained :
    assert property (checked && (bank_state[index] == BANK_CLOSED) &&
                     (state_past_q[index] == BANK_DRAINING) |-> outstanding_past_q[index] == '0)
    else $error("bank %0d closed with %0d outstanding", index, outstanding_past_q[index]);

    a_dirty_when_settled :
    assert property (disable iff (!rst_n) make_dirty[index] |->
                     (bank_state[index] != BANK_ACTIVE) &&
                     (bank_state[index] != BANK_DRAINING) &&
                     (bank_state[index] != BANK_CLEARING))
    else $error("bank %0d base or size written while %s", index, bank_state[index].name());
  end

  a_one_active :
  assert property (disable iff (!rst_n)
      !((bank_state[0] == BANK_ACTIVE) && (bank_state[1] == BANK_ACTIVE)))
  else $error("both banks active");

  a_active_enabled :
  assert property (disable iff (!rst_n) enable |-> bank_state[active_bank] == BANK_ACTIVE)
  else $error("enabled but bank %0d is %s", active_bank, bank_state[active_bank].name());

  a_none_active_disabled :
  assert property (disable iff (!rst_n)
      !enable |-> (bank_state[0] != BANK_ACTIVE) && (bank_state[1] != BANK_ACTIVE))
  else $error("a bank is active while disabled");

  a_accept_active :
  assert property (disable iff (!rst_n) accept |-> bank_state[accept_bank] == BANK_ACTIVE)
  else
    $error("record accepted into bank %0d while %s", accept_bank, bank_state[accept_bank].name());

  // Check the swap hold
  a_hold_pending :
  assert property (disable iff (!rst_n) hold |-> pending && enable)
  else $error("input held without a pending swap while enabled");

  a_pending_enabled :
  assert property (disable iff (!rst_n) pending |-> enable)
  else $error("swap pending while disabled");

  a_pending_standby :
  assert property (checked && pending |-> state_past_q[!active_bank] != BANK_CLEAN)
  else $error("swap pending though the standby bank was clean");

  // Check the clear queue
  a_clear_start :
  assert property (disable iff (!rst_n) clear_start |-> bank_state[clear_bank] == BANK_CLEARING)
  else $error("clear started on bank %0d while %s", clear_bank, bank_state[clear_bank].name());

  a_clear_one :
  assert property (disable iff (!rst_n) clear_start |-> !$past(clear_busy) || $past(clear_done))
  else $error("clear started while another is running");

  a_clear_done :
  assert property (disable iff (!rst_n) clear_done |-> clear_busy && !clear_start)
  else $error("clear done without a clear running");

  // Check that the configuration changes only while disabled and idle
  a_config_stable :
  assert property (checked && !open_past_q |-> config_bits == config_past_q)
  else $error("configuration changed while enabled or busy");

  // Check the interrupt line
  a_irq :
  assert property (disable iff (!rst_n) irq == ((irq_status & irq_enable) != '0))
  else $error("irq differs from the enabled status bits");

  // Check the APB completer
  a_apb_ready_in_reset :
  assert property (settling |-> !pready)
  else $error("pready high in reset or the first cycle after it");

  a_apb_no_wait :
  assert property (!settling |-> pready)
  else $error("pready low outside reset");

  a_apb_error_in_access :
  assert property (disable iff (!rst_n) pslverr |-> psel && penable && pready)
  else $error("pslverr outside an access phase");

  a_apb_error_data :
  assert property (disable iff (!rst_n) pslverr && !pwrite |-> prdata == '0)
  else $error("refused read at 0x%03x returned data", paddr);

  a_apb_setup_then_access :
  assert property (disable iff (!rst_n) psel && !penable |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("APB setup phase not followed by its access phase");

  // Check the counter identities of each bank
  for (genvar index = 0; index < BANKS; index++) begin : g_identity
    logic [COUNT_W-1:0] binned;
    logic [COUNT_W-1:0] rejected;
    logic [COUNT_W-1:0] retired;
    logic [COUNT_W-1:0] pipeline_held;
    logic [COUNT_W-1:0] snap_rejected;
    logic [COUNT_W-1:0] snap_retired;

    always_comb begin
      binned = frame_live[index][FRAME_PROMPT] + frame_live[index][FRAME_DELAYED];
      rejected = '0;
      snap_rejected = '0;
      for (int cause = 0; cause < CAUSES; cause++) begin
        rejected = rejected + frame_live[index][FRAME_REJECT_BASE+cause];
        snap_rejected = snap_rejected + frame_snap[index][FRAME_REJECT_BASE+cause];
      end
      retired = frame_live[index][FRAME_WRITTEN] + frame_live[index][FRAME_SATURATED] +
                frame_live[index][FRAME_LOST];
      snap_retired = frame_snap[index][FRAME_WRITTEN] + frame_snap[index][FRAME_SATURATED] +
                     frame_snap[index][FRAME_LOST];
      pipeline_held = COUNT_W'(in_held[index]) + COUNT_W'(geom_held[index]) +
                      COUNT_W'(lor_held[index]) + COUNT_W'(addr_held[index]);
    end

    a_records_identity :
    assert property (disable iff (!rst_n)
        frame_live[index][FRAME_RECORDS] == binned + rejected + pipeline_held)
    else
      $error(
          "bank %0d records %0d differ from binned %0d, rejected %0d and held %0d",
          index,
          frame_live[index][FRAME_RECORDS],
          binned,
          rejected,
          pipeline_held
      );

    a_binned_identity :
    assert property (disable iff (!rst_n) binned == retired + COUNT_W'(table_held[index]))
    else
      $error(
          "bank %0d binned %0d differ from written, saturated and lost %0d and table %0d",
          index,
          binned,
          retired,
          table_held[index]
      );

    a_outstanding_held :
    assert property (disable iff (!rst_n)
        COUNT_W'(outstanding[index]) == pipeline_held + COUNT_W'(table_held[index]))
    else
      $error(
          "bank %0d outstanding %0d differs from the records held %0d",
          index,
          outstanding[index],
          pipeline_held + COUNT_W'(table_held[index])
      );

    a_snap_identity :
    assert property (disable iff (!rst_n) frame_snap[index][FRAME_RECORDS] ==
                     snap_rejected + snap_retired + frame_snap[index][FRAME_OUTSTANDING])
    else $error("bank %0d snapshot breaks the record identity", index);
  end

endmodule

bind thy_hist_ctrl thy_hist_ctrl_chk u_chk (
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
    .irq(irq),
    .irq_status(u_regs.irq_status_q),
    .irq_enable(u_regs.irq_enable_q),
    .enable(cfg.enable),
    .hold(cfg.hold),
    .active_bank(cfg.active_bank),
    .pending(pending),
    .idle(idle),
    .make_dirty(make_dirty),
    .config_bits(2048'({
      cfg.prompt_enable,
      cfg.delayed_enable,
      cfg.module_enable,
      cfg.doi_scale,
      cfg.doi_offset,
      cfg.angles,
      cfg.radial,
      cfg.radial_scale,
      cfg.radial_center,
      cfg.rings,
      cfg.z_min,
      cfg.ring_scale,
      cfg.tof_bins,
      cfg.tof_scale,
      cfg.tof_center,
      cfg.tof_dt_scale,
      cfg.kind_stride,
      cfg.tof_stride,
      cfg.plane_stride,
      cfg.angle_stride,
      cfg.bank_base[0],
      cfg.bank_base[1],
      cfg.bank_size
    })),
    .bank_state(bank_state_q),
    .outstanding(outstanding),
    .frame_live(u_count.frame_now),
    .frame_snap(u_count.frame_snap_q),
    .accept(count.accept),
    .accept_bank(count.accept_bank),
    .in_held(count.in_held),
    .geom_held(count.geom_held),
    .lor_held(count.lor_held),
    .addr_held(count.addr_held),
    .table_held(count.table_held),
    .clear_start(bank.start),
    .clear_bank(bank.bank),
    .clear_done(bank.done),
    .clear_busy(u_bank.clear_busy_q)
);
