// Histogrammer counters and snapshot

module thy_hist_ctrl_count
  import thy_hist_pkg::*;
(
    input  logic                                                           clk,
    input  logic                                                           rst_n,
           thy_hist_count_if.ctrl                                          count,
    input  logic                  [GLOBAL_COUNTERS-1:0]                    global_step,
    input  logic                  [          BANKS-1:0]                    activated,
    input  logic                                                           snapshot,
    input  logic                  [     APB_ADDR_W-1:0]                    read_addr,
    output logic                  [          BANKS-1:0][OUTSTANDING_W-1:0] outstanding,
    output logic                  [        COUNT_W-1:0]                    read_word,
    output logic                                                           read_mapped
);

  localparam int unsigned FRAME_LIVE = FRAME_OUTSTANDING;
  localparam int unsigned GLOBAL_INDEX_W = $clog2(GLOBAL_COUNTERS);
  localparam int unsigned FRAME_INDEX_W = $clog2(FRAME_COUNTERS);
  localparam int unsigned BLOCK_SHIFT = $clog2(FRAME_STRIDE);

  // Decode the events of each bank
  logic [BANKS-1:0] accept_at;
  logic [BANKS-1:0] reject_at;
  logic [BANKS-1:0] prompt_at;
  logic [BANKS-1:0] delayed_at;
  logic [BANKS-1:0][RETIRE_W-1:0] written_step;
  logic [BANKS-1:0][RETIRE_W-1:0] saturated_step;
  logic [BANKS-1:0][RETIRE_W-1:0] lost_read_step;
  logic [BANKS-1:0][RETIRE_W-1:0] lost_write_step;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      accept_at[bank] = count.accept && (int'(count.accept_bank) == bank);
      reject_at[bank] = count.reject && (int'(count.reject_bank) == bank);
      prompt_at[bank] = count.binned && (int'(count.binned_bank) == bank) &&
                        (count.binned_kind == KIND_PROMPT);
      delayed_at[bank] = count.binned && (int'(count.binned_bank) == bank) &&
                         (count.binned_kind == KIND_DELAYED);
      written_step[bank] = (count.written && (int'(count.written_bank) == bank)) ?
          count.written_amount : '0;
      saturated_step[bank] = (count.saturated && (int'(count.saturated_bank) == bank)) ?
          count.saturated_amount : '0;
      lost_read_step[bank] = (count.lost_read && (int'(count.lost_read_bank) == bank)) ?
          count.lost_read_amount : '0;
      lost_write_step[bank] = (count.lost_write && (int'(count.lost_write_bank) == bank)) ?
          count.lost_write_amount : '0;
    end
  end

  // Register the retire steps
  // The written, saturated and lost events come from the AXI response in the
  // same cycle, so each count is kept as a register plus the step registered
  // one cycle earlier. Every count reads the same in every cycle as if the
  // step had been added at once.
  logic [BANKS-1:0][RETIRE_W-1:0] written_step_q;
  logic [BANKS-1:0][RETIRE_W-1:0] saturated_step_q;
  logic [BANKS-1:0][RETIRE_W-1:0] lost_read_step_q;
  logic [BANKS-1:0][RETIRE_W-1:0] lost_write_step_q;
  logic [BANKS-1:0] activated_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_step_q    <= '0;
      saturated_step_q  <= '0;
      lost_read_step_q  <= '0;
      lost_write_step_q <= '0;
      activated_q       <= '0;
    end else begin
      written_step_q    <= written_step;
      saturated_step_q  <= saturated_step;
      lost_read_step_q  <= lost_read_step;
      lost_write_step_q <= lost_write_step;
      activated_q       <= activated;
    end
  end

  // Track each bank's outstanding count
  logic [BANKS-1:0][OUTSTANDING_W-1:0] outstanding_q;
  logic [BANKS-1:0][OUTSTANDING_W-1:0] outstanding_d;
  logic [BANKS-1:0][OUTSTANDING_W-1:0] outstanding_now;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      outstanding_now[bank] = outstanding_q[bank] - OUTSTANDING_W'(written_step_q[bank]) -
                              OUTSTANDING_W'(saturated_step_q[bank]) -
                              OUTSTANDING_W'(lost_read_step_q[bank]) -
                              OUTSTANDING_W'(lost_write_step_q[bank]);
      outstanding_d[bank] = outstanding_now[bank] + OUTSTANDING_W'(accept_at[bank]) -
                            OUTSTANDING_W'(reject_at[bank]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
    end
  end

  assign outstanding = outstanding_now;

  // Count the global events
  logic [GLOBAL_COUNTERS-1:0][COUNT_W-1:0] global_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      global_q <= '0;
    end else begin
      for (int index = 0; index < GLOBAL_COUNTERS; index++) begin
        global_q[index] <= global_q[index] + COUNT_W'(global_step[index]);
      end
    end
  end

  // Count each bank's frame
  logic [BANKS-1:0][FRAME_LIVE-1:0][COUNT_W-1:0] frame_q;
  logic [BANKS-1:0][FRAME_LIVE-1:0][COUNT_W-1:0] frame_d;
  logic [BANKS-1:0][FRAME_LIVE-1:0][COUNT_W-1:0] frame_now;
  logic [BANKS-1:0] started_q;
  logic [BANKS-1:0] started_d;

  // Add the registered retire steps
  // A step registered in the cycle its bank was activated belongs to the
  // frame that was cleared, so it is left out.
  always_comb begin
    frame_now = frame_q;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (!activated_q[bank]) begin
        frame_now[bank][FRAME_WRITTEN] = frame_q[bank][FRAME_WRITTEN] +
                                         COUNT_W'(written_step_q[bank]);
        frame_now[bank][FRAME_SATURATED] = frame_q[bank][FRAME_SATURATED] +
                                           COUNT_W'(saturated_step_q[bank]);
        frame_now[bank][FRAME_LOST] = frame_q[bank][FRAME_LOST] +
                                      COUNT_W'(lost_read_step_q[bank]) +
                                      COUNT_W'(lost_write_step_q[bank]);
      end
    end
  end

  always_comb begin
    frame_d   = frame_now;
    started_d = started_q;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (activated[bank]) begin
        frame_d[bank]   = '0;
        started_d[bank] = 1'b0;
      end else begin
        if (accept_at[bank]) begin
          frame_d[bank][FRAME_RECORDS]   = frame_q[bank][FRAME_RECORDS] + 1'b1;
          frame_d[bank][FRAME_TIME_LAST] = count.accept_time;
          if (!started_q[bank]) begin
            frame_d[bank][FRAME_TIME_FIRST] = count.accept_time;
          end
          started_d[bank] = 1'b1;
        end
        if (prompt_at[bank]) begin
          frame_d[bank][FRAME_PROMPT] = frame_q[bank][FRAME_PROMPT] + 1'b1;
        end
        if (delayed_at[bank]) begin
          frame_d[bank][FRAME_DELAYED] = frame_q[bank][FRAME_DELAYED] + 1'b1;
        end
        for (int cause = 0; cause < CAUSES; cause++) begin
          if (reject_at[bank] && (int'(count.reject_cause) == cause + 1)) begin
            frame_d[bank][FRAME_REJECT_BASE+cause] = frame_q[bank][FRAME_REJECT_BASE+cause] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_q   <= '0;
      started_q <= '0;
    end else begin
      frame_q   <= frame_d;
      started_q <= started_d;
    end
  end

  // Copy the counts that stood at the start of the snapshot cycle
  logic [GLOBAL_COUNTERS-1:0][COUNT_W-1:0] global_snap_q;
  logic [BANKS-1:0][FRAME_COUNTERS-1:0][COUNT_W-1:0] frame_snap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      global_snap_q <= '0;
      frame_snap_q  <= '0;
    end else if (snapshot) begin
      global_snap_q <= global_q;
      for (int bank = 0; bank < BANKS; bank++) begin
        frame_snap_q[bank] <= {COUNT_W'(outstanding_now[bank]), frame_now[bank]};
      end
    end
  end

  // Select the copy a read returns
  logic global_hit;
  logic [BANKS-1:0] frame_hit;
  logic [GLOBAL_INDEX_W-1:0] global_index;
  logic [FRAME_INDEX_W-1:0] frame_index;

  assign global_hit = (read_addr[APB_ADDR_W-1:2] >= REG_CNT_BASE[APB_ADDR_W-1:2]) &&
                      (32'(read_addr[APB_ADDR_W-1:2]) <
                       32'(REG_CNT_BASE[APB_ADDR_W-1:2]) + GLOBAL_COUNTERS);
  assign global_index = read_addr[2+:GLOBAL_INDEX_W];
  assign frame_index = read_addr[2+:FRAME_INDEX_W];

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      frame_hit[bank] = (32'(read_addr) >> BLOCK_SHIFT ==
                         (32'(REG_FRAME_BASE) + 32'(bank) * FRAME_STRIDE) >> BLOCK_SHIFT) &&
                        (32'(frame_index) < FRAME_COUNTERS);
    end
  end

  always_comb begin
    read_word = '0;
    if (global_hit) begin
      read_word = global_snap_q[global_index];
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (frame_hit[bank]) begin
        read_word = frame_snap_q[bank][frame_index];
      end
    end
  end

  assign read_mapped = global_hit || (frame_hit != '0);

endmodule
