// Histogrammer pending table

module thy_hist_rmw
  import thy_hist_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
          thy_hist_update_if.dst       update,
          thy_hist_mem_if.table_side   mem,
          thy_hist_count_if.table_side count
);

  localparam logic [LANE_COUNT_W-1:0] LANE_COUNT_MAX = '1;

  typedef logic [LANES-1:0][LANE_COUNT_W-1:0] counts_t;

  // Lowest set bit, with a prefix OR of logarithmic depth
  function automatic logic [PENDING-1:0] lowest_one(input logic [PENDING-1:0] bits);
    logic [PENDING-1:0] seen;
    seen = bits;
    for (int shift = 1; shift < int'(PENDING); shift = shift * 2) begin
      seen = seen | (seen << shift);
    end
    return bits & ~(seen << 1);
  endfunction

  // Number of the set bit of a one-hot vector
  function automatic logic [ENTRY_W-1:0] index_of(input logic [PENDING-1:0] onehot);
    logic [ENTRY_W-1:0] index;
    index = '0;
    for (int entry = 0; entry < int'(PENDING); entry++) begin
      if (onehot[entry]) begin
        index = index | ENTRY_W'(entry);
      end
    end
    return index;
  endfunction

  // Entries
  entry_state_e [PENDING-1:0]              state_q;
  logic         [PENDING-1:0][ WORD_W-1:0] tag_q;
  logic         [PENDING-1:0]              bank_q;
  counts_t      [PENDING-1:0]              counts_q;
  logic         [PENDING-1:0][TOTAL_W-1:0] count_sum_q;
  logic         [PENDING-1:0][TOTAL_W-1:0] kept_q;
  logic         [PENDING-1:0][TOTAL_W-1:0] saturated_q;

  logic                                    running_q;

  always_ff @(posedge clk) begin
    running_q <= rst_n;
  end

  // Lookup on the registered tags
  logic [PENDING-1:0] busy;
  logic [PENDING-1:0] match;
  logic [PENDING-1:0] lane_full;
  logic [PENDING-1:0] queued;
  logic [PENDING-1:0] free_onehot;
  logic [PENDING-1:0] hit_at;
  logic [PENDING-1:0] allocate_at;
  logic               hit;
  logic               blocked;
  logic               take;

  always_comb begin
    for (int entry = 0; entry < int'(PENDING); entry++) begin
      busy[entry] = (state_q[entry] != ENTRY_FREE);
      match[entry] = busy[entry] && (tag_q[entry] == update.update.word);
      lane_full[entry] = (counts_q[entry][update.update.lane] == LANE_COUNT_MAX);
      queued[entry] = (state_q[entry] == ENTRY_QUEUED);
    end
  end

  assign free_onehot = lowest_one(~busy);
  assign hit = |match;
  assign blocked = |(match & lane_full);

  // Wait on a full lane, a full table or a full read queue
  assign update.ready = (hit ? !blocked : ((|free_onehot) && mem.read_ready));
  assign take = update.valid && update.ready;
  assign hit_at = take ? match : '0;
  assign allocate_at = (take && !hit) ? free_onehot : '0;

  // Push the read in the cycle after the allocation, on this cycle's ready
  logic               read_push_q;
  logic [ENTRY_W-1:0] read_id_q;
  logic [ WORD_W-1:0] read_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_push_q <= 1'b0;
    end else begin
      read_push_q <= take && !hit;
    end
  end

  always_ff @(posedge clk) begin
    if (take && !hit) begin
      read_id_q   <= index_of(free_onehot);
      read_word_q <= update.update.word;
    end
  end

  assign mem.read_valid = read_push_q;
  assign mem.read_id = read_id_q;
  assign mem.read_word = read_word_q;

  assign count.binned = take;
  assign count.binned_bank = update.update.bank;
  assign count.binned_kind = update.update.kind;

  // Write issue, first stage
  logic [PENDING-1:0] after;
  logic [PENDING-1:0] pick_onehot;
  logic [PENDING-1:0] issue_at;
  logic [ENTRY_W-1:0] pick;
  logic [ENTRY_W-1:0] turn_q;
  logic               issue;

  always_comb begin
    for (int entry = 0; entry < int'(PENDING); entry++) begin
      after[entry] = (ENTRY_W'(entry) >= turn_q);
    end
  end

  assign pick_onehot = (|(queued & after)) ? lowest_one(queued & after) : lowest_one(queued);
  assign pick = index_of(pick_onehot);
  assign issue = mem.write_ready && (|queued);
  assign issue_at = issue ? pick_onehot : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else if (issue) begin
      turn_q <= (pick == ENTRY_W'(PENDING - 1)) ? '0 : pick + 1'b1;
    end
  end

  // Stage register
  logic                  stage_q;
  logic    [ENTRY_W-1:0] stage_entry_q;
  logic    [ WORD_W-1:0] stage_word_q;
  logic                  stage_bank_q;
  counts_t               stage_counts_q;
  logic    [TOTAL_W-1:0] stage_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q <= 1'b0;
    end else begin
      stage_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      stage_entry_q  <= pick;
      stage_word_q   <= tag_q[pick];
      stage_bank_q   <= bank_q[pick];
      stage_counts_q <= counts_q[pick];
      stage_sum_q    <= count_sum_q[pick];
    end
  end

  // Responses
  logic               r_take;
  logic               r_keep;
  logic [PENDING-1:0] r_at;
  logic [PENDING-1:0] b_at;

  // Hold R off while the second stage owns the RAM write port. Take rready
  // from flops only, because AXI allows no path from an input to an output.
  assign mem.rready = running_q && !stage_q;
  assign r_take = mem.rvalid && mem.rready;
  assign r_keep = r_take && !mem.rerror;

  always_comb begin
    for (int entry = 0; entry < int'(PENDING); entry++) begin
      r_at[entry] = r_take && (mem.rid == ENTRY_W'(entry));
      b_at[entry] = mem.bvalid && (mem.bid == ENTRY_W'(entry));
    end
  end

  // Data RAM
  logic [ DATA_W-1:0] kept_word;
  logic [ DATA_W-1:0] sum_word;
  logic               ram_write;
  logic [ENTRY_W-1:0] ram_write_addr;
  logic [ DATA_W-1:0] ram_write_data;

  assign ram_write = stage_q || r_keep;
  assign ram_write_addr = stage_q ? stage_entry_q : mem.rid;
  assign ram_write_data = stage_q ? sum_word : mem.rdata;

  thy_hist_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(PENDING)
  ) u_data (
      .clk       (clk),
      .write     (ram_write),
      .write_addr(ram_write_addr),
      .write_data(ram_write_data),
      .read      (issue),
      .read_addr (pick),
      .read_data (kept_word)
  );

  // Write issue, second stage
  logic [TOTAL_W-1:0] kept_total;
  logic [TOTAL_W-1:0] saturated_total;

  // Compare the taken count with the room left under BIN_MAX, so the totals
  // do not wait for the lane sum
  always_comb begin
    kept_total = '0;
    saturated_total = '0;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      logic [       BIN_W-1:0] kept_lane;
      logic [       BIN_W-1:0] room;
      logic [LANE_COUNT_W-1:0] room_short;
      logic [LANE_COUNT_W-1:0] taken;
      logic [LANE_COUNT_W-1:0] over;
      logic                    fits;

      kept_lane = kept_word[lane*BIN_W+:BIN_W];
      room = ~kept_lane;
      room_short = (|room[BIN_W-1:LANE_COUNT_W]) ? LANE_COUNT_MAX : room[LANE_COUNT_W-1:0];
      taken = stage_counts_q[lane];
      fits = (taken <= room_short);
      over = taken - room_short;

      sum_word[lane*BIN_W+:BIN_W] = fits ? kept_lane + BIN_W'(taken) : BIN_MAX;
      kept_total = kept_total + TOTAL_W'(fits ? taken : room_short);
      saturated_total = saturated_total + TOTAL_W'(fits ? '0 : over);
    end
  end

  assign mem.write_valid = stage_q;
  assign mem.write_id = stage_entry_q;
  assign mem.write_word = stage_word_q;
  assign mem.write_data = sum_word;

  // Entry states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= {PENDING{ENTRY_FREE}};
    end else begin
      for (int entry = 0; entry < int'(PENDING); entry++) begin
        if (allocate_at[entry]) begin
          state_q[entry] <= ENTRY_READING;
        end else if (issue_at[entry]) begin
          state_q[entry] <= ENTRY_WRITING;
        end else if (r_at[entry]) begin
          state_q[entry] <= mem.rerror ? ENTRY_FREE : ENTRY_QUEUED;
        end else if (b_at[entry]) begin
          if (!mem.berror && ((count_sum_q[entry] != '0) || hit_at[entry])) begin
            state_q[entry] <= ENTRY_QUEUED;
          end else begin
            state_q[entry] <= ENTRY_FREE;
          end
        end
      end
    end
  end

  // Tags, counts and write totals
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < int'(PENDING); entry++) begin
      if (allocate_at[entry]) begin
        tag_q[entry] <= update.update.word;
        bank_q[entry] <= update.update.bank;
        count_sum_q[entry] <= TOTAL_W'(1);
        for (int lane = 0; lane < int'(LANES); lane++) begin
          counts_q[entry][lane] <= LANE_COUNT_W'(update.update.lane == LANE_W'(lane));
        end
      end else if (issue_at[entry] || hit_at[entry]) begin
        count_sum_q[entry] <= (issue_at[entry] ? '0 : count_sum_q[entry]) + TOTAL_W'(hit_at[entry]);
        for (int lane = 0; lane < int'(LANES); lane++) begin
          counts_q[entry][lane] <= (issue_at[entry] ? '0 : counts_q[entry][lane])
              + LANE_COUNT_W'(hit_at[entry] && (update.update.lane == LANE_W'(lane)));
        end
      end

      if (allocate_at[entry] || b_at[entry]) begin
        kept_q[entry] <= '0;
        saturated_q[entry] <= '0;
      end else if (stage_q && (stage_entry_q == ENTRY_W'(entry))) begin
        kept_q[entry] <= kept_total;
        saturated_q[entry] <= saturated_total;
      end
    end
  end

  // Keep each count plus one in its own register
  // Synthesis folds a choice between a count and the count plus one into a
  // carry chain behind the late hit. The lost amounts choose between two
  // registers instead.
  logic [PENDING-1:0][TOTAL_W-1:0] count_plus_q;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < int'(PENDING); entry++) begin
      if (allocate_at[entry]) begin
        count_plus_q[entry] <= TOTAL_W'(2);
      end else if (issue_at[entry] || hit_at[entry]) begin
        count_plus_q[entry] <= (issue_at[entry] ? '0 : count_sum_q[entry])
            + TOTAL_W'(hit_at[entry]) + 1'b1;
      end
    end
  end

  // Retire events, in the cycle of the response
  logic r_error;
  logic b_okay;
  logic b_error;

  assign r_error = r_take && mem.rerror;
  assign b_okay = mem.bvalid && !mem.berror;
  assign b_error = mem.bvalid && mem.berror;

  // Check the head against the responding entries alone
  // A word has at most one busy entry, so the head is taken on the entry of a
  // response exactly when it matches that entry below the lane limit. This
  // keeps the table's ready and an adder off the path from the update to the
  // lost amounts, which missed setup at the unit's outputs.
  logic                read_hit;
  logic                write_hit;
  logic [RETIRE_W-1:0] lost_read_held;
  logic [RETIRE_W-1:0] lost_read_plus;
  logic [RETIRE_W-1:0] lost_write_held;
  logic [RETIRE_W-1:0] lost_write_plus;

  assign read_hit = update.valid && match[mem.rid] && !lane_full[mem.rid];
  assign write_hit = update.valid && match[mem.bid] && !lane_full[mem.bid];
  assign lost_read_held = count_sum_q[mem.rid];
  assign lost_read_plus = count_plus_q[mem.rid];

  // Add each entry's totals ahead of the B response's entry select
  logic [PENDING-1:0][RETIRE_W-1:0] write_held;
  logic [PENDING-1:0][RETIRE_W-1:0] write_plus;

  always_comb begin
    for (int entry = 0; entry < int'(PENDING); entry++) begin
      write_held[entry] = count_sum_q[entry] + kept_q[entry] + saturated_q[entry];
      write_plus[entry] = count_plus_q[entry] + kept_q[entry] + saturated_q[entry];
    end
  end

  assign lost_write_held = write_held[mem.bid];
  assign lost_write_plus = write_plus[mem.bid];

  assign count.written = b_okay;
  assign count.written_bank = bank_q[mem.bid];
  assign count.written_amount = kept_q[mem.bid];
  assign count.saturated = b_okay;
  assign count.saturated_bank = bank_q[mem.bid];
  assign count.saturated_amount = saturated_q[mem.bid];
  assign count.lost_read = r_error;
  assign count.lost_read_bank = bank_q[mem.rid];
  assign count.lost_read_amount = read_hit ? lost_read_plus : lost_read_held;
  assign count.lost_write = b_error;
  assign count.lost_write_bank = bank_q[mem.bid];
  assign count.lost_write_amount = write_hit ? lost_write_plus : lost_write_held;

  assign count.table_empty = !(|busy);

  // Increments held per bank
  always_comb begin
    count.table_held = '0;
    for (int entry = 0; entry < int'(PENDING); entry++) begin
      if (busy[entry]) begin
        count.table_held[bank_q[entry]] = count.table_held[bank_q[entry]]
            + OUTSTANDING_W'(count_sum_q[entry]) + OUTSTANDING_W'(kept_q[entry])
            + OUTSTANDING_W'(saturated_q[entry]);
      end
    end
    if (stage_q) begin
      count.table_held[stage_bank_q] = count.table_held[stage_bank_q] + OUTSTANDING_W'(stage_sum_q);
    end
  end

endmodule
