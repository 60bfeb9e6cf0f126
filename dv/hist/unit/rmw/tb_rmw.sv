// Pending table unit testbench

module tb_rmw;
  import thy_hist_pkg::*;

  localparam int unsigned LANE_COUNT_MAX = 255;
  localparam int unsigned EVENT_LAG = 3;
  localparam int unsigned DRAIN_LIMIT = 40000;
  localparam int unsigned HEAD_LIMIT = 20000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned PROGRESS_STEP = 20000;
  localparam int unsigned SWEEP = 8;

  // Event totals, per bank
  localparam int EVENT_PROMPT = 0;
  localparam int EVENT_DELAYED = 1;
  localparam int EVENT_WRITTEN = 2;
  localparam int EVENT_SATURATED = 3;
  localparam int EVENT_LOST_READ = 4;
  localparam int EVENT_LOST_WRITE = 5;
  localparam int EVENTS = 6;

  // Meetings and waits
  localparam int MEET_HIT_FIRST = 0;
  localparam int MEET_HIT_SECOND = 1;
  localparam int MEET_HIT_R_OKAY = 2;
  localparam int MEET_HIT_B_EMPTY = 3;
  localparam int MEET_HIT_R_ERROR = 4;
  localparam int MEET_HIT_B_ERROR = 5;
  localparam int MEET_R_WRITEBACK = 6;
  localparam int MEET_R_AND_B = 7;
  localparam int MEET_FULL_WAIT = 8;
  localparam int MEET_LANE_WAIT = 9;
  localparam int MEET_SATURATE = 10;
  localparam int MEET_ALL_SATURATED = 11;
  localparam int MEET_R_ERROR = 12;
  localparam int MEET_B_ERROR = 13;
  localparam int MEET_REQUEUE = 14;
  localparam int MEET_BACK_TO_BACK = 15;
  localparam int MEETINGS = 16;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [WORD_W+7:0] bin_key_t;

  typedef struct packed {
    bit                rst;
    bit                update_valid;
    bit                update_ready;
    update_t           update;
    bit                read_valid;
    bit                read_ready;
    int                read_id;
    word_t             read_word;
    bit                write_valid;
    bit                write_ready;
    int                write_id;
    word_t             write_word;
    logic [DATA_W-1:0] write_data;
    bit                rvalid;
    bit                rready;
    int                rid;
    logic [DATA_W-1:0] rdata;
    bit                rerror;
    bit                bvalid;
    int                bid;
    bit                berror;
  } snapshot_t;

  typedef struct {
    word_t  word;
    int     lane;
    bit     bank;
    bit     kind;
    longint not_before;
  } item_t;

  typedef struct {
    int                id;
    word_t             word;
    longint            due;
    bit                error;
    logic [DATA_W-1:0] data;
  } transaction_t;

  typedef struct {
    int     id;
    bit     error;
    longint not_before;
  } answer_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  thy_hist_update_if update ();
  thy_hist_mem_if mem ();
  thy_hist_count_if count ();

  thy_hist_rmw dut (
      .clk   (clk),
      .rst_n (rst_n),
      .update(update),
      .mem   (mem),
      .count (count)
  );

  always #1 clk = ~clk;

  // Run state
  int unsigned seed;
  int unsigned scale;
  logic [63:0] noise;
  longint cycle;
  longint drive_cycle;
  int errors;
  string test_name;
  longint reset_cycle;

  // Stimulus knobs
  int update_rate;
  bit auto_read;
  bit auto_write;
  int read_latency_min;
  int read_latency_max;
  int write_latency_min;
  int write_latency_max;
  int read_error_rate;
  int write_error_rate;
  int read_drop_rate;
  int write_drop_rate;
  int answer_rate;
  int read_capacity;
  int write_capacity;
  int accept_delay_max;
  longint read_hold_until;
  longint write_hold_until;
  bit read_hold;
  bit write_hold;

  // Update source
  item_t update_queue[$];
  bit update_busy;
  longint head_wait;

  // AXI side
  logic [DATA_W-1:0] memory[word_t];
  logic [DATA_W-1:0] baseline[word_t];
  longint ledger[bin_key_t];
  transaction_t read_outstanding[$];
  transaction_t write_outstanding[$];
  longint read_slots[$];
  longint write_slots[$];
  int word_busy[word_t];
  bit id_busy[PENDING];
  answer_t manual_r[$];
  answer_t manual_b[$];
  bit r_active;
  int r_id;
  bit read_ready_prev;
  bit read_ready_before;
  bit allow_read_wait;
  longint read_waits;
  bit write_ready_prev;
  bit r_wait_writeback;

  // Reference model of the table
  entry_state_e state[PENDING];
  word_t entry_word[PENDING];
  bit entry_bank[PENDING];
  int entry_count[PENDING][LANES];
  logic [DATA_W-1:0] entry_kept[PENDING];
  bit entry_read_sent[PENDING];
  bit entry_sent[PENDING];
  longint entry_fit[PENDING][LANES];
  longint entry_sat[PENDING][LANES];
  bit stage_valid;
  int stage_entry;
  int stage_taken[LANES];
  int rr_pointer;
  bit free_prev;
  int empty_late;

  // Event books
  longint expected[EVENTS][BANKS];
  longint observed[EVENTS][BANKS];
  longint history[8][EVENTS][BANKS];
  longint met[MEETINGS];
  longint updates_taken;
  longint writes_seen;
  longint reads_seen;
  longint extra_stalls;

  snapshot_t prev;
  bit prev_valid;
  bit in_reset;

  // Random numbers from a seeded xorshift generator
  function automatic logic [63:0] rand64();
    noise = noise ^ (noise << 13);
    noise = noise ^ (noise >> 7);
    noise = noise ^ (noise << 17);
    return noise;
  endfunction

  function automatic int rand_range(input int low, input int high);
    if (high <= low) return low;
    return low + int'(rand64() % 64'(high - low + 1));
  endfunction

  function automatic bit chance(input int per_mille);
    if (per_mille >= 1000) return 1'b1;
    if (per_mille <= 0) return 1'b0;
    return int'(rand64() % 64'd1000) < per_mille;
  endfunction

  function automatic logic [DATA_W-1:0] rand_data();
    return {rand64(), rand64()};
  endfunction

  function automatic void fail(input string event_name, input string want, input string seen);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $display("FAIL tb_rmw seed %0d cycle %0d test %s %s expected %s seen %s", seed, cycle,
               test_name, event_name, want, seen);
    end
  endfunction

  // Lane access
  function automatic longint lane_value(input logic [DATA_W-1:0] data, input int lane);
    return longint'(data[lane*BIN_W+:BIN_W]);
  endfunction

  function automatic bin_key_t bin_key(input word_t word, input int lane);
    return {word, 8'(lane)};
  endfunction

  // Start value of a word never touched, mostly small with some lanes near BIN_MAX
  function automatic logic [DATA_W-1:0] preset_word();
    logic [DATA_W-1:0] data;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [BIN_W-1:0] value;
      if (chance(60)) value = BIN_MAX - BIN_W'(rand_range(0, 40));
      else value = BIN_W'(rand_range(0, 5000));
      data[lane*BIN_W+:BIN_W] = value;
    end
    return data;
  endfunction

  function automatic logic [DATA_W-1:0] memory_word(input word_t word);
    if (!memory.exists(word)) begin
      memory[word]   = preset_word();
      baseline[word] = memory[word];
    end
    return memory[word];
  endfunction

  task automatic preset(input word_t word, input logic [DATA_W-1:0] data);
    memory[word]   = data;
    baseline[word] = data;
    for (int lane = 0; lane < LANES; lane++) ledger[bin_key(word, lane)] = 0;
  endtask

  function automatic word_t make_word(input bit bank, input int index);
    word_t word = word_t'(32'h00A0_0000 + index);
    word[WORD_W-1] = bank;
    return word;
  endfunction

  // Model queries
  function automatic bit all_free();
    for (int entry = 0; entry < PENDING; entry++) if (state[entry] != ENTRY_FREE) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int lookup(input word_t word);
    int found = -1;
    for (int entry = 0; entry < PENDING; entry++) begin
      if (state[entry] != ENTRY_FREE && entry_word[entry] == word) begin
        if (found >= 0)
          fail("lookup", "one entry per word", $sformatf(
               "entries %0d and %0d hold %h", found, entry, word));
        found = entry;
      end
    end
    return found;
  endfunction

  function automatic int busy_entries();
    int busy = 0;
    for (int entry = 0; entry < PENDING; entry++) if (state[entry] != ENTRY_FREE) busy++;
    return busy;
  endfunction

  function automatic int lowest_free();
    for (int entry = 0; entry < PENDING; entry++) if (state[entry] == ENTRY_FREE) return entry;
    return -1;
  endfunction

  function automatic int next_queued();
    for (int step = 0; step < PENDING; step++) begin
      int entry = (rr_pointer + step) % PENDING;
      if (state[entry] == ENTRY_QUEUED) return entry;
    end
    return -1;
  endfunction

  function automatic longint model_held(input int bank);
    longint sum = 0;
    for (int entry = 0; entry < PENDING; entry++) begin
      if (state[entry] == ENTRY_FREE || entry_bank[entry] != bank[0]) continue;
      for (int lane = 0; lane < LANES; lane++) begin
        sum += entry_count[entry][lane];
        if (stage_valid && stage_entry == entry) sum += stage_taken[lane];
        if (state[entry] == ENTRY_WRITING && entry_sent[entry]) begin
          sum += entry_fit[entry][lane] + entry_sat[entry][lane];
        end
      end
    end
    return sum;
  endfunction

  function automatic int count_sum(input int entry);
    int sum = 0;
    for (int lane = 0; lane < LANES; lane++) sum += entry_count[entry][lane];
    return sum;
  endfunction

  task automatic free_entry(input int entry);
    state[entry] = ENTRY_FREE;
    entry_read_sent[entry] = 1'b0;
    entry_sent[entry] = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      entry_count[entry][lane] = 0;
      entry_fit[entry][lane]   = 0;
      entry_sat[entry][lane]   = 0;
    end
  endtask

  task automatic model_reset();
    for (int entry = 0; entry < PENDING; entry++) free_entry(entry);
    stage_valid = 1'b0;
    stage_entry = 0;
    rr_pointer  = 0;
    free_prev   = 1'b1;
    empty_late  = 0;
    for (int kind = 0; kind < EVENTS; kind++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        expected[kind][bank] = 0;
        observed[kind][bank] = 0;
        for (int slot = 0; slot < 8; slot++) history[slot][kind][bank] = 0;
      end
    end
  endtask

  // AXI side forgets every transaction, as the memory slave shares the reset
  task automatic axi_reset();
    read_outstanding.delete();
    write_outstanding.delete();
    read_slots.delete();
    write_slots.delete();
    word_busy.delete();
    manual_r.delete();
    manual_b.delete();
    for (int id = 0; id < PENDING; id++) id_busy[id] = 1'b0;
    r_active = 1'b0;
    read_ready_prev = 1'b0;
    write_ready_prev = 1'b0;
    r_wait_writeback = 1'b0;
    update_busy = 1'b0;
    update_queue.delete();

    // Restart the books from the memory as it stands
    foreach (memory[word]) begin
      baseline[word] = memory[word];
      for (int lane = 0; lane < LANES; lane++) ledger[bin_key(word, lane)] = 0;
    end
  endtask

  // One cycle of the reference table, on the state at its start
  task automatic model_cycle(input snapshot_t s, input bit first_valid, input int first_id);
    int hit = -1;
    int allocate = -1;
    bit take = s.update_valid && s.update_ready;
    bit lost_hit = 1'b0;
    int second = -1;
    bit bank;

    // Look up the head on the registered tags
    if (take) begin
      hit = lookup(s.update.word);
      if (hit >= 0) begin
        if (entry_bank[hit] != s.update.bank) begin
          fail("lookup", $sformatf("bank %0d for word %h", entry_bank[hit], s.update.word),
               $sformatf("bank %0d", s.update.bank));
        end
        if (entry_count[hit][s.update.lane] >= LANE_COUNT_MAX) begin
          fail("update taken", $sformatf(
               "wait, entry %0d lane %0d at %0d", hit, s.update.lane, LANE_COUNT_MAX), "taken");
          take = 1'b0;
        end
      end else begin
        allocate = lowest_free();
        if (allocate < 0) begin
          fail("update taken", "wait on a full table", "taken");
          take = 1'b0;
        end
      end
    end

    // Add, saturate and send at the second stage
    if (s.write_valid) begin
      longint fit_sum = 0;
      longint sat_sum = 0;
      logic [DATA_W-1:0] sum_data;
      if (!stage_valid || stage_entry != s.write_id) begin
        fail("write", "a first stage in the cycle before", $sformatf(
             "write of entry %0d", s.write_id));
      end else begin
        second = stage_entry;
        for (int lane = 0; lane < LANES; lane++) begin
          longint sum = lane_value(entry_kept[second], lane) + stage_taken[lane];
          longint fit;
          if (sum > longint'(BIN_MAX)) begin
            entry_sat[second][lane] = sum - longint'(BIN_MAX);
            sum = longint'(BIN_MAX);
          end else begin
            entry_sat[second][lane] = 0;
          end
          fit = stage_taken[lane] - entry_sat[second][lane];
          entry_fit[second][lane] = fit;
          sum_data[lane*BIN_W+:BIN_W] = BIN_W'(sum);
          fit_sum += fit;
          sat_sum += entry_sat[second][lane];
        end
        if (s.write_data !== sum_data) begin
          fail($sformatf("write data of entry %0d word %h", second, s.write_word), $sformatf(
               "%h", sum_data), $sformatf("%h", s.write_data));
        end
        entry_kept[second] = sum_data;
        entry_sent[second] = 1'b1;
        if (sat_sum > 0) met[MEET_SATURATE]++;
        if (sat_sum > 0 && fit_sum == 0) met[MEET_ALL_SATURATED]++;
      end
      stage_valid = 1'b0;
    end

    // Take the counts at the first stage
    if (first_valid) begin
      int choice = next_queued();
      if (first_id >= PENDING || state[first_id] != ENTRY_QUEUED) begin
        fail("write issue", "an entry in write queued", $sformatf(
             "entry %0d in state %0d", first_id, (first_id < PENDING) ? int'(state[first_id]) : -1
             ));
      end else begin
        if (choice != first_id) begin
          fail("round robin", $sformatf("entry %0d from pointer %0d", choice, rr_pointer),
               $sformatf("entry %0d", first_id));
        end
        if (second >= 0) met[MEET_BACK_TO_BACK]++;
        stage_valid = 1'b1;
        stage_entry = first_id;
        for (int lane = 0; lane < LANES; lane++) begin
          stage_taken[lane] = entry_count[first_id][lane];
          entry_count[first_id][lane] = 0;
        end
        state[first_id] = ENTRY_WRITING;
        entry_sent[first_id] = 1'b0;
        rr_pointer = (first_id + 1) % PENDING;
      end
    end

    // Retire an R return
    if (s.rvalid && s.rready) begin
      int entry = s.rid;
      if (entry >= PENDING || state[entry] != ENTRY_READING || !entry_read_sent[entry]) begin
        fail("R return", "an entry with its read sent", $sformatf("entry %0d", entry));
      end else begin
        bank = entry_bank[entry];
        if (s.rerror) begin
          met[MEET_R_ERROR]++;
          lost_hit = lost_hit || (take && hit == entry);
          expected[EVENT_LOST_READ][bank] += count_sum(entry) + int'(take && hit == entry);
          for (int lane = 0; lane < LANES; lane++) begin
            ledger[bin_key(entry_word[entry], lane)] -= entry_count[entry][lane];
          end
          if (take && hit == entry) met[MEET_HIT_R_ERROR]++;
          free_entry(entry);
        end else begin
          if (take && hit == entry) met[MEET_HIT_R_OKAY]++;
          entry_kept[entry] = s.rdata;
          state[entry] = ENTRY_QUEUED;
        end
      end
    end

    // Retire a B return
    if (s.bvalid) begin
      int entry = s.bid;
      if (s.rvalid && s.rready) met[MEET_R_AND_B]++;
      if (entry >= PENDING || state[entry] != ENTRY_WRITING || !entry_sent[entry]) begin
        fail("B return", "an entry with its write sent", $sformatf("entry %0d", entry));
      end else begin
        bank = entry_bank[entry];
        if (s.berror) begin
          longint amount = count_sum(entry);
          met[MEET_B_ERROR]++;
          lost_hit = lost_hit || (take && hit == entry);
          for (int lane = 0; lane < LANES; lane++) begin
            amount += entry_fit[entry][lane] + entry_sat[entry][lane];
            ledger[bin_key(
                entry_word[entry], lane
            )] -= entry_count[entry][lane] + entry_fit[entry][lane] + entry_sat[entry][lane];
          end
          expected[EVENT_LOST_WRITE][bank] += amount + longint'(take && hit == entry);
          if (take && hit == entry) met[MEET_HIT_B_ERROR]++;
          free_entry(entry);
        end else begin
          bit busy = take && hit == entry;
          if (busy && count_sum(entry) == 0) met[MEET_HIT_B_EMPTY]++;
          for (int lane = 0; lane < LANES; lane++) begin
            expected[EVENT_WRITTEN][bank] += entry_fit[entry][lane];
            expected[EVENT_SATURATED][bank] += entry_sat[entry][lane];
            ledger[bin_key(entry_word[entry], lane)] -= entry_sat[entry][lane];
            entry_fit[entry][lane] = 0;
            entry_sat[entry][lane] = 0;
            if (entry_count[entry][lane] != 0) busy = 1'b1;
          end
          entry_sent[entry] = 1'b0;
          if (busy) begin
            met[MEET_REQUEUE]++;
            state[entry] = ENTRY_QUEUED;
          end else begin
            free_entry(entry);
          end
        end
      end
    end

    // Apply the head's update
    if (take) begin
      int lane = int'(s.update.lane);
      updates_taken++;
      expected[s.update.kind?EVENT_DELAYED : EVENT_PROMPT][s.update.bank]++;
      if (!memory.exists(s.update.word)) void'(memory_word(s.update.word));
      ledger[bin_key(s.update.word, lane)] += 1;
      if (lost_hit) begin
        ledger[bin_key(s.update.word, lane)] -= 1;
      end else if (hit >= 0) begin
        if (first_valid && hit == first_id) met[MEET_HIT_FIRST]++;
        if (second == hit) met[MEET_HIT_SECOND]++;
        entry_count[hit][lane]++;
      end else begin
        state[allocate] = ENTRY_READING;
        entry_word[allocate] = s.update.word;
        entry_bank[allocate] = s.update.bank;
        entry_read_sent[allocate] = 1'b0;
        entry_sent[allocate] = 1'b0;
        for (int other = 0; other < LANES; other++) entry_count[allocate][other] = 0;
        entry_count[allocate][lane] = 1;
      end
    end
  endtask

  // Sample one cycle before the edge
  function automatic snapshot_t sample ();
    snapshot_t s;
    s.rst = rst_n;
    s.update_valid = update.valid;
    s.update_ready = update.ready;
    s.update = update.update;
    s.read_valid = mem.read_valid;
    s.read_ready = mem.read_ready;
    s.read_id = int'(mem.read_id);
    s.read_word = mem.read_word;
    s.write_valid = mem.write_valid;
    s.write_ready = mem.write_ready;
    s.write_id = int'(mem.write_id);
    s.write_word = mem.write_word;
    s.write_data = mem.write_data;
    s.rvalid = mem.rvalid;
    s.rready = mem.rready;
    s.rid = int'(mem.rid);
    s.rdata = mem.rdata;
    s.rerror = mem.rerror;
    s.bvalid = mem.bvalid;
    s.bid = int'(mem.bid);
    s.berror = mem.berror;
    return s;
  endfunction

  function automatic int find_outstanding(ref transaction_t list[$], input int id);
    foreach (list[index]) if (list[index].id == id) return index;
    return -1;
  endfunction

  task automatic busy_word(input word_t word, input int delta);
    if (!word_busy.exists(word)) word_busy[word] = 0;
    word_busy[word] += delta;
  endtask

  // Take the pushes of one cycle, checking ownership and the ready rule
  task automatic axi_pushes(input snapshot_t s);
    if (s.read_valid) begin
      transaction_t transaction;
      reads_seen++;
      if (!s.read_ready && !read_ready_prev) begin
        fail("read push", "read_ready in this or the previous cycle", "both low");
      end
      if (read_slots.size() >= read_capacity) begin
        fail("read push", $sformatf("at most %0d queued", read_capacity), "overflow");
      end
      if (s.read_id >= PENDING || id_busy[s.read_id]) begin
        fail("read push", "an ID with nothing outstanding", $sformatf("ID %0d", s.read_id));
      end
      if (word_busy.exists(s.read_word) && word_busy[s.read_word] != 0) begin
        fail("ownership", $sformatf("nothing outstanding on word %h", s.read_word),
             "a read pushed on a busy word");
      end
      read_slots.push_back(cycle + rand_range(1, accept_delay_max));
      transaction.id = s.read_id;
      transaction.word = s.read_word;
      transaction.due = cycle + rand_range(read_latency_min, read_latency_max);
      transaction.error = chance(read_error_rate);
      transaction.data = '0;
      read_outstanding.push_back(transaction);
      busy_word(s.read_word, 1);
      if (s.read_id < PENDING) id_busy[s.read_id] = 1'b1;
    end
    if (s.write_valid) begin
      transaction_t transaction;
      writes_seen++;
      if (!s.write_ready && !write_ready_prev) begin
        fail("write push", "write_ready in this or the previous cycle", "both low");
      end
      if (write_slots.size() >= write_capacity) begin
        fail("write push", $sformatf("at most %0d queued", write_capacity), "overflow");
      end
      if (s.write_id >= PENDING || id_busy[s.write_id]) begin
        fail("write push", "an ID with nothing outstanding", $sformatf("ID %0d", s.write_id));
      end
      if (word_busy.exists(s.write_word) && word_busy[s.write_word] != 0) begin
        fail("ownership", $sformatf("nothing outstanding on word %h", s.write_word),
             "a write pushed on a busy word");
      end
      if (s.rready) begin
        fail("rready", "low in the write-back cycle", "high");
      end
      write_slots.push_back(cycle + rand_range(1, accept_delay_max));
      transaction.id = s.write_id;
      transaction.word = s.write_word;
      transaction.due = cycle + rand_range(write_latency_min, write_latency_max);
      transaction.error = chance(write_error_rate);
      transaction.data = s.write_data;
      write_outstanding.push_back(transaction);
      busy_word(s.write_word, 1);
      if (s.write_id < PENDING) id_busy[s.write_id] = 1'b1;
    end
    read_ready_before = read_ready_prev;
    read_ready_prev   = s.read_ready;
    write_ready_prev  = s.write_ready;
  endtask

  // Retire the responses of one cycle
  task automatic axi_responses(input snapshot_t s);
    if (s.rvalid && s.rready) begin
      int index = find_outstanding(read_outstanding, s.rid);
      r_active = 1'b0;
      if (index >= 0) begin
        busy_word(read_outstanding[index].word, -1);
        id_busy[s.rid] = 1'b0;
        read_outstanding.delete(index);
      end
    end
    if (s.bvalid) begin
      int index = find_outstanding(write_outstanding, s.bid);
      if (index >= 0) begin
        if (!s.berror) memory[write_outstanding[index].word] = write_outstanding[index].data;
        busy_word(write_outstanding[index].word, -1);
        id_busy[s.bid] = 1'b0;
        write_outstanding.delete(index);
      end
    end
  endtask

  // Checks on the state at the start of the sampled cycle
  task automatic check_cycle(input snapshot_t s, input bit after_reset);
    bit all_free_now = all_free();

    if (after_reset) begin
      if (s.read_valid || s.write_valid) fail("first cycle after reset", "no push", "a push");
      if (s.rready) fail("first cycle after reset", "rready low", "high");
    end

    // Check the head's wait rules
    if (s.update_valid && !after_reset) begin
      int hit = lookup(s.update.word);
      bit want;
      if (hit >= 0) want = entry_count[hit][s.update.lane] < LANE_COUNT_MAX;
      else want = lowest_free() >= 0;
      if (hit >= 0 && !want) met[MEET_LANE_WAIT]++;
      if (hit < 0 && !want) met[MEET_FULL_WAIT]++;
      if (hit < 0 && want && !s.update_ready && !(s.read_ready && read_ready_before)) begin
        read_waits++;
      end
      if (s.update_ready != want && !(allow_read_wait && hit < 0 && !s.update_ready &&
                                   !(s.read_ready && read_ready_before))) begin
        fail($sformatf(
             "update ready for word %h lane %0d (%s)",
             s.update.word,
             s.update.lane,
             (hit >= 0) ? $sformatf(
                 "hit on entry %0d in state %0d with count %0d",
                 hit,
                 int'(state[hit]),
                 entry_count[hit][s.update.lane]
             ) : $sformatf(
                 "miss, lowest free entry %0d, read_ready %0d%0d",
                 lowest_free(),
                 read_ready_before,
                 s.read_ready
             )
             ), $sformatf("%0d", want), $sformatf("%0d", s.update_ready));
      end
    end

    // Match the pushes to the model's entries
    if (s.read_valid && s.read_id < PENDING) begin
      if (state[s.read_id] != ENTRY_READING || entry_read_sent[s.read_id] ||
          entry_word[s.read_id] != s.read_word) begin
        fail("read push", $sformatf(
             "entry %0d reading word %h, read not sent", s.read_id, entry_word[s.read_id]),
             $sformatf("state %0d word %h", int'(state[s.read_id]), s.read_word));
      end
      entry_read_sent[s.read_id] = 1'b1;
    end
    if (s.write_valid && s.write_id < PENDING && entry_word[s.write_id] != s.write_word) begin
      fail($sformatf("write push of entry %0d", s.write_id), $sformatf(
           "word %h", entry_word[s.write_id]), $sformatf("word %h", s.write_word));
    end

    // Check that an R held by a write-back is taken next
    if (r_wait_writeback && s.rvalid && !s.write_valid && !s.rready) begin
      fail("R after write-back", "taken", "rready low");
    end
    if (r_wait_writeback && s.rvalid && s.rready) met[MEET_R_WRITEBACK]++;
    r_wait_writeback = s.rvalid && s.write_valid && !s.rready;
    if (s.rvalid && !s.rready && !s.write_valid && !after_reset) extra_stalls++;

    // Compare the held increments with the model and the events
    for (int bank = 0; bank < BANKS; bank++) begin
      longint held = longint'(count.table_held[bank]);
      longint books = observed[EVENT_PROMPT][bank] + observed[EVENT_DELAYED][bank] -
          observed[EVENT_WRITTEN][bank] - observed[EVENT_SATURATED][bank] -
          observed[EVENT_LOST_READ][bank] - observed[EVENT_LOST_WRITE][bank];
      if (held != model_held(bank)) begin
        fail($sformatf("table_held of bank %0d", bank), $sformatf("%0d", model_held(bank)),
             $sformatf("%0d", held));
      end
      if (held != books) begin
        fail($sformatf("identity of bank %0d", bank), $sformatf("binned less retired %0d", books),
             $sformatf("table_held %0d", held));
      end
    end

    // Check the empty flag, allowing one cycle of skew
    if (count.table_empty && !all_free_now && !free_prev) begin
      fail("table_empty", "0 with a busy entry", "1");
    end
    empty_late = (!count.table_empty && all_free_now) ? empty_late + 1 : 0;
    if (empty_late == 3) fail("table_empty", "1 with every entry free", "0");
    free_prev = all_free_now;
  endtask

  // Add the counted events of one cycle
  task automatic count_events();
    if (count.binned) observed[count.binned_kind?EVENT_DELAYED : EVENT_PROMPT][count.binned_bank]++;
    if (count.written)
      observed[EVENT_WRITTEN][count.written_bank] += longint'(count.written_amount);
    if (count.saturated) begin
      observed[EVENT_SATURATED][count.saturated_bank] += longint'(count.saturated_amount);
    end
    if (count.lost_read) begin
      observed[EVENT_LOST_READ][count.lost_read_bank] += longint'(count.lost_read_amount);
    end
    if (count.lost_write) begin
      observed[EVENT_LOST_WRITE][count.lost_write_bank] += longint'(count.lost_write_amount);
    end
  endtask

  function automatic string event_name(input int kind);
    case (kind)
      EVENT_PROMPT: return "binned prompt";
      EVENT_DELAYED: return "binned delayed";
      EVENT_WRITTEN: return "written";
      EVENT_SATURATED: return "saturated";
      EVENT_LOST_READ: return "lost_read";
      default: return "lost_write";
    endcase
  endfunction

  // Events may trail the model by EVENT_LAG cycles but never lead it
  task automatic check_events(input longint modelled);
    for (int kind = 0; kind < EVENTS; kind++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        history[modelled%8][kind][bank] = expected[kind][bank];
        if (observed[kind][bank] > expected[kind][bank]) begin
          fail($sformatf("%s of bank %0d", event_name(kind), bank), $sformatf(
               "at most %0d", expected[kind][bank]), $sformatf("%0d", observed[kind][bank]));
        end
        if (modelled - EVENT_LAG >= reset_cycle + 1 &&
            observed[kind][bank] < history[(modelled-EVENT_LAG)%8][kind][bank]) begin
          fail($sformatf("%s of bank %0d within %0d cycles", event_name(kind), bank, EVENT_LAG),
               $sformatf("%0d", history[(modelled-EVENT_LAG)%8][kind][bank]), $sformatf(
               "%0d", observed[kind][bank]));
        end
      end
    end
  endtask

  // Print one line per cycle of ports and model between +trace_from and +trace_to
  longint trace_from;
  longint trace_to;

  function automatic void trace(input snapshot_t s);
    string line;
    line = $sformatf("trace %0d rst %0d", cycle, s.rst);
    if (s.update_valid)
      line = {
        line, $sformatf(" upd %h/%0d ready %0d", s.update.word, s.update.lane, s.update_ready)
      };
    if (s.read_valid) line = {line, $sformatf(" read %0d %h", s.read_id, s.read_word)};
    if (s.write_valid) line = {line, $sformatf(" write %0d %h", s.write_id, s.write_word)};
    if (s.rvalid) line = {line, $sformatf(" R %0d err %0d rready %0d", s.rid, s.rerror, s.rready)};
    if (s.bvalid) line = {line, $sformatf(" B %0d err %0d", s.bid, s.berror)};
    line = {line, $sformatf(" rdy %0d%0d rr %0d |", s.read_ready, s.write_ready, rr_pointer)};
    for (int entry = 0; entry < PENDING && entry < 8; entry++) begin
      line = {line, $sformatf(" %0d:%0d", entry, int'(state[entry]))};
      if (state[entry] != ENTRY_FREE) line = {line, $sformatf("/%0d", count_sum(entry))};
    end
    $display("%s", line);
  endfunction

  always @(posedge clk) begin
    snapshot_t s;
    s = sample ();
    if (cycle >= trace_from && cycle <= trace_to) trace(s);
    if (!s.rst) begin

      // The first reset cycle still shows the state from before it
      if (in_reset && (s.read_valid || s.write_valid)) fail("reset", "no push", "a push");
      if (in_reset && s.rready) fail("reset", "rready low", "high");
      in_reset = 1'b1;
      model_reset();
      axi_reset();
      reset_cycle = cycle;
      prev_valid  = 1'b0;
    end else begin
      in_reset = 1'b0;
      axi_pushes(s);
      axi_responses(s);
      if (prev_valid) begin
        model_cycle(prev, s.write_valid, s.write_id);
        check_events(cycle - 1);
      end
      check_cycle(s, !prev_valid);
      count_events();
      if (s.update_valid && s.update_ready) update_busy = 1'b0;
      head_wait = (s.update_valid && !s.update_ready) ? head_wait + 1 : 0;
      if (head_wait == HEAD_LIMIT)
        fail("update head", "taken", $sformatf("waiting %0d cycles", HEAD_LIMIT));
      prev = s;
      prev_valid = 1'b1;
    end
    if (cycle % PROGRESS_STEP == 0 && cycle > 0) begin
      $display("tb_rmw: cycle %0d test %s updates %0d reads %0d writes %0d errors %0d", cycle,
               test_name, updates_taken, reads_seen, writes_seen, errors);
    end
    cycle++;
  end

  // Drive the inputs of the next cycle, between edges
  task automatic drive();
    drive_cycle = cycle;
    while (read_slots.size() > 0 && read_slots[0] <= drive_cycle) void'(read_slots.pop_front());
    while (write_slots.size() > 0 && write_slots[0] <= drive_cycle) void'(write_slots.pop_front());

    if (!rst_n || !prev_valid) begin
      update.valid = 1'b0;
      update.update = update_t'(rand64());
      mem.read_ready = 1'b0;
      mem.write_ready = 1'b0;
      mem.rvalid = 1'b0;
      mem.rid = ENTRY_W'(rand64());
      mem.rdata = rand_data();
      mem.rerror = 1'b0;
      mem.bvalid = 1'b0;
      mem.bid = ENTRY_W'(rand64());
      mem.berror = 1'b0;
      if (!rst_n) return;
    end

    // Present the update head
    if (!update_busy) begin
      if (prev_valid && update_queue.size() > 0 && update_queue[0].not_before <= drive_cycle &&
          chance(
              update_rate
          )) begin
        item_t item = update_queue.pop_front();
        update.valid = 1'b1;
        update.update.word = item.word;
        update.update.lane = LANE_W'(item.lane);
        update.update.bank = item.bank;
        update.update.kind = item.kind;
        update_busy = 1'b1;
      end else begin
        update.valid  = 1'b0;
        update.update = update_t'(rand64());
      end
    end
    if (!prev_valid) return;

    // Drive the request readies
    mem.read_ready = !(read_hold || drive_cycle < read_hold_until) && !chance(read_drop_rate) &&
        (read_capacity - read_slots.size() >= 2);
    mem.write_ready = !(write_hold || drive_cycle < write_hold_until) && !chance(write_drop_rate) &&
        (write_capacity - write_slots.size() >= 2);

    // Offer an R and hold it until taken
    if (!r_active) begin
      int pick = -1;
      bit error = 1'b0;
      if (auto_read && chance(answer_rate)) begin
        int due[$];
        foreach (read_outstanding[index])
        if (read_outstanding[index].due <= drive_cycle) due.push_back(index);
        if (due.size() > 0) begin
          pick  = due[rand_range(0, due.size()-1)];
          error = read_outstanding[pick].error;
        end
      end
      if (pick < 0) begin
        int chosen = -1;
        foreach (manual_r[index]) begin
          if (chosen < 0 && manual_r[index].not_before <= drive_cycle && find_outstanding(
                  read_outstanding, manual_r[index].id
              ) >= 0) begin
            chosen = index;
          end
        end
        if (chosen >= 0) begin
          pick  = find_outstanding(read_outstanding, manual_r[chosen].id);
          error = manual_r[chosen].error;
          manual_r.delete(chosen);
        end
      end
      if (pick >= 0) begin
        r_active = 1'b1;
        r_id = read_outstanding[pick].id;
        mem.rvalid = 1'b1;
        mem.rid = ENTRY_W'(r_id);
        mem.rerror = error;
        mem.rdata = error ? rand_data() : memory_word(read_outstanding[pick].word);
      end else begin
        mem.rvalid = 1'b0;
        mem.rid = ENTRY_W'(rand64());
        mem.rdata = rand_data();
        mem.rerror = 1'b0;
      end
    end

    // Offer a B, which is always taken
    begin
      int pick = -1;
      bit error = 1'b0;
      if (auto_write && chance(answer_rate)) begin
        int due[$];
        foreach (write_outstanding[index])
        if (write_outstanding[index].due <= drive_cycle) due.push_back(index);
        if (due.size() > 0) begin
          pick  = due[rand_range(0, due.size()-1)];
          error = write_outstanding[pick].error;
        end
      end
      if (pick < 0) begin
        int chosen = -1;
        foreach (manual_b[index]) begin
          if (chosen < 0 && manual_b[index].not_before <= drive_cycle && find_outstanding(
                  write_outstanding, manual_b[index].id
              ) >= 0) begin
            chosen = index;
          end
        end
        if (chosen >= 0) begin
          pick  = find_outstanding(write_outstanding, manual_b[chosen].id);
          error = manual_b[chosen].error;
          manual_b.delete(chosen);
        end
      end
      if (pick >= 0) begin
        mem.bvalid = 1'b1;
        mem.bid = ENTRY_W'(write_outstanding[pick].id);
        mem.berror = error;
      end else begin
        mem.bvalid = 1'b0;
        mem.bid = ENTRY_W'(rand64());
        mem.berror = 1'b0;
      end
    end
  endtask

  task automatic tick(input int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      drive();
    end
  endtask

  // Settings of a quiet, fast and faultless memory
  task automatic set_default();
    update_rate = 1000;
    auto_read = 1'b1;
    auto_write = 1'b1;
    read_latency_min = 2;
    read_latency_max = 6;
    write_latency_min = 2;
    write_latency_max = 6;
    read_error_rate = 0;
    write_error_rate = 0;
    read_drop_rate = 0;
    write_drop_rate = 0;
    answer_rate = 1000;
    read_capacity = 4;
    write_capacity = 4;
    accept_delay_max = 1;
    read_hold = 1'b0;
    write_hold = 1'b0;
    read_hold_until = 0;
    write_hold_until = 0;
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drive();
    tick(cycles - 1);
    @(negedge clk);
    rst_n = 1'b1;
    drive();
  endtask

  // Directed helpers
  task automatic send(input word_t word, input int lane, input bit kind = 1'b0,
                      input longint not_before = 0);
    item_t item;
    item.word = word;
    item.lane = lane;
    item.bank = word[WORD_W-1];
    item.kind = kind;
    item.not_before = not_before;
    update_queue.push_back(item);
  endtask

  task automatic wait_sent(input int limit = 2000);
    int waited = 0;
    while ((update_queue.size() > 0 || update_busy) && waited < limit) begin
      tick();
      waited++;
    end
    if (update_queue.size() > 0 || update_busy) fail("update queue", "sent", "still waiting");
  endtask

  task automatic wait_read(input word_t word, output int id, input int limit = 200);
    id = -1;
    for (int waited = 0; waited < limit && id < 0; waited++) begin
      foreach (read_outstanding[index])
      if (read_outstanding[index].word == word) id = read_outstanding[index].id;
      if (id < 0) tick();
    end
    if (id < 0) fail($sformatf("read of word %h", word), "pushed", "none");
  endtask

  task automatic wait_write(input word_t word, output int id, input int limit = 200);
    id = -1;
    for (int waited = 0; waited < limit && id < 0; waited++) begin
      foreach (write_outstanding[index])
      if (write_outstanding[index].word == word) id = write_outstanding[index].id;
      if (id < 0) tick();
    end
    if (id < 0) fail($sformatf("write of word %h", word), "pushed", "none");
  endtask

  task automatic wait_state(input int entry, input entry_state_e want, input int limit = 200);
    int waited = 0;
    while (state[entry] != want && waited < limit) begin
      tick();
      waited++;
    end
    if (state[entry] != want) begin
      fail($sformatf("entry %0d", entry), $sformatf("state %0d", int'(want)), $sformatf(
           "state %0d", int'(state[entry])));
    end
  endtask

  task automatic answer_read(input int id, input bit error = 1'b0, input longint not_before = 0);
    answer_t answer;
    answer.id = id;
    answer.error = error;
    answer.not_before = not_before;
    manual_r.push_back(answer);
  endtask

  task automatic answer_write(input int id, input bit error = 1'b0, input longint not_before = 0);
    answer_t answer;
    answer.id = id;
    answer.error = error;
    answer.not_before = not_before;
    manual_b.push_back(answer);
  endtask

  function automatic bit quiet();
    return update_queue.size() == 0 && !update_busy && all_free() && !stage_valid &&
        read_outstanding.size() == 0 && write_outstanding.size() == 0 && !r_active;
  endfunction

  // Answer everything until the table is empty, then compare every book
  task automatic drain();
    int waited = 0;
    auto_read = 1'b1;
    auto_write = 1'b1;
    read_hold = 1'b0;
    write_hold = 1'b0;
    read_hold_until = 0;
    write_hold_until = 0;
    update_rate = 1000;
    answer_rate = 1000;
    while (!quiet() && waited < DRAIN_LIMIT) begin
      tick();
      waited++;
    end
    if (!quiet()) begin
      string busy = "";
      for (int entry = 0; entry < PENDING; entry++) begin
        if (state[entry] != ENTRY_FREE)
          busy = {busy, $sformatf(" %0d:%0d", entry, int'(state[entry]))};
      end
      fail("drain", "every entry free", $sformatf(
           "after %0d cycles, entries%s, %0d reads %0d writes",
           waited,
           busy,
           read_outstanding.size(),
           write_outstanding.size()
           ));
      return;
    end
    tick(EVENT_LAG + 3);

    // Compare events, held counts and memory
    for (int kind = 0; kind < EVENTS; kind++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (observed[kind][bank] != expected[kind][bank]) begin
          fail($sformatf("%s of bank %0d after drain", event_name(kind), bank), $sformatf(
               "%0d", expected[kind][bank]), $sformatf("%0d", observed[kind][bank]));
        end
      end
    end
    if (!count.table_empty) fail("table_empty after drain", "1", "0");
    foreach (baseline[word]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        longint want = lane_value(baseline[word], lane) + ledger[bin_key(word, lane)];
        longint seen = lane_value(memory[word], lane);
        if (want != seen) begin
          fail($sformatf("memory word %h lane %0d", word, lane), $sformatf("%0d", want), $sformatf(
               "%0d", seen));
        end
      end
    end
  endtask

  // Test bookkeeping
  int tests_passed;
  int tests_failed;
  int test_errors;
  longint test_cycle;
  longint test_updates;
  longint test_met[MEETINGS];

  task automatic test_begin(input string name);
    test_name = name;
    test_errors = errors;
    test_cycle = cycle;
    test_updates = updates_taken;
    for (int point = 0; point < MEETINGS; point++) test_met[point] = met[point];
    set_default();
    $display("tb_rmw: test %s started at cycle %0d", name, cycle);
  endtask

  function automatic string meeting_name(input int point);
    case (point)
      MEET_HIT_FIRST: return "hit+first_stage";
      MEET_HIT_SECOND: return "hit+second_stage";
      MEET_HIT_R_OKAY: return "hit+R_okay";
      MEET_HIT_B_EMPTY: return "hit+B_okay_no_counts";
      MEET_HIT_R_ERROR: return "hit+R_error";
      MEET_HIT_B_ERROR: return "hit+B_error";
      MEET_R_WRITEBACK: return "R_in_write_back";
      MEET_R_AND_B: return "R_and_B";
      MEET_FULL_WAIT: return "full_wait";
      MEET_LANE_WAIT: return "lane_wait";
      MEET_SATURATE: return "saturate";
      MEET_ALL_SATURATED: return "all_saturated";
      MEET_R_ERROR: return "R_error";
      MEET_B_ERROR: return "B_error";
      MEET_REQUEUE: return "requeue";
      default: return "back_to_back";
    endcase
  endfunction

  task automatic test_end(input int unsigned targets = 0);
    string reached = "";
    drain();
    for (int point = 0; point < MEETINGS; point++) begin
      if (targets[point] && met[point] == test_met[point]) begin
        fail("coverage", $sformatf("%s reached", meeting_name(point)), "never");
      end
    end
    for (int point = 0; point < MEETINGS; point++) begin
      if (met[point] != test_met[point]) begin
        reached = {
          reached, $sformatf(" %s=%0d", meeting_name(point), met[point] - test_met[point])
        };
      end
    end
    $display("tb_rmw: test %s %0d cycles %0d updates, met%s", test_name, cycle - test_cycle,
             updates_taken - test_updates, reached);
    if (errors == test_errors) begin
      tests_passed++;
      $display("tb_rmw: test %s PASS", test_name);
    end else begin
      tests_failed++;
      $display("tb_rmw: test %s FAIL (%0d errors)", test_name, errors - test_errors);
    end
  endtask

  // Bring one word into write queued with a count on one lane, writes held
  task automatic queue_word(input word_t word, input int lane, output int id);
    write_hold = 1'b1;
    auto_read  = 1'b0;
    send(word, lane);
    wait_read(word, id);
    if (id < 0) return;
    answer_read(id);
    wait_state(id, ENTRY_QUEUED);
  endtask

  // A hit swept across the write issue, offsets 0 to SWEEP-1 from the release of write_ready
  task automatic test_hit_write_issue();
    test_begin("hit_write_issue");
    for (int offset = 0; offset < SWEEP; offset++) begin
      word_t word = make_word(0, 16 + offset);
      int id;
      longint start;
      queue_word(word, 1, id);
      start = cycle + 1;
      write_hold = 1'b0;
      write_hold_until = start;
      send(word, 1, 1'b0, start + offset);
      tick(SWEEP + 4);
      write_hold = 1'b0;
      drain();
    end
    test_end((1 << MEET_HIT_FIRST) | (1 << MEET_HIT_SECOND));
  endtask

  // A hit in the same cycle as the read's R, OKAY then error
  task automatic test_hit_r(input bit error);
    word_t word = make_word(0, error ? 40 : 32);
    int id;
    longint when;
    test_begin(error ? "hit_r_error" : "hit_r_okay");
    auto_read = 1'b0;
    send(word, 2);
    send(word, 3);
    wait_read(word, id);
    wait_sent();
    tick(2);
    when = cycle + 2;
    answer_read(id, error, when);
    send(word, 2, 1'b1, when);
    tick(4);
    test_end(1 << (error ? MEET_HIT_R_ERROR : MEET_HIT_R_OKAY));
  endtask

  // A hit in the same cycle as the write's B, OKAY with no counts then error
  task automatic test_hit_b(input bit error);
    word_t word = make_word(0, error ? 56 : 48);
    int id;
    longint when;
    test_begin(error ? "hit_b_error" : "hit_b_okay_empty");
    auto_write = 1'b0;
    send(word, 0);
    send(word, LANES - 1);
    wait_write(word, id);
    tick(3);
    when = cycle + 2;
    answer_write(id, error, when);
    send(word, 0, 1'b0, when);
    tick(4);
    test_end(1 << (error ? MEET_HIT_B_ERROR : MEET_HIT_B_EMPTY));
  endtask

  // An R offered in the write-back cycle waits one cycle
  task automatic test_r_write_back();
    test_begin("r_in_write_back");
    for (int offset = 0; offset < SWEEP; offset++) begin
      word_t written = make_word(0, 64 + 2 * offset);
      word_t read = make_word(0, 65 + 2 * offset);
      int write_id;
      int read_id;
      longint start;
      queue_word(written, 0, write_id);
      send(read, 0);
      wait_read(read, read_id);
      tick(2);
      start = cycle + 1;
      write_hold = 1'b0;
      write_hold_until = start;
      answer_read(read_id, 1'b0, start + offset);
      tick(SWEEP + 4);
      drain();
    end
    test_end((1 << MEET_R_WRITEBACK));
  endtask

  // R and B of two entries in one cycle
  task automatic test_r_and_b();
    word_t first = make_word(1, 80);
    word_t second = make_word(1, 81);
    int write_id;
    int read_id;
    longint when;
    test_begin("r_and_b_same_cycle");
    auto_write = 1'b0;
    send(first, 1);
    wait_write(first, write_id);
    auto_read = 1'b0;
    send(second, 1);
    wait_read(second, read_id);
    tick(3);
    when = cycle + 2;
    answer_read(read_id, 1'b0, when);
    answer_write(write_id, 1'b0, when);
    tick(4);
    test_end((1 << MEET_R_AND_B));
  endtask

  // Every entry reading, one more miss waits until an entry frees
  task automatic test_full_table();
    int ids[PENDING];
    test_begin("full_table");
    auto_read = 1'b0;
    for (int entry = 0; entry < PENDING; entry++)
      send(make_word(entry % 2, 100 + entry), entry % LANES);
    send(make_word(0, 100 + PENDING), 0);
    send(make_word(0, 100), 1);
    for (int entry = 0; entry < PENDING; entry++)
      wait_read(make_word(entry % 2, 100 + entry), ids[entry]);
    tick(20);
    if (!update_busy || update.update.word != make_word(0, 100 + PENDING)) begin
      fail("full table", "the miss waiting at the head", "taken");
    end
    answer_read(ids[PENDING/2], 1'b1);
    tick(20);
    if (state[PENDING/2] != ENTRY_READING || entry_word[PENDING/2] != make_word(
            0, 100 + PENDING
        )) begin
      fail("full table", $sformatf("entry %0d reallocated to the waiting miss", PENDING / 2),
           $sformatf("state %0d word %h", int'(state[PENDING/2]), entry_word[PENDING/2]));
    end
    test_end((1 << MEET_FULL_WAIT) | (1 << MEET_R_ERROR));
  endtask

  // A lane count at LANE_COUNT_MAX makes the next hit wait for the write issue
  task automatic test_lane_max();
    word_t word = make_word(1, 200);
    int id;
    test_begin("lane_count_max");
    auto_read = 1'b0;
    for (int hit = 0; hit < LANE_COUNT_MAX + 3; hit++) send(word, LANES - 1, hit[0]);
    wait_read(word, id);
    tick(LANE_COUNT_MAX + 20);
    if (entry_count[id][LANES-1] != LANE_COUNT_MAX || !update_busy) begin
      fail("lane count", $sformatf("%0d with the next hit waiting", LANE_COUNT_MAX), $sformatf(
           "%0d", entry_count[id][LANES-1]));
    end
    answer_read(id);
    test_end((1 << MEET_LANE_WAIT));
  endtask

  // Lanes preset near BIN_MAX, saturated increments counted at the B response
  task automatic test_saturation();
    word_t word = make_word(0, 300);
    logic [DATA_W-1:0] data = '0;
    int id;
    test_begin("saturation");
    data[0*BIN_W+:BIN_W] = BIN_MAX - 2;
    data[1*BIN_W+:BIN_W] = BIN_MAX;
    data[2*BIN_W+:BIN_W] = BIN_MAX - 7;
    data[3*BIN_W+:BIN_W] = 5;
    preset(word, data);
    auto_read  = 1'b0;
    auto_write = 1'b0;
    for (int hit = 0; hit < 5; hit++) send(word, 0);
    for (int hit = 0; hit < 3; hit++) send(word, 1);
    for (int hit = 0; hit < 2; hit++) send(word, 2);
    send(word, 3);
    wait_read(word, id);
    wait_sent();
    answer_read(id);
    wait_write(word, id);
    tick(40);
    answer_write(id);
    tick(4);
    for (int hit = 0; hit < 9; hit++) send(word, 2);
    auto_write = 1'b1;
    test_end((1 << MEET_SATURATE));
  endtask

  // Every increment of a write saturates, the entry holds until its B
  task automatic test_all_saturated();
    word_t word = make_word(1, 310);
    logic [DATA_W-1:0] data = '0;
    int id;
    test_begin("all_saturated");
    for (int lane = 0; lane < LANES; lane++) data[lane*BIN_W+:BIN_W] = BIN_MAX;
    preset(word, data);
    auto_write = 1'b0;
    for (int hit = 0; hit < 4; hit++) send(word, 0);
    send(word, 1);
    wait_write(word, id);
    tick(60);
    if (state[id] != ENTRY_WRITING) begin
      fail("all saturated", $sformatf("entry %0d writing until its B", id), $sformatf(
           "state %0d", int'(state[id])));
    end
    if (count.table_empty) fail("all saturated", "table not empty before the B", "empty");
    answer_write(id);
    test_end((1 << MEET_ALL_SATURATED));
  endtask

  // Misses take the lowest free entry
  task automatic test_lowest_free();
    int ids[4];
    test_begin("lowest_free");
    auto_read = 1'b0;
    for (int entry = 0; entry < 4; entry++) begin
      send(make_word(0, 400 + entry), 0);
      wait_read(make_word(0, 400 + entry), ids[entry]);
      if (ids[entry] != entry) begin
        fail("allocation", $sformatf("entry %0d", entry), $sformatf("entry %0d", ids[entry]));
      end
    end
    answer_read(ids[2], 1'b1);
    tick(4);
    answer_read(ids[1], 1'b1);
    tick(4);
    send(make_word(1, 410), 0);
    send(make_word(1, 411), 0);
    begin
      int id;
      wait_read(make_word(1, 410), id);
      if (id != 1) fail("allocation", "entry 1", $sformatf("entry %0d", id));
      wait_read(make_word(1, 411), id);
      if (id != 2) fail("allocation", "entry 2", $sformatf("entry %0d", id));
    end
    test_end((1 << MEET_R_ERROR));
  endtask

  // Round robin from a pointer left past entry 1
  task automatic test_round_robin();
    int ids  [4];
    int order[$];
    test_begin("round_robin");
    auto_read  = 1'b0;
    auto_write = 1'b0;
    for (int entry = 0; entry < 4; entry++) begin
      send(make_word(0, 500 + entry), entry % LANES);
      wait_read(make_word(0, 500 + entry), ids[entry]);
    end
    answer_read(ids[1]);
    wait_write(make_word(0, 501), ids[1]);
    answer_write(ids[1]);
    wait_state(1, ENTRY_FREE);
    write_hold = 1'b1;
    answer_read(ids[0]);
    answer_read(ids[2]);
    answer_read(ids[3]);
    wait_state(0, ENTRY_QUEUED);
    wait_state(2, ENTRY_QUEUED);
    wait_state(3, ENTRY_QUEUED);
    tick(2);
    write_hold = 1'b0;
    for (int waited = 0; waited < 100 && order.size() < 3; waited++) begin
      tick();
      if (prev.write_valid) order.push_back(prev.write_id);
    end
    if (order.size() != 3 || order[0] != 2 || order[1] != 3 || order[2] != 0) begin
      fail("round robin", "entries 2 3 0", $sformatf("%p", order));
    end
    auto_write = 1'b1;
    test_end();
  endtask

  // Random traffic on one setting of the memory
  task automatic run_random(input string name, input int cycles, input int pool,
                            input int errors_per_mille, input int drop, input int latency);
    test_begin(name);
    update_rate = rand_range(300, 1000);
    read_latency_min = 1;
    read_latency_max = latency;
    write_latency_min = 1;
    write_latency_max = latency;
    read_error_rate = errors_per_mille;
    write_error_rate = errors_per_mille;
    read_drop_rate = drop;
    write_drop_rate = drop;
    answer_rate = rand_range(500, 1000);
    read_capacity = rand_range(2, 8);
    write_capacity = rand_range(2, 8);
    accept_delay_max = rand_range(1, 6);
    $display("tb_rmw: test %s pool %0d errors %0d/1000 drops %0d/1000 latency 1..%0d rate %0d",
             name, pool, errors_per_mille, drop, latency, update_rate);
    for (int step = 0; step < cycles; step++) begin
      while (update_queue.size() < 4) begin
        bit bank = chance(500);
        send(make_word(bank, 1000 + rand_range(0, pool - 1)), rand_range(0, LANES - 1), chance(300
             ));
      end
      if (step % 2000 == 1000) begin
        read_hold_until  = cycle + rand_range(0, 60);
        write_hold_until = cycle + rand_range(0, 60);
      end
      tick();
    end
    if (updates_taken == test_updates) fail("random traffic", "updates taken", "none");
    test_end();
  endtask

  // Reset with transactions outstanding, then more traffic
  task automatic test_reset(input int cycles);
    test_begin("reset_mid_operation");
    read_latency_max = 20;
    write_latency_max = 20;
    answer_rate = 700;
    for (int step = 0; step < cycles; step++) begin
      while (update_queue.size() < 4)
      send(make_word(chance(500), 2000 + rand_range(0, 3 * PENDING)), rand_range(0, LANES - 1),
           chance(500));
      tick();
    end
    $display("tb_rmw: reset with %0d entries busy, %0d reads and %0d writes outstanding",
             busy_entries(), read_outstanding.size(), write_outstanding.size());
    apply_reset(3);
    for (int step = 0; step < cycles; step++) begin
      while (update_queue.size() < 4)
      send(make_word(chance(500), 2000 + rand_range(0, 3 * PENDING)), rand_range(0, LANES - 1),
           chance(500));
      tick();
    end
    test_end();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 4;
    allow_read_wait = 1'b1;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    noise = {32'h9E37_79B9, seed} ^ 64'h2545_F491_4F6C_DD1D;
    if (noise == 0) noise = 1;
    void'(rand64());
    cycle = 0;
    errors = 0;
    test_name = "reset";
    reset_cycle = 0;
    set_default();
    $display("tb_rmw: seed %0d PENDING %0d BIN_W %0d LANES %0d", seed, PENDING, BIN_W, LANES);
    apply_reset(4);
    tick(2);

    // Run the directed cases
    test_hit_write_issue();
    test_hit_r(1'b0);
    test_hit_r(1'b1);
    test_hit_b(1'b0);
    test_hit_b(1'b1);
    test_r_write_back();
    test_r_and_b();
    test_full_table();
    test_lane_max();
    test_saturation();
    test_all_saturated();
    test_lowest_free();
    test_round_robin();
    test_reset(500);

    // Run the random mixes
    run_random("random_hits", 5000 * scale, 3, 0, 0, 8);
    run_random("random_misses", 5000 * scale, 4 * PENDING, 0, 100, 30);
    run_random("random_errors", 5000 * scale, PENDING, 30, 200, 20);
    run_random("random_slow", 5000 * scale, PENDING / 2 + 1, 5, 500, 120);
    run_random("random_mixed", 5000 * scale, 2 * PENDING, 10, 50, 12);

    $display("tb_rmw: %0d cycles, %0d updates, %0d reads, %0d writes", cycle, updates_taken,
             reads_seen, writes_seen);
    $display(
        "tb_rmw: %0d cycles of R waiting outside write-back, %0d of a miss waiting on read_ready",
        extra_stalls, read_waits);
    $display("tb_rmw: %0d tests passed, %0d failed, %0d errors", tests_passed, tests_failed,
             errors);
    if (errors == 0 && tests_failed == 0) $display("tb_rmw PASS");
    else $display("tb_rmw FAIL");
    $finish;
  end

endmodule
