// Delayed unit checker

module thy_coin_delay_chk
  import thy_coin_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    merged_valid,
    input logic    [   TIME_W-1:0] merged_time,
    input logic                    prompt_ready,
    input logic                    delay_ready,
    input logic    [ WINDOW_W-1:0] window,
    input logic    [  DELAY_W-1:0] delay,
    input logic                    reload,
    input logic                    opener_valid,
    input logic    [   TIME_W-1:0] opener_time,
    input logic    [ OPENER_W-1:0] lined,
    input logic    [ OPENER_W-1:0] queued,
    input logic                    queue_read,
    input logic                    queue_write,
    input logic    [ OPENER_W-1:0] pops,
    input logic                    joins_head,
    input logic                    joins_new,
    input logic    [   TIME_W-1:0] placed_time,
    input logic    [   OPENER_W:0] owed,
    input logic    [ MEMBER_W-1:0] size,
    input logic    [  GROUP_W-1:0] kept,
    input logic                    group_valid,
    input logic                    group_ready,
    input logic    [ MEMBER_W-1:0] group_size,
    input logic    [  GROUP_W-1:0] group_count,
    input single_t [MAX_GROUP-1:0] group_members
);

  localparam int unsigned WAITING_W = OPENER_W + 1;

  logic                 take;
  logic [WAITING_W-1:0] waiting;
  logic [   TIME_W-1:0] placed_offset;
  logic [  GROUP_W-1:0] kept_expected;
  logic                 opener_seen;
  logic [   TIME_W-1:0] opener_last;
  logic [   TIME_W-1:0] opener_gap;

  assign take = merged_valid && prompt_ready && delay_ready;
  assign waiting = WAITING_W'(lined) + WAITING_W'(queued);
  assign placed_offset = merged_time - placed_time - TIME_W'(delay);
  assign kept_expected = (size >= MEMBER_W'(MAX_GROUP)) ? GROUP_W'(MAX_GROUP) : GROUP_W'(size);
  assign opener_gap = opener_time - opener_last;

  // Remember the last opener, forgotten at a reload because the time base changes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opener_seen <= 1'b0;
    end else if (reload) begin
      opener_seen <= 1'b0;
    end else if (opener_valid) begin
      opener_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (opener_valid) begin
      opener_last <= opener_time;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Opener line and queue
  a_never_full :
  assert property (waiting < WAITING_W'(OPENER_DEPTH))
  else $error("opener queue filled, the configuration rules should prevent it");

  a_no_overflow :
  assert property (queue_write && !queue_read |-> waiting < WAITING_W'(OPENER_DEPTH - 1))
  else $error("opener pushed into a full queue");

  a_no_underflow :
  assert property (queue_read |-> queued != '0)
  else $error("opener read from an empty queue");

  a_pop_lined :
  assert property (pops <= lined)
  else $error("more openers closed than wait in the line");

  a_line_first :
  assert property ((queued != '0) |-> (lined != '0))
  else $error("openers queued behind an empty line");

  a_opener_taken :
  assert property (opener_valid |-> take)
  else $error("opener pushed without a take");

  a_opener_gap :
  assert property (opener_valid && opener_seen |->
      !opener_gap[TIME_W-1] && (opener_gap > TIME_W'(window)))
  else $error("openers not more than WINDOW apart");

  a_owed_limit :
  assert property (owed <= (OPENER_W + 1)'(OPENER_DEPTH))
  else $error("owed lone closes above the queue depth");

  // Delayed group
  a_kept_limit :
  assert property (kept <= GROUP_W'(MAX_GROUP))
  else $error("delayed group keeps more than MAX_GROUP singles");

  a_kept_size :
  assert property (kept == kept_expected)
  else $error("delayed group kept count disagrees with its size");

  a_member_window :
  assert property (joins_head || joins_new |->
      !placed_offset[TIME_W-1] && (placed_offset <= TIME_W'(window)))
  else $error("single joined a delayed group outside its opener's window");

  a_head_open :
  assert property (!(joins_head && (pops != '0)))
  else $error("single joined the head group in its close cycle");

  a_new_head :
  assert property (joins_new |-> (pops != '0))
  else $error("single joined a later opener while the head stays open");

  a_group_stable :
  assert property (group_valid && !group_ready |=> group_valid && $stable(
      group_size
  ) && $stable(
      group_count
  ) && $stable(
      group_members
  ))
  else $error("closed delayed group changed while it waits for the pair unit");

endmodule

bind thy_coin_delay thy_coin_delay_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .merged_valid (merged.valid),
    .merged_time  (merged.single.time_ext),
    .prompt_ready (merged.prompt_ready),
    .delay_ready  (merged.delay_ready),
    .window       (cfg.window),
    .delay        (cfg.delay),
    .reload       (cfg.reload),
    .opener_valid (opener.valid),
    .opener_time  (opener.single.time_ext),
    .lined        (OPENER_W'(lined_q)),
    .queued       (queued_q),
    .queue_read   (queue_read),
    .queue_write  (queue_write),
    .pops         (OPENER_W'(pops)),
    .joins_head   (joins_head),
    .joins_new    (joins_new),
    .placed_time  (placed_time),
    .owed         (owed_q),
    .size         (size_q),
    .kept         (kept_q),
    .group_valid  (closed.valid),
    .group_ready  (closed.ready),
    .group_size   (closed.size),
    .group_count  (closed.count),
    .group_members(closed.members)
);
