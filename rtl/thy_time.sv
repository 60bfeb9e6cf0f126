// Event time unit

module thy_time
  import thy_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          thy_beat_if.dst     beat,
          thy_verdict_if.dst  verdict,
          thy_decision_if.dst decision,
          thy_time_if.src     time_out,
          thy_table_if.owner  tbl_chan,
          thy_table_if.owner  tbl_offset
);

  localparam int unsigned EARLY_LAT = 6;
  localparam int unsigned MEAN_LAT = 6;
  localparam int unsigned VERDICT_DELAY = EARLY_LAT + MEAN_LAT - (LAT_VERDICT - LAT_CAL);
  localparam int unsigned RESULT_W = STAMP_W + 1;
  localparam int unsigned RESULT_DEPTH = QUEUE_EVENTS + CREDITS;
  localparam int unsigned SKEW_LSB = 48;
  localparam int unsigned LANE_SLOTS = BEATS * LANES;
  localparam int unsigned OFFSET_AW = $clog2(LIB_DEPTH);

  // Skew table
  logic [N_CH-1:0][SKEW_W-1:0] skew;
  logic [LANE_SLOTS-1:0][SKEW_W-1:0] skew_padded;
  logic chan_write;
  logic chan_read_q1;
  logic chan_read_q2;
  logic [SKEW_W-1:0] chan_data_q1;
  logic [SKEW_W-1:0] chan_data_q2;

  assign chan_write = tbl_chan.req && tbl_chan.we && (tbl_chan.index < TBL_IDX_W'(N_CH));

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < N_CH; channel++) begin
      if (chan_write && (tbl_chan.index[CH_W-1:0] == CH_W'(channel))) begin
        skew[channel] <= tbl_chan.wdata[SKEW_LSB+:SKEW_W];
      end
    end
  end

  for (genvar slot = 0; slot < LANE_SLOTS; slot++) begin : g_pad
    if (slot < N_CH) begin : g_channel
      assign skew_padded[slot] = skew[slot];
    end else begin : g_none
      assign skew_padded[slot] = '0;
    end
  end

  // Read the skew back over the table bus
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_read_q1 <= 1'b0;
      chan_read_q2 <= 1'b0;
    end else begin
      chan_read_q1 <= tbl_chan.req && !tbl_chan.we;
      chan_read_q2 <= chan_read_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_chan.req && !tbl_chan.we) begin
      chan_data_q1 <= (tbl_chan.index < TBL_IDX_W'(N_CH)) ? skew[tbl_chan.index[CH_W-1:0]] : '0;
    end
    chan_data_q2 <= chan_data_q1;
  end

  assign tbl_chan.rdata = chan_read_q2 ? {chan_data_q2, {SKEW_LSB{1'b0}}} : '0;

  // Skew row and live lanes of a beat
  logic [LANES-1:0][SKEW_W-1:0] beat_skew;
  logic [LANES-1:0] beat_hit;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_skew[lane] = '0;
      beat_hit[lane]  = 1'b0;
      for (int row = 0; row < BEATS; row++) begin
        if (beat.beat == BEAT_W'(row)) begin
          beat_skew[lane] = skew_padded[row*LANES+lane];
          beat_hit[lane]  = beat.hit[lane] && (row * LANES + lane < N_CH);
        end
      end
    end
  end

  // Earliest stamps and their mean
  logic early_done;
  logic [LANES-1:0][STAMP_W-1:0] early_key;
  logic [KEY_COUNT_W-1:0] early_count;
  logic [STAMP_W-1:0] early_reference;
  // verilator lint_off UNUSEDSIGNAL // read by the bound checker
  logic mean_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic [STAMP_W-1:0] mean_time;
  logic mean_time_valid;

  thy_time_early u_early (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat.valid),
      .in_first (beat.first),
      .in_last  (beat.last),
      .in_stamp (beat.stamp),
      .in_hit   (beat_hit),
      .in_skew  (beat_skew),
      .done     (early_done),
      .key      (early_key),
      .key_count(early_count),
      .reference(early_reference)
  );

  thy_time_mean u_mean (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (early_done),
      .in_key        (early_key),
      .in_count      (early_count),
      .in_reference  (early_reference),
      .out_valid     (mean_valid),
      .out_time      (mean_time),
      .out_time_valid(mean_time_valid)
  );

  // Delay the verdict to meet the mean
  logic [VERDICT_DELAY-1:0] verdict_valid_line;
  logic [VERDICT_DELAY-1:0] verdict_accept_line;
  logic verdict_due;
  logic result_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid_line  <= '0;
      verdict_accept_line <= '0;
    end else begin
      verdict_valid_line  <= {verdict_valid_line[VERDICT_DELAY-2:0], verdict.valid};
      verdict_accept_line <= {verdict_accept_line[VERDICT_DELAY-2:0], verdict.accept};
    end
  end

  assign verdict_due = verdict_valid_line[VERDICT_DELAY-1];
  assign result_push = verdict_due && verdict_accept_line[VERDICT_DELAY-1];

  // Result queue in event order
  logic final_decision;
  // verilator lint_off UNUSEDSIGNAL // read by the bound checker
  logic result_empty;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL // read by the bound checker
  logic result_full;
  // verilator lint_on UNUSEDSIGNAL
  logic [RESULT_W-1:0] result_head;
  // verilator lint_off UNUSEDSIGNAL // level is not needed here
  logic [$clog2(RESULT_DEPTH+1)-1:0] result_count;
  // verilator lint_on UNUSEDSIGNAL

  assign final_decision = decision.valid && !decision.recenter;

  thy_fifo #(
      .WIDTH(RESULT_W),
      .DEPTH(RESULT_DEPTH)
  ) u_results (
      .clk  (clk),
      .rst_n(rst_n),
      .push (result_push),
      .wdata({mean_time_valid, mean_time}),
      .pop  (final_decision),
      .rdata(result_head),
      .empty(result_empty),
      .full (result_full),
      .count(result_count)
  );

  // Offset table, shared between the engine and the table bus
  logic offset_enable;
  logic [OFFSET_AW-1:0] offset_addr;
  logic [OFFSET_W-1:0] offset_rdata;
  logic offset_read_q1;
  logic offset_read_q2;
  logic [OFFSET_W-1:0] offset_data_q2;

  assign offset_enable = tbl_offset.req || final_decision;
  assign offset_addr = tbl_offset.req ? tbl_offset.index[OFFSET_AW-1:0] :
                                        OFFSET_AW'(decision.nearest);

  thy_ram_sp #(
      .WIDTH(OFFSET_W),
      .DEPTH(LIB_DEPTH)
  ) u_offset (
      .clk  (clk),
      .en   (offset_enable),
      .we   (tbl_offset.req && tbl_offset.we),
      .addr (offset_addr),
      .wdata(tbl_offset.wdata[OFFSET_W-1:0]),
      .rdata(offset_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_read_q1 <= 1'b0;
      offset_read_q2 <= 1'b0;
    end else begin
      offset_read_q1 <= tbl_offset.req && !tbl_offset.we;
      offset_read_q2 <= offset_read_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (offset_read_q1) begin
      offset_data_q2 <= offset_rdata;
    end
  end

  assign tbl_offset.rdata = offset_read_q2 ? TBL_DATA_W'(offset_data_q2) : '0;

  // Hold the popped result while the offset is read
  logic head_due;
  logic [STAMP_W-1:0] head_time;
  logic head_time_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_due <= 1'b0;
    end else begin
      head_due <= final_decision;
    end
  end

  always_ff @(posedge clk) begin
    if (final_decision) begin
      {head_time_valid, head_time} <= result_head;
    end
  end

  // Subtract the offset
  logic out_valid_q;
  logic [STAMP_W-1:0] out_time_q;
  logic out_time_valid_q;
  logic [STAMP_W-1:0] offset_wide;

  assign offset_wide = STAMP_W'({{(STAMP_W - OFFSET_W) {offset_rdata[OFFSET_W-1]}}, offset_rdata});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= head_due;
    end
  end

  always_ff @(posedge clk) begin
    if (head_due) begin
      out_time_valid_q <= head_time_valid;
      out_time_q       <= head_time_valid ? head_time - offset_wide : '0;
    end
  end

  assign time_out.valid      = out_valid_q;
  assign time_out.time_value = out_time_q;
  assign time_out.time_valid = out_time_valid_q;

endmodule
