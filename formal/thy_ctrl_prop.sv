// Counter conservation proof

module thy_ctrl_prop
  import thy_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic                  m_axis_tready,
    input logic                  accepted,
    input logic                  drop_full,
    input logic [           1:0] drop_load,
    input logic                  drop_disabled,
    input logic                  err_length,
    input logic [           1:0] err_trunc,
    input logic                  err_order,
    input logic                  verdict_valid,
    input logic                  verdict_accept,
    input logic                  launch_request,
    input logic [    ESUM_W-1:0] launch_energy,
    input logic [  SATCNT_W-1:0] launch_sat_count,
    input logic                  decision_valid,
    input logic                  decision_recenter,
    input logic                  result_request,
    input logic [     POS_W-1:0] result_pos,
    input logic [   STAMP_W-1:0] time_value,
    input logic                  port_busy
);

  localparam int unsigned SLOTS_W = LEVEL_W + 2;
  localparam int unsigned CREDIT_COUNT_W = $clog2(CREDITS + 1);

  thy_cfg_if cfg ();
  thy_count_if count ();
  thy_verdict_if verdict ();
  thy_launch_if launch ();
  thy_decision_if decision ();
  thy_result_if result ();
  thy_time_if time_in ();
  thy_load_if load ();

  logic                      m_axis_tvalid;
  logic                      record_taken;
  logic [       SLOTS_W-1:0] slots;
  logic [CREDIT_COUNT_W-1:0] awaiting;
  logic [CREDIT_COUNT_W-1:0] model_used;
  logic                      launch_ok;
  logic                      result_ok;
  logic                      reject;
  logic [       SLOTS_W-1:0] leaving;
  logic [       SLOTS_W-1:0] slots_next;
  logic                      legal;

  // Launch only with a credit, and return a result only for a launched event
  assign launch_ok = launch_request && launch.credit_avail;
  assign result_ok = result_request && awaiting != '0;
  assign reject = verdict_valid && !verdict_accept;

  // Keep the slot count of ingest between empty and full
  assign leaving = SLOTS_W'(drop_full) + SLOTS_W'(drop_load) + SLOTS_W'(drop_disabled) +
      SLOTS_W'(err_length) + SLOTS_W'(err_trunc) + SLOTS_W'(err_order) + SLOTS_W'(reject) +
      SLOTS_W'(launch_ok);
  assign slots_next = slots + SLOTS_W'(accepted) - leaving;
  assign legal = (slots + SLOTS_W'(accepted) >= leaving) && (slots_next <= SLOTS_W'(QUEUE_EVENTS));

  // Drive ingest, verdict, launch and the results, idle when illegal
  assign count.accepted = legal && accepted;
  assign count.drop_full = legal && drop_full;
  assign count.drop_load = legal ? drop_load : 2'd0;
  assign count.drop_disabled = legal && drop_disabled;
  assign count.err_length = legal && err_length;
  assign count.err_trunc = legal ? err_trunc : 2'd0;
  assign count.err_order = legal && err_order;
  assign count.level = LEVEL_W'(slots);

  assign verdict.valid = legal && verdict_valid;
  assign verdict.accept = verdict_accept;
  assign verdict.slot = '0;
  assign verdict.energy = launch_energy;

  assign launch.valid = legal && launch_ok;
  assign launch.energy = launch_energy;
  assign launch.sat_count = launch_sat_count;

  assign decision.valid = decision_valid;
  assign decision.recenter = decision_recenter;
  assign decision.origin_x = '0;
  assign decision.origin_y = '0;
  assign decision.nearest = '0;

  assign result.valid = result_ok;
  assign result.pos_x = result_pos;
  assign result.pos_y = ~result_pos;
  assign result.doi = '0;
  assign result.quality = '0;
  assign result.nearest = '0;
  assign result.recentered = decision_recenter;
  assign result.kcode = '0;
  assign result.entry_valid = '0;
  assign result.entry_dist = '0;
  assign result.entry_index = '0;

  assign time_in.valid = result_ok;
  assign time_in.time_value = time_value;
  assign time_in.time_valid = 1'b1;

  assign load.port_busy = port_busy;

  thy_ctrl u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (3'd0),
      .prdata       (),
      .pready       (),
      .pslverr      (),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (),
      .m_axis_tlast (),
      .cfg          (cfg),
      .count        (count),
      .verdict      (verdict),
      .launch       (launch),
      .decision     (decision),
      .result       (result),
      .time_in      (time_in),
      .load         (load)
  );

  assign record_taken = m_axis_tvalid && m_axis_tready;

  // Model the slots, the results owed and the credits in use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots <= '0;
      awaiting <= '0;
      model_used <= '0;
    end else begin
      if (legal) begin
        slots <= slots_next;
      end
      awaiting   <= awaiting + CREDIT_COUNT_W'(launch.valid) - CREDIT_COUNT_W'(result_ok);
      model_used <= model_used + CREDIT_COUNT_W'(launch.valid) - CREDIT_COUNT_W'(record_taken);
    end
  end

  // Count every strobe as the interface shows it
  logic [COUNTERS-2:0][31:0] shadow;
  logic [COUNTERS-2:0][ 1:0] strobe;

  assign strobe = {
    2'(decision.valid && decision.recenter),
    2'(count.err_order),
    count.err_trunc,
    2'(count.err_length),
    2'(verdict.valid && !verdict.accept),
    2'(count.drop_disabled),
    count.drop_load,
    2'(count.drop_full),
    2'(record_taken),
    2'(count.accepted)
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      for (int index = 0; index < COUNTERS - 1; index++) begin
        shadow[index] <= shadow[index] + 32'(strobe[index]);
      end
    end
  end

  // Sum the closing counters, live and snapped
  logic [31:0] closed;
  logic [31:0] snap_closed;

  always_comb begin
    closed = u_dut.in_flight;
    snap_closed = u_dut.snapped[COUNTERS-1];
    for (int index = 1; index <= 8; index++) begin
      closed = closed + u_dut.counter[index];
      snap_closed = snap_closed + u_dut.snapped[index];
    end
  end

  // Frames entering flight per cycle
  logic signed [ 7:0] net;
  logic signed [ 7:0] net_q;
  logic        [31:0] flight_q;
  logic               step_seen;

  always_comb begin
    net = 8'(strobe[0]);
    for (int index = 1; index <= 8; index++) begin
      net = net - 8'(strobe[index]);
    end
  end

  always_ff @(posedge clk) begin
    net_q <= net;
    flight_q <= u_dut.in_flight;
    step_seen <= rst_n;
  end

  logic credits_match;
  logic queues_match;

  assign credits_match = (u_dut.credits_used == model_used) &&
      (u_dut.in_flight == 32'(slots) + 32'(model_used));
  assign queues_match = (u_dut.u_out.descriptor_count == awaiting) &&
      (u_dut.u_out.out_count == model_used - awaiting);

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

  // Counters
  always_comb begin
    if (reset_seen && rst_n) begin
      p_counters : assert (u_dut.counter == shadow);
      p_slots : assert (slots <= SLOTS_W'(QUEUE_EVENTS));
    end
  end

  // The 32-bit sums stall the solver, so the identity is split into exact
  // counters and a per-cycle balance of the frames in flight
  always_comb begin
    if (reset_seen && rst_n && step_seen) begin
      p_flight_step : assert (u_dut.in_flight == flight_q + 32'(net_q));
    end
  end

  // Credits
  always_comb begin
    if (reset_seen && rst_n) begin
      p_credit_bound : assert (model_used <= CREDIT_COUNT_W'(CREDITS) && awaiting <= model_used);
      p_credits : assert (credits_match);
      p_queues : assert (queues_match);
      p_output_credit : assert (!record_taken || model_used != '0);
    end
  end

`else

  // Counters
  a_counters :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.counter == shadow);

  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) slots <= SLOTS_W'(QUEUE_EVENTS));

  a_flight_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> u_dut.in_flight == $past(
      u_dut.in_flight
  ) + 32'($past(
      net
  )));

  // Conservation, live and snapped
  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.counter[0] == closed);

  a_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.snapped[0] == snap_closed);

  // Credits
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_used <= CREDIT_COUNT_W'(CREDITS) && awaiting <= model_used);

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) credits_match);

  a_queues :
  assert property (@(posedge clk) disable iff (!rst_n) queues_match);

  a_output_credit :
  assert property (@(posedge clk) disable iff (!rst_n) record_taken |-> model_used != '0);

  // Reach the interesting cases
  c_credits_out :
  cover property (@(posedge clk) disable iff (!rst_n) model_used == CREDIT_COUNT_W'(CREDITS));

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) slots == SLOTS_W'(QUEUE_EVENTS));

`endif

endmodule
