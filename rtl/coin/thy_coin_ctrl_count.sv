// Coincidence processor counters and snapshot

module thy_coin_ctrl_count
  import thy_coin_pkg::*;
#(
    parameter int unsigned WINDOW_WORDS = N_COUNTERS + 4
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
           thy_coin_count_if.ctrl                                 count,
    input  logic                                                  prompt_taken,
    input  logic                                                  delayed_taken,
    input  logic                                                  snapshot,
    input  logic                  [      TIME_W-1:0]              now,
    output logic                  [WINDOW_WORDS-1:0][COUNT_W-1:0] counter_words,
    output logic                  [   N_STREAMS-1:0][COUNT_W-1:0] stored_words,
    output logic                  [   N_STREAMS-1:0][COUNT_W-1:0] dropped_words
);

  localparam int unsigned STEP_W = MEMBER_W;
  localparam int unsigned HELD_STEP_W = STREAM_W + 3;
  localparam int unsigned DROP_STEP_W = 2;

  // Count the set bits of a port vector
  function automatic logic [STEP_W-1:0] ones(input logic [N_STREAMS-1:0] bits);
    logic [STEP_W-1:0] total;
    total = '0;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      total = total + STEP_W'(bits[stream]);
    end
    return total;
  endfunction

  // Widen a one-cycle event to an increment
  function automatic logic [STEP_W-1:0] when(input logic condition);
    return STEP_W'(condition);
  endfunction

  // Count the members past the kept ones
  function automatic logic [STEP_W-1:0] excess(input logic [MEMBER_W-1:0] size);
    return (size > MEMBER_W'(MAX_GROUP)) ? STEP_W'(size - MEMBER_W'(MAX_GROUP)) : '0;
  endfunction

  // Decode the verdict of the cycle
  logic checked;
  logic discarded;
  logic [N_STREAMS-1:0] stored_at;
  logic [N_STREAMS-1:0] region_at;

  assign checked   = count.verdict_valid;
  assign discarded = checked && (count.verdict != VERDICT_STORED);

  always_comb begin
    stored_at = '0;
    region_at = '0;
    if (checked && (count.verdict == VERDICT_STORED)) begin
      stored_at[count.verdict_stream] = 1'b1;
    end
    if (checked && (count.verdict == VERDICT_REGION)) begin
      region_at[count.verdict_stream] = 1'b1;
    end
  end

  // Form the increments of the cycle
  logic [N_COUNTERS-1:0][STEP_W-1:0] step;
  logic [HELD_STEP_W-1:0] held_step;
  logic [N_STREAMS-1:0][DROP_STEP_W-1:0] dropped_step;
  logic [N_STREAMS-1:0] entered;

  assign entered = count.take & ~(count.drop_buffer | count.drop_disabled);

  always_comb begin
    step = '0;
    step[CNT_TAKEN] = ones(count.take);
    step[CNT_DROP_BUFFER] = ones(count.drop_buffer);
    step[CNT_DROP_REGION] = when(checked && (count.verdict == VERDICT_REGION));
    step[CNT_DROP_DISABLED] = ones(count.drop_disabled);
    step[CNT_LATE] = when(checked && (count.verdict == VERDICT_LATE));
    step[CNT_EARLY] = when(checked && (count.verdict == VERDICT_EARLY));
    step[CNT_ORDER] = when(checked && (count.verdict == VERDICT_ORDER));
    step[CNT_NO_TIME] = when(checked && (count.verdict == VERDICT_NO_TIME));
    step[CNT_ENERGY] = when(checked && (count.verdict == VERDICT_ENERGY));
    step[CNT_MERGED] = when(count.merged);
    step[CNT_MEMBERS] = count.prompt_close ? count.prompt_size : '0;
    step[CNT_LONE] = when(count.prompt_close && (count.prompt_size == 1));
    step[CNT_PAIRS] = when(count.prompt_close && (count.prompt_size == 2));
    step[CNT_MULTIPLES] = when(count.prompt_close && (count.prompt_size >= 3));
    step[CNT_OVERFLOW] = count.prompt_close ? excess(count.prompt_size) : '0;
    step[CNT_REFUSED] = when(count.prompt_refused);
    step[CNT_PROMPT_RECORDS] = when(prompt_taken);
    step[CNT_DELAYED_LONE] = when(count.delayed_close && (count.delayed_size == 1));
    step[CNT_DELAYED_PAIRS] = when(count.delayed_close && (count.delayed_size == 2));
    step[CNT_DELAYED_MULTIPLES] = when(count.delayed_close && (count.delayed_size >= 3));
    step[CNT_DELAYED_OVERFLOW] = count.delayed_close ? excess(count.delayed_size) : '0;
    step[CNT_DELAYED_REFUSED] = when(count.delayed_refused);
    step[CNT_DELAYED_RECORDS] = when(delayed_taken);

    held_step = HELD_STEP_W'(ones(entered)) - HELD_STEP_W'(discarded) - HELD_STEP_W'(count.merged);

    for (int stream = 0; stream < N_STREAMS; stream++) begin
      dropped_step[stream] = DROP_STEP_W'(count.drop_buffer[stream] || count.drop_disabled[stream]) +
                             DROP_STEP_W'(region_at[stream]);
    end
  end

  // Register the increments to keep the port popcounts out of the counter adders
  logic [N_COUNTERS-1:0][STEP_W-1:0] step_q;
  logic [HELD_STEP_W-1:0] held_step_q;
  logic [N_STREAMS-1:0] stored_step_q;
  logic [N_STREAMS-1:0][DROP_STEP_W-1:0] dropped_step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q         <= '0;
      held_step_q    <= '0;
      stored_step_q  <= '0;
      dropped_step_q <= '0;
    end else begin
      step_q         <= step;
      held_step_q    <= held_step;
      stored_step_q  <= stored_at;
      dropped_step_q <= dropped_step;
    end
  end

  // Add the registered increment. The sum is the count as it stood at the start of the cycle,
  // one cycle ahead of the counter register, and is what a snapshot copies.
  logic [N_COUNTERS-1:0][COUNT_W-1:0] global_q;
  logic [N_COUNTERS-1:0][COUNT_W-1:0] global_live;
  logic [COUNT_W-1:0] held_q;
  logic [COUNT_W-1:0] held_live;
  logic [N_STREAMS-1:0][COUNT_W-1:0] stored_q;
  logic [N_STREAMS-1:0][COUNT_W-1:0] stored_live;
  logic [N_STREAMS-1:0][COUNT_W-1:0] dropped_q;
  logic [N_STREAMS-1:0][COUNT_W-1:0] dropped_live;

  always_comb begin
    for (int index = 0; index < N_COUNTERS; index++) begin
      global_live[index] = global_q[index] + COUNT_W'(step_q[index]);
    end
    held_live = held_q + COUNT_W'($signed(held_step_q));
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      stored_live[stream]  = stored_q[stream] + COUNT_W'(stored_step_q[stream]);
      dropped_live[stream] = dropped_q[stream] + COUNT_W'(dropped_step_q[stream]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      global_q  <= '0;
      held_q    <= '0;
      stored_q  <= '0;
      dropped_q <= '0;
    end else begin
      global_q  <= global_live;
      held_q    <= held_live;
      stored_q  <= stored_live;
      dropped_q <= dropped_live;
    end
  end

  // Copy the counts that stood at the start of the access cycle
  logic [WINDOW_WORDS-1:0][COUNT_W-1:0] counter_snap_q;
  logic [N_STREAMS-1:0][COUNT_W-1:0] stored_snap_q;
  logic [N_STREAMS-1:0][COUNT_W-1:0] dropped_snap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter_snap_q <= '0;
      stored_snap_q  <= '0;
      dropped_snap_q <= '0;
    end else if (snapshot) begin
      counter_snap_q <= {
        COUNT_W'(now[TIME_W-1:32]), now[31:0], COUNT_W'(count.open_members), held_live, global_live
      };
      stored_snap_q <= stored_live;
      dropped_snap_q <= dropped_live;
    end
  end

  assign counter_words = counter_snap_q;
  assign stored_words  = stored_snap_q;
  assign dropped_words = dropped_snap_q;

endmodule
