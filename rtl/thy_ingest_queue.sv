// Ingest event queue and head

module thy_ingest_queue
  import thy_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              beat_valid,
    input  logic                              beat_first,
    input  logic                              beat_last,
    input  logic [  BEAT_W-1:0]               beat_index,
    input  logic [  SLOT_W-1:0]               beat_slot,
    input  logic [   LANES-1:0][CHARGE_W-1:0] beat_charge,
    input  logic [   LANES-1:0]               beat_sat,
    input  logic [ KCODE_W-1:0]               beat_kcode,
    input  logic                              verdict_valid,
    input  logic                              verdict_accept,
    input  logic [  SLOT_W-1:0]               verdict_slot,
    input  logic [  ESUM_W-1:0]               verdict_energy,
    input  logic                              launch_valid,
    input  logic                              head_take,
    output logic                              head_valid,
    output logic [    N_CH-1:0][CHARGE_W-1:0] head_charge,
    output logic [  ESUM_W-1:0]               head_energy,
    output logic [SATCNT_W-1:0]               head_sat_count,
    output logic [ KCODE_W-1:0]               head_kcode,
    output logic                              reject_release,
    output logic [  SLOT_W-1:0]               reject_slot,
    output logic                              launch_release,
    output logic [  SLOT_W-1:0]               launch_slot,
    output logic                              awaiting_launch,
    output logic                              order_push,
    output logic                              order_pop,
    output logic                              order_empty,
    output logic                              order_full,
    output logic [ LEVEL_W-1:0]               order_count
);

  localparam int unsigned QROW_W = N_CH * CHARGE_W;
  localparam int unsigned SAT_BEAT_W = $clog2(LANES + 1);

  logic [SATCNT_W-1:0] sat_running_q;
  logic [SATCNT_W-1:0] sat_total;
  logic [SAT_BEAT_W-1:0] sat_beat;

  logic [KCODE_W-1:0] kcode_slot[QUEUE_EVENTS];
  logic [SATCNT_W-1:0] sat_slot[QUEUE_EVENTS];
  logic [ESUM_W-1:0] energy_slot[QUEUE_EVENTS];

  logic [SLOT_W-1:0] order_head;
  logic read_issue;
  logic head_valid_q;
  logic [SLOT_W-1:0] head_slot_q;
  logic [ESUM_W-1:0] head_energy_q;
  logic [SATCNT_W-1:0] head_sat_q;
  logic [KCODE_W-1:0] head_kcode_q;
  logic taken_q;
  logic [SLOT_W-1:0] taken_slot_q;

  // Count saturated lanes of the frame
  always_comb begin
    sat_beat = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      sat_beat = sat_beat + SAT_BEAT_W'(beat_sat[lane]);
    end
  end

  assign sat_total = (beat_first ? '0 : sat_running_q) + SATCNT_W'(sat_beat);

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      sat_running_q <= sat_total;
    end
  end

  // Store per-slot metadata
  always_ff @(posedge clk) begin
    if (beat_valid && beat_first) begin
      kcode_slot[beat_slot] <= beat_kcode;
    end
    if (beat_valid && beat_last) begin
      sat_slot[beat_slot] <= sat_total;
    end
    if (verdict_valid && verdict_accept) begin
      energy_slot[verdict_slot] <= verdict_energy;
    end
  end

  // Store calibrated charges in one array, an event per row and a channel
  // per column group, so the queue maps to macros as one 1R1W array and the
  // head event reads out whole in one cycle. A beat writes its channels under
  // the bit write mask.
  logic [QROW_W-1:0] queue_wdata;
  logic [QROW_W-1:0] queue_wmask;
  logic [QROW_W-1:0] queue_rdata;

  always_comb begin
    queue_wdata = '0;
    queue_wmask = '0;
    for (int channel = 0; channel < N_CH; channel++) begin
      queue_wdata[channel*CHARGE_W+:CHARGE_W] = beat_charge[channel%LANES];
      queue_wmask[channel*CHARGE_W+:CHARGE_W] = {CHARGE_W{beat_index == BEAT_W'(channel / LANES)}};
    end
  end

  thy_ram_1r1w #(
      .WIDTH(QROW_W),
      .DEPTH(QUEUE_EVENTS)
  ) u_ram (
      .clk  (clk),
      .we   (beat_valid),
      .waddr(beat_slot),
      .wdata(queue_wdata),
      .wmask(queue_wmask),
      .re   (read_issue),
      .raddr(order_head),
      .rdata(queue_rdata)
  );

  // Keep accepted events in arrival order
  assign order_push = verdict_valid && verdict_accept;
  assign order_pop  = head_take && head_valid_q;

  thy_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(QUEUE_EVENTS)
  ) u_order (
      .clk  (clk),
      .rst_n(rst_n),
      .push (order_push),
      .wdata(verdict_slot),
      .pop  (order_pop),
      .rdata(order_head),
      .empty(order_empty),
      .full (order_full),
      .count(order_count)
  );

  // Read the head slot once per event
  assign read_issue = !order_empty && !head_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= read_issue || (head_valid_q && !head_take);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_slot_q <= '0;
    end else if (read_issue) begin
      head_slot_q <= order_head;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      head_energy_q <= energy_slot[order_head];
      head_sat_q    <= sat_slot[order_head];
      head_kcode_q  <= kcode_slot[order_head];
    end
  end

  assign head_valid = head_valid_q;
  assign head_energy = head_energy_q;
  assign head_sat_count = head_sat_q;
  assign head_kcode = head_kcode_q;

  for (genvar channel = 0; channel < N_CH; channel++) begin : g_head
    assign head_charge[channel] = queue_rdata[channel*CHARGE_W+:CHARGE_W];
  end

  // Track the taken event until it launches
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= order_pop || (taken_q && !launch_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_slot_q <= '0;
    end else if (order_pop) begin
      taken_slot_q <= head_slot_q;
    end
  end

  // Release slots on reject and launch
  assign reject_release = verdict_valid && !verdict_accept;
  assign reject_slot = verdict_slot;
  assign launch_release = launch_valid && taken_q;
  assign launch_slot = taken_slot_q;
  assign awaiting_launch = taken_q;

endmodule
