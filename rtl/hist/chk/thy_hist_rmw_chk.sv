// Histogrammer pending table checker

module thy_hist_rmw_chk
  import thy_hist_pkg::*;
(
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic                                                             update_valid,
    input logic                                                             update_ready,
    input logic         [  WORD_W-1:0]                                      update_word,
    input logic         [  LANE_W-1:0]                                      update_lane,
    input logic                                                             update_bank,
    input logic                                                             read_valid,
    input logic                                                             read_ready,
    input logic         [ ENTRY_W-1:0]                                      read_id,
    input logic         [  WORD_W-1:0]                                      read_word,
    input logic                                                             write_valid,
    input logic                                                             write_ready,
    input logic         [ ENTRY_W-1:0]                                      write_id,
    input logic         [  WORD_W-1:0]                                      write_word,
    input logic                                                             rvalid,
    input logic                                                             rready,
    input logic         [ ENTRY_W-1:0]                                      rid,
    input logic                                                             bvalid,
    input logic         [ ENTRY_W-1:0]                                      bid,
    input logic                                                             binned,
    input logic                                                             binned_bank,
    input logic                                                             written,
    input logic                                                             written_bank,
    input logic         [RETIRE_W-1:0]                                      written_amount,
    input logic                                                             saturated,
    input logic                                                             saturated_bank,
    input logic         [RETIRE_W-1:0]                                      saturated_amount,
    input logic                                                             lost_read,
    input logic                                                             lost_read_bank,
    input logic         [RETIRE_W-1:0]                                      lost_read_amount,
    input logic                                                             lost_write,
    input logic                                                             lost_write_bank,
    input logic         [RETIRE_W-1:0]                                      lost_write_amount,
    input logic                                                             table_empty,
    input logic         [   BANKS-1:0][OUTSTANDING_W-1:0]                   table_held,
    input entry_state_e [ PENDING-1:0]                                      state,
    input logic         [ PENDING-1:0][       WORD_W-1:0]                   tag,
    input logic         [ PENDING-1:0]                                      bank,
    input logic         [ PENDING-1:0][        LANES-1:0][LANE_COUNT_W-1:0] counts,
    input logic         [ PENDING-1:0][      TOTAL_W-1:0]                   count_sum
);

  localparam int unsigned BALANCE_W = 32;
  localparam logic [LANE_COUNT_W-1:0] LANE_COUNT_MAX = '1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Follow reset and the readies
  logic running_q;
  logic read_ready_q;
  logic write_ready_q;

  always_ff @(posedge clk) begin
    running_q <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ready_q  <= 1'b0;
      write_ready_q <= 1'b0;
    end else begin
      read_ready_q  <= read_ready;
      write_ready_q <= write_ready;
    end
  end

  // Look up the head independently
  logic [PENDING-1:0] busy;
  logic [PENDING-1:0] match;
  logic [PENDING-1:0] full;
  logic               want;
  logic               duplicate;

  always_comb begin
    for (int entry = 0; entry < int'(PENDING); entry++) begin
      busy[entry]  = (state[entry] != ENTRY_FREE);
      match[entry] = busy[entry] && (tag[entry] == update_word);
      full[entry]  = (counts[entry][update_lane] == LANE_COUNT_MAX);
    end
    if (|match) begin
      want = !(|(match & full));
    end else begin
      want = !(&busy) && read_ready;
    end
  end

  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < int'(PENDING); first++) begin
      for (int second = first + 1; second < int'(PENDING); second++) begin
        if (busy[first] && busy[second] && (tag[first] == tag[second])) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  a_one_entry_per_word :
  assert property (!duplicate)
  else $error("two busy entries hold one word");

  // Check the waits of the head
  a_no_take_at_limit :
  assert property (update_valid && update_ready |-> !(|(match & full)))
  else $error("update taken on a lane count at %0d", LANE_COUNT_MAX);

  a_no_take_while_full :
  assert property (update_valid && update_ready && !(|match) |-> !(&busy))
  else $error("miss taken with every entry busy");

  a_ready_as_specified :
  assert property (running_q && update_valid |-> update_ready == want)
  else $error("update ready %0b where the table rules give %0b", update_ready, want);

  a_hit_same_bank :
  assert property (update_valid && update_ready && (|match) |-> (|(match & bank)) == update_bank)
  else $error("update hits an entry of the other bank");

  // Check the pushes against the readies and the entry states
  a_read_push_ready :
  assert property (read_valid |-> read_ready_q)
  else $error("read pushed without read_ready in the allocation cycle");

  a_write_push_ready :
  assert property (write_valid |-> write_ready || write_ready_q)
  else $error("write pushed without write_ready in this or the previous cycle");

  a_read_push_reading :
  assert property (read_valid |-> state[read_id] == ENTRY_READING && tag[read_id] == read_word)
  else $error("read of entry %0d pushed in state %s", read_id, state[read_id].name());

  a_read_push_follows_miss :
  assert property (update_valid && update_ready && !(|match) |=> read_valid)
  else $error("miss taken without a read push in the next cycle");

  a_write_push_writing :
  assert property (write_valid |-> state[write_id] == ENTRY_WRITING && tag[write_id] == write_word)
  else $error("write of entry %0d pushed in state %s", write_id, state[write_id].name());

  a_r_reading :
  assert property (rvalid && rready |-> state[rid] == ENTRY_READING)
  else $error("R taken for entry %0d in state %s", rid, state[rid].name());

  a_b_writing :
  assert property (bvalid |-> state[bid] == ENTRY_WRITING)
  else $error("B for entry %0d in state %s", bid, state[bid].name());

  // Check rready against the write-back and reset
  a_rready_write_back :
  assert property (write_valid |-> !rready)
  else $error("rready high in a write-back cycle");

  a_rready_after_reset :
  assert property (!running_q |-> !rready && !read_valid && !write_valid)
  else $error("rready or a push in the first cycle after reset");

  // Check the entries
  for (genvar entry = 0; entry < PENDING; entry++) begin : g_entry
    logic [TOTAL_W-1:0] sum;

    always_comb begin
      sum = '0;
      for (int lane = 0; lane < int'(LANES); lane++) begin
        sum = sum + TOTAL_W'(counts[entry][lane]);
      end
    end

    a_reading_until_r :
    assert property (state[entry] == ENTRY_READING && !(rvalid && rready && rid == ENTRY_W'(entry))
                     |=> state[entry] == ENTRY_READING)
    else $error("entry %0d left reading without its R", entry);

    a_writing_until_b :
    assert property (state[entry] == ENTRY_WRITING && !(bvalid && bid == ENTRY_W'(entry))
                     |=> state[entry] == ENTRY_WRITING)
    else $error("entry %0d left writing without its B", entry);

    a_count_sum :
    assert property (busy[entry] |-> count_sum[entry] == sum)
    else $error("entry %0d count sum %0d differs from its lanes %0d", entry, count_sum[entry], sum);
  end

  // Check the held increments against the counted events
  logic signed [BANKS-1:0][BALANCE_W-1:0] balance_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      balance_q <= '0;
    end else begin
      for (int index = 0; index < int'(BANKS); index++) begin
        balance_q[index] <= balance_q[index]
            + BALANCE_W'(binned && (int'(binned_bank) == index))
            - ((written && (int'(written_bank) == index)) ? BALANCE_W'(written_amount) : '0)
            - ((saturated && (int'(saturated_bank) == index)) ? BALANCE_W'(saturated_amount) : '0)
            - ((lost_read && (int'(lost_read_bank) == index)) ? BALANCE_W'(lost_read_amount) : '0)
            - ((lost_write && (int'(lost_write_bank) == index)) ?
                BALANCE_W'(lost_write_amount) : '0);
      end
    end
  end

  for (genvar index = 0; index < BANKS; index++) begin : g_bank
    a_held_balance :
    assert property (running_q |-> BALANCE_W'(table_held[index]) == balance_q[index])
    else
      $error(
          "bank %0d table_held %0d differs from binned less retired %0d",
          index,
          table_held[index],
          balance_q[index]
      );

    a_held_not_negative :
    assert property (!balance_q[index][BALANCE_W-1])
    else $error("bank %0d retired more increments than it binned", index);
  end

  a_empty_means_free :
  assert property (table_empty |-> !(|busy))
  else $error("table_empty with a busy entry");

endmodule

bind thy_hist_rmw thy_hist_rmw_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .update_valid     (update.valid),
    .update_ready     (update.ready),
    .update_word      (update.update.word),
    .update_lane      (update.update.lane),
    .update_bank      (update.update.bank),
    .read_valid       (mem.read_valid),
    .read_ready       (mem.read_ready),
    .read_id          (mem.read_id),
    .read_word        (mem.read_word),
    .write_valid      (mem.write_valid),
    .write_ready      (mem.write_ready),
    .write_id         (mem.write_id),
    .write_word       (mem.write_word),
    .rvalid           (mem.rvalid),
    .rready           (mem.rready),
    .rid              (mem.rid),
    .bvalid           (mem.bvalid),
    .bid              (mem.bid),
    .binned           (count.binned),
    .binned_bank      (count.binned_bank),
    .written          (count.written),
    .written_bank     (count.written_bank),
    .written_amount   (count.written_amount),
    .saturated        (count.saturated),
    .saturated_bank   (count.saturated_bank),
    .saturated_amount (count.saturated_amount),
    .lost_read        (count.lost_read),
    .lost_read_bank   (count.lost_read_bank),
    .lost_read_amount (count.lost_read_amount),
    .lost_write       (count.lost_write),
    .lost_write_bank  (count.lost_write_bank),
    .lost_write_amount(count.lost_write_amount),
    .table_empty      (count.table_empty),
    .table_held       (count.table_held),
    .state            (state_q),
    .tag              (tag_q),
    .bank             (bank_q),
    .counts           (counts_q),
    .count_sum        (count_sum_q)
);
