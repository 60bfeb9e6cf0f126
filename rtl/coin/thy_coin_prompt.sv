// Prompt coincidence groups

module thy_coin_prompt
  import thy_coin_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          thy_coin_cfg_if.dst       cfg,
          thy_coin_merged_if.prompt merged,
          thy_coin_opener_if.src    opener,
          thy_coin_accept_if.src    accept,
          thy_coin_record_if.src    record,
          thy_coin_count_if.prompt  count
);

  localparam logic [MEMBER_W-1:0] SIZE_LIMIT = '1;

  // True when time_a lies after time_b on the wrapped time line
  function automatic logic is_after(input logic [TIME_W-1:0] time_a,
                                    input logic [TIME_W-1:0] time_b);
    logic [TIME_W-1:0] difference;
    difference = time_a - time_b;
    return !difference[TIME_W-1] && (time_a != time_b);
  endfunction

  // Open group
  logic                    open_q;
  logic    [   TIME_W-1:0] window_end_q;
  logic    [ MEMBER_W-1:0] size_q;
  logic    [  GROUP_W-1:0] kept_q;
  single_t [MAX_GROUP-1:0] members_q;

  // Closed group towards the pair unit
  thy_coin_group_if closed ();
  logic pairs_refused;
  logic pairs_busy;

  // Decide the close
  logic single_after;
  logic bound_after;
  logic lone;
  logic close_due;
  logic close;
  logic take;
  logic open_next;
  logic single_joins;

  assign single_after        = is_after(merged.single.time_ext, window_end_q);
  assign bound_after         = is_after(merged.bound, window_end_q);
  assign lone                = size_q == MEMBER_W'(1);

  // A presented single after the window closes the group before it is taken, because every
  // later single lies after it as well
  assign close_due           = open_q && (bound_after || (merged.valid && single_after));
  assign close               = close_due && (lone || closed.ready);

  // Hold the stream only while a group that needs the pair unit waits for it
  assign merged.prompt_ready = !(open_q && !lone && !closed.ready);

  assign take                = merged.valid && merged.prompt_ready && merged.delay_ready;
  assign open_next           = take && (!open_q || close_due);
  assign single_joins        = take && open_q && !close_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      size_q <= '0;
      kept_q <= '0;
    end else if (open_next) begin
      open_q <= 1'b1;
      size_q <= MEMBER_W'(1);
      kept_q <= GROUP_W'(1);
    end else if (close) begin
      open_q <= 1'b0;
    end else if (single_joins) begin
      if (size_q != SIZE_LIMIT) begin
        size_q <= size_q + 1'b1;
      end
      if (kept_q != GROUP_W'(MAX_GROUP)) begin
        kept_q <= kept_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_next) begin
      window_end_q <= merged.single.time_ext + TIME_W'(cfg.window);
    end
  end

  // Keep the first members
  always_ff @(posedge clk) begin
    for (int member = 0; member < MAX_GROUP; member++) begin
      if ((open_next && (member == 0)) || (single_joins && (kept_q == GROUP_W'(member)))) begin
        members_q[member] <= merged.single;
      end
    end
  end

  // Hand the closed group over
  assign closed.valid   = close_due && !lone;
  assign closed.kind    = KIND_PROMPT;
  assign closed.size    = size_q;
  assign closed.count   = kept_q;
  assign closed.members = members_q;

  thy_coin_pairs u_pairs (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .group  (closed),
      .accept (accept),
      .record (record),
      .refused(pairs_refused),
      .busy   (pairs_busy)
  );

  // Push every opener towards the delayed unit
  assign opener.valid  = open_next;
  assign opener.single = merged.single;

  // Counts
  assign count.prompt_close   = close;
  assign count.prompt_size    = size_q;
  assign count.open_members   = open_q ? size_q : '0;
  assign count.prompt_refused = pairs_refused;
  assign count.prompt_busy    = open_q || pairs_busy;

endmodule
