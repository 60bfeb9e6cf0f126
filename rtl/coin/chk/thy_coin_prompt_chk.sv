// Prompt unit checker

module thy_coin_prompt_chk
  import thy_coin_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    merged_valid,
    input logic    [   TIME_W-1:0] merged_time,
    input logic                    prompt_ready,
    input logic                    delay_ready,
    input logic    [ WINDOW_W-1:0] window,
    input logic                    open,
    input logic    [ MEMBER_W-1:0] size,
    input logic    [  GROUP_W-1:0] kept,
    input logic    [   TIME_W-1:0] opener_time,
    input logic                    opener_valid,
    input logic                    close,
    input logic    [ MEMBER_W-1:0] open_members,
    input logic                    group_valid,
    input logic                    group_ready,
    input logic    [ MEMBER_W-1:0] group_size,
    input logic    [  GROUP_W-1:0] group_count,
    input single_t [MAX_GROUP-1:0] group_members
);

  logic               take;
  logic               single_joins;
  logic [ TIME_W-1:0] join_offset;
  logic [GROUP_W-1:0] kept_expected;

  assign take = merged_valid && prompt_ready && delay_ready;
  assign single_joins = take && open && !close;
  assign join_offset = merged_time - opener_time;
  assign kept_expected = (size >= MEMBER_W'(MAX_GROUP)) ? GROUP_W'(MAX_GROUP) : GROUP_W'(size);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Open group
  a_kept_limit :
  assert property (kept <= GROUP_W'(MAX_GROUP))
  else $error("prompt group keeps more than MAX_GROUP members");

  a_kept_size :
  assert property (open |-> (size != '0) && (kept == kept_expected))
  else $error("prompt group kept count disagrees with its size");

  a_open_members :
  assert property (open_members == (open ? size : '0))
  else $error("open member level disagrees with the open group");

  a_join_window :
  assert property (single_joins |-> !join_offset[TIME_W-1] && (join_offset <= TIME_W'(window)))
  else $error("single joined a prompt group outside its window");

  a_opener_taken :
  assert property (opener_valid |-> take && (!open || close))
  else $error("opener pushed without a take that opens a group");

  // Closed group
  a_close_open :
  assert property (close |-> open)
  else $error("prompt close without an open group");

  a_group_stable :
  assert property (group_valid && !group_ready |=> group_valid && $stable(
      group_size
  ) && $stable(
      group_count
  ) && $stable(
      group_members
  ))
  else $error("closed prompt group changed while it waits for the pair unit");

  for (genvar member = 1; member < MAX_GROUP; member++) begin : g_member
    logic [TIME_W-1:0] offset;

    assign offset = group_members[member].time_ext - group_members[0].time_ext;

    a_member_window :
    assert property (group_valid && (GROUP_W'(member) < group_count) |->
        !offset[TIME_W-1] && (offset <= TIME_W'(window)))
    else $error("prompt group member %0d outside the window of its opener", member);
  end

endmodule

bind thy_coin_prompt thy_coin_prompt_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .merged_valid (merged.valid),
    .merged_time  (merged.single.time_ext),
    .prompt_ready (merged.prompt_ready),
    .delay_ready  (merged.delay_ready),
    .window       (cfg.window),
    .open         (open_q),
    .size         (size_q),
    .kept         (kept_q),
    .opener_time  (members_q[0].time_ext),
    .opener_valid (opener.valid),
    .close        (count.prompt_close),
    .open_members (count.open_members),
    .group_valid  (closed.valid),
    .group_ready  (closed.ready),
    .group_size   (closed.size),
    .group_count  (closed.count),
    .group_members(closed.members)
);
