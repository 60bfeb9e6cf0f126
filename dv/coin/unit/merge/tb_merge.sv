// Merge tree unit testbench

module tb_merge;
  import thy_coin_pkg::*;

  // Time base and limits
  localparam logic [TIME_W-1:0] TICK = 40'd16;
  localparam logic [TIME_W-1:0] START_TIME = 40'hFF_FFF0_0000;
  localparam int unsigned SETTLE = TREE_DEPTH + 2;
  localparam int unsigned STALL_LIMIT = 2 * TREE_DEPTH + 8;
  localparam int unsigned LATENCY_BUDGET = 2 * TREE_DEPTH + 6;
  localparam int unsigned RATE_KEYS = 10000;
  localparam real RATE_TARGET = 0.95;
  localparam int unsigned DRAIN_LIMIT = 60000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned PROGRESS_STEP = 25000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  thy_coin_leaf_if leaf ();
  thy_coin_payload_if payload ();
  thy_coin_merged_if merged ();
  thy_coin_count_if count ();

  thy_coin_merge dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .leaf   (leaf),
      .payload(payload),
      .merged (merged),
      .count  (count)
  );

  always #1 clk = ~clk;

  // Run state
  int unsigned seed;
  int unsigned scale;
  logic [63:0] noise;
  longint cycle;
  int errors;
  string phase_name;

  // Every key of every stream, in stream order, from generation to take
  logic [TIME_W-1:0] key_time[N_STREAMS][$];
  payload_t key_payload[N_STREAMS][$];
  longint key_seen[N_STREAMS][$];
  int generated[N_STREAMS];
  int entered[N_STREAMS];
  int popped[N_STREAMS];
  int read_count[N_STREAMS];
  int taken[N_STREAMS];
  logic [TIME_W-1:0] floor_time[N_STREAMS];
  logic [TIME_W-1:0] last_time[N_STREAMS];
  logic [TIME_W-1:0] entered_time[N_STREAMS];
  bit entered_valid[N_STREAMS];
  longint bound_change[N_STREAMS];
  payload_t ram[N_STREAMS][STREAM_DEPTH];
  logic [TIME_W-1:0] now_time;

  // Stimulus settings of the running phase
  bit generating;
  int rate[N_STREAMS];
  int pending_cap;
  int lag_max;
  int floor_lag;
  int grid;
  int tie_rate;
  int same_rate;
  int enter_rate;
  int prompt_rate;
  int delay_rate;
  bit manual[N_STREAMS];
  logic [TIME_W-1:0] manual_floor[N_STREAMS];
  bit reload_request;
  logic [TIME_W-1:0] reload_now;

  // Reference state
  bit last_take_valid;
  logic [TIME_W-1:0] last_take_time;
  int last_take_stream;
  longint reload_cycle;
  int stall_cycles;
  longint total_generated;
  longint total_taken;
  longint total_lost;
  longint in_tree;
  longint max_in_tree;
  longint latency_min;
  longint latency_max;
  longint latency_sum;
  longint latency_count;
  longint last_latency;

  // Random numbers from a seeded xorshift generator
  function automatic logic [63:0] rand64();
    noise = noise ^ (noise << 13);
    noise = noise ^ (noise >> 7);
    noise = noise ^ (noise << 17);
    return noise;
  endfunction

  function automatic int unsigned rand_below(input int unsigned limit);
    if (limit == 0) return 0;
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic bit chance(input int per_mille);
    return rand_below(1000) < per_mille;
  endfunction

  // Order of the specification: signed time difference, then stream number
  function automatic bit time_less(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic signed [TIME_W-1:0] gap;
    gap = $signed(b - a);
    return gap > 0;
  endfunction

  function automatic bit key_less(input logic [TIME_W-1:0] time_a, input int stream_a,
                                  input logic [TIME_W-1:0] time_b, input int stream_b);
    return time_less(time_a, time_b) || ((time_a == time_b) && (stream_a < stream_b));
  endfunction

  function automatic logic [TIME_W-1:0] time_max(input logic [TIME_W-1:0] a,
                                                 input logic [TIME_W-1:0] b);
    return time_less(a, b) ? b : a;
  endfunction

  function automatic logic [TIME_W-1:0] time_min(input logic [TIME_W-1:0] a,
                                                 input logic [TIME_W-1:0] b);
    return time_less(b, a) ? b : a;
  endfunction

  task automatic fail(input string event_name, input string expected, input string seen);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $display("FAIL tb_merge seed %0d cycle %0d phase %s %s expected %s seen %s", seed, cycle,
               phase_name, event_name, expected, seen);
    end
  endtask

  // Reference checks of one cycle, on the state at its start
  task automatic check_read(input int stream, input int slot);
    logic [TIME_W-1:0] read_time;
    if (stream >= N_STREAMS) begin
      fail("payload read", "stream below N_STREAMS", $sformatf("stream %0d", stream));
      return;
    end
    if (read_count[stream] >= popped[stream]) begin
      fail("payload read", $sformatf("a key of stream %0d in the tree", stream), "none popped");
      return;
    end
    if (slot != read_count[stream] % STREAM_DEPTH) begin
      fail($sformatf("payload read of stream %0d", stream), $sformatf(
           "slot %0d", read_count[stream] % STREAM_DEPTH), $sformatf("slot %0d", slot));
    end
    read_time = key_time[stream][read_count[stream]];

    // No other stream may still deliver an earlier key
    for (int other = 0; other < N_STREAMS; other++) begin
      logic [TIME_W-1:0] limit;
      if (other == stream) continue;
      limit = (read_count[other] < entered[other]) ? key_time[other][read_count[other]] :
          floor_time[other];
      if (!key_less(read_time, stream, limit, other)) begin
        fail($sformatf("early release of stream %0d key %0d", stream, read_count[stream]),
             $sformatf("stream %0d bound or key above %h", other, read_time), $sformatf("%h", limit
             ));
      end
    end
  endtask

  task automatic check_take(input single_t single);
    int stream = int'(single.stream);
    int index;
    if (stream >= N_STREAMS || taken[stream] >= read_count[stream]) begin
      fail("take", "a key that was read", $sformatf("stream %0d with none read", stream));
      return;
    end
    index = taken[stream];
    if (single.time_ext != key_time[stream][index]) begin
      fail($sformatf("take of stream %0d key %0d time", stream, index), $sformatf(
           "%h", key_time[stream][index]), $sformatf("%h", single.time_ext));
    end
    if (single.payload != key_payload[stream][index]) begin
      fail($sformatf("take of stream %0d key %0d payload", stream, index), $sformatf(
           "%h", key_payload[stream][index]), $sformatf("%h", single.payload));
    end
    if (last_take_valid && key_less(
            single.time_ext, stream, last_take_time, last_take_stream
        )) begin
      fail("merged order", $sformatf("after %h stream %0d", last_take_time, last_take_stream),
           $sformatf("%h stream %0d", single.time_ext, stream));
    end
    last_take_valid = 1'b1;
    last_take_time = single.time_ext;
    last_take_stream = stream;

    // Latency from the first cycle in the leaf
    last_latency = cycle - key_seen[stream][index];
    latency_min = (last_latency < latency_min) ? last_latency : latency_min;
    latency_max = (last_latency > latency_max) ? last_latency : latency_max;
    latency_sum += last_latency;
    latency_count++;
  endtask

  task automatic check_bound(input logic [TIME_W-1:0] bound);
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      logic [TIME_W-1:0] limit;
      limit = (taken[stream] < entered[stream]) ? key_time[stream][taken[stream]] :
          floor_time[stream];
      if (time_less(limit, bound)) begin
        fail("closing bound", $sformatf("at most %h (stream %0d)", limit, stream), $sformatf(
             "%h", bound));
      end
    end
  endtask

  // Count cycles in which the first key in merged order is releasable and nothing leaves
  task automatic check_progress(input bit take);
    int first = -1;
    bit releasable;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (taken[stream] < generated[stream]) begin
        if (first < 0 || key_less(
                key_time[stream][taken[stream]], stream, key_time[first][taken[first]], first
            )) begin
          first = stream;
        end
      end
    end
    releasable = (first >= 0) && (taken[first] < entered[first]);
    if (releasable) begin
      for (int other = 0; other < N_STREAMS; other++) begin
        if (other != first && taken[other] >= entered[other] && !key_less(
                key_time[first][taken[first]], first, floor_time[other], other
            )) begin
          releasable = 1'b0;
        end
      end
    end
    if (take || !releasable || (merged.valid && !(merged.prompt_ready && merged.delay_ready))) begin
      stall_cycles = 0;
    end else begin
      stall_cycles++;
      if (stall_cycles == STALL_LIMIT) begin
        fail("progress", $sformatf(
             "stream %0d key %0d merged within %0d cycles", first, taken[first], STALL_LIMIT),
             "no take");
      end
    end
  endtask

  // Add one key to a stream, never below its floor or its last key
  task automatic add_key(input int stream, input logic [TIME_W-1:0] wanted);
    logic [TIME_W-1:0] key;
    key = time_max(time_max(wanted, last_time[stream]), floor_time[stream]);
    key_time[stream].push_back(key);
    key_payload[stream].push_back(payload_t'(rand64()));
    key_seen[stream].push_back(0);
    last_time[stream] = key;
    generated[stream]++;
    total_generated++;
  endtask

  // One clock edge of the stand-in store and units
  task automatic step();
    bit take;
    bit busy;
    payload_t data;
    logic [TIME_W-1:0] now_next;
    logic [TIME_W-1:0] tie_time;

    take = merged.valid && merged.prompt_ready && merged.delay_ready;
    busy = in_tree > 0;

    // Check the cycle that ends
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (leaf.pop[stream] && !leaf.valid[stream]) begin
        fail($sformatf("pop of stream %0d", stream), "a held key", "empty leaf");
      end
    end
    if (payload.read) check_read(int'(payload.stream), int'(payload.slot));
    if (take) check_take(merged.single);
    if (cycle >= reload_cycle + SETTLE) check_bound(merged.bound);
    if (count.merged !== take) begin
      fail("count.merged", $sformatf("%0d", take), $sformatf("%0d", count.merged));
    end
    if (count.merge_busy !== busy) begin
      fail("count.merge_busy", $sformatf("%0d (%0d keys held)", busy, in_tree), $sformatf(
           "%0d", count.merge_busy));
    end
    check_progress(take);

    // Pops, payload read and take
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (leaf.pop[stream] && leaf.valid[stream]) begin
        popped[stream]++;
        in_tree++;
      end
    end
    max_in_tree = (in_tree > max_in_tree) ? in_tree : max_in_tree;
    data = payload_t'(rand64());
    if (payload.read && int'(payload.stream) < N_STREAMS) begin
      data = ram[payload.stream][payload.slot];
    end
    if (take && int'(merged.single.stream) < N_STREAMS) begin
      taken[merged.single.stream]++;
      total_taken++;
      in_tree--;
    end

    // Time base of the next cycle
    now_next = now_time + TICK;
    if (reload_request) begin
      now_next = reload_now;
      reload_cycle = cycle + 1;
      last_take_valid = 1'b0;
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        floor_time[stream] = now_next - TIME_W'(floor_lag);
        last_time[stream] = floor_time[stream];
        entered_valid[stream] = 1'b0;
        bound_change[stream] = cycle + 1;
      end
      reload_request = 1'b0;
    end
    now_time = now_next;

    // New keys
    tie_time = (now_next - TIME_W'(rand_below(lag_max + 1))) & ~TIME_W'(grid - 1);
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (generating && chance(
              rate[stream]
          ) && (pending_cap == 0 || generated[stream] - entered[stream] < pending_cap)) begin
        logic [TIME_W-1:0] wanted;
        wanted = (now_next - TIME_W'(rand_below(lag_max + 1))) & ~TIME_W'(grid - 1);
        if (chance(tie_rate)) wanted = tie_time;
        if (chance(same_rate)) wanted = last_time[stream];
        add_key(stream, wanted);
      end
    end

    // Keys into the leaves, one per stream, while the region has a free slot
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (entered[stream] < generated[stream] &&
          entered[stream] - read_count[stream] < STREAM_DEPTH && chance(
              enter_rate
          )) begin
        ram[stream][entered[stream]%STREAM_DEPTH] = key_payload[stream][entered[stream]];
        key_seen[stream][entered[stream]] = cycle + 1;
        entered_time[stream] = key_time[stream][entered[stream]];
        entered_valid[stream] = 1'b1;
        entered[stream]++;
      end
    end
    if (payload.read && int'(payload.stream) < N_STREAMS) read_count[payload.stream]++;

    // Floors, raised to the lower of the next pending key and the target
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      logic [TIME_W-1:0] target;
      logic [TIME_W-1:0] floor_next;
      target = manual[stream] ? manual_floor[stream] : now_next - TIME_W'(floor_lag);
      if (entered[stream] < generated[stream]) begin
        target = time_min(target, key_time[stream][entered[stream]]);
      end
      floor_next = time_max(floor_time[stream], target);
      if (entered_valid[stream]) floor_next = time_max(floor_next, entered_time[stream]);
      if (floor_next != floor_time[stream]) bound_change[stream] = cycle + 1;
      floor_time[stream] = floor_next;
    end

    // Drive the next cycle
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (popped[stream] < entered[stream]) begin
        leaf.valid[stream] <= 1'b1;
        leaf.key[stream] <= '{
            time_ext: key_time[stream][popped[stream]],
            stream: STREAM_W'(stream),
            slot: SLOT_W'(popped[stream] % STREAM_DEPTH)
        };
        leaf.bound[stream] <= key_time[stream][popped[stream]];
      end else begin
        leaf.valid[stream] <= 1'b0;
        leaf.key[stream]   <= key_t'(rand64());
        leaf.bound[stream] <= floor_time[stream];
      end
    end
    payload.data <= data;
    merged.prompt_ready <= chance(prompt_rate);
    merged.delay_ready <= chance(delay_rate);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      step();
    end else begin
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        leaf.valid[stream] <= 1'b0;
        leaf.key[stream]   <= key_t'(rand64());
        leaf.bound[stream] <= floor_time[stream];
      end
      payload.data <= payload_t'(rand64());
      merged.prompt_ready <= 1'b0;
      merged.delay_ready <= 1'b0;
    end
    if (rst_n && cycle % PROGRESS_STEP == 0) begin
      $display("tb_merge: cycle %0d phase %s generated %0d taken %0d held %0d errors %0d", cycle,
               phase_name, total_generated, total_taken, in_tree, errors);
    end
    cycle++;
  end

  // Phase control, acting between edges
  task automatic tick(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic set_quiet();
    generating = 1'b0;
    pending_cap = 0;
    lag_max = 1024;
    floor_lag = 2048;
    grid = 1;
    tie_rate = 0;
    same_rate = 0;
    enter_rate = 1000;
    prompt_rate = 1000;
    delay_rate = 1000;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      rate[stream]   = 0;
      manual[stream] = 1'b0;
    end
  endtask

  longint phase_cycle;
  longint phase_taken;

  task automatic phase_begin(input string name);
    phase_name = name;
    phase_cycle = cycle;
    phase_taken = total_taken;
    latency_min = 64'h7fff_ffff_ffff_ffff;
    latency_max = 0;
    latency_sum = 0;
    latency_count = 0;
  endtask

  task automatic phase_end();
    longint cycles = cycle - phase_cycle;
    longint keys = total_taken - phase_taken;
    $display(
        "tb_merge: phase %s %0d cycles %0d keys %.3f per cycle, latency leaf to take %0d/%.1f/%0d",
        phase_name, cycles, keys, (cycles > 0) ? real'(keys) / real'(cycles) : 0.0,
        (latency_count > 0) ? latency_min : 0,
        (latency_count > 0) ? real'(latency_sum) / real'(latency_count) : 0.0, latency_max);
  endtask

  function automatic bit all_taken();
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (taken[stream] != generated[stream]) return 1'b0;
    end
    return !count.merge_busy && !merged.valid;
  endfunction

  task automatic drain();
    int waited = 0;
    generating = 1'b0;
    for (int stream = 0; stream < N_STREAMS; stream++) manual[stream] = 1'b0;
    prompt_rate = 1000;
    delay_rate  = 1000;
    enter_rate  = 1000;
    while (!all_taken() && waited < DRAIN_LIMIT) begin
      tick(1);
      waited++;
    end
    if (!all_taken()) begin
      fail("drain", "every key taken", $sformatf(
           "%0d of %0d taken after %0d cycles", total_taken, total_generated, waited));
    end
  endtask

  // Wait for the closing bound to reach a value
  task automatic wait_bound(input logic [TIME_W-1:0] value, output int cycles);
    cycles = 0;
    while (merged.bound != value && cycles < 4 * LATENCY_BUDGET) begin
      tick(1);
      cycles++;
    end
  endtask

  // Latency of a bound and of a key through an idle tree, for one stream
  int bound_latency_max;
  int key_latency_max;

  task automatic probe_stream(input int stream, inout logic [TIME_W-1:0] level);
    int waited;
    longint changed;
    int bound_latency;
    int key_latency;
    longint taken_before;

    // Hold every other stream above the probe
    for (int other = 0; other < N_STREAMS; other++) begin
      if (other != stream) manual_floor[other] = level + 40'd4096;
    end
    tick(2 * LATENCY_BUDGET);
    if (merged.bound != level) begin
      fail($sformatf("closing bound held by stream %0d", stream), $sformatf("%h", level), $sformatf(
           "%h", merged.bound));
    end

    // Raise the probe's floor
    manual_floor[stream] = level + 40'd2048;
    tick(1);
    changed = bound_change[stream];
    wait_bound(level + 40'd2048, waited);
    bound_latency = int'(cycle - changed);
    if (merged.bound != level + 40'd2048 || bound_latency > int'(LATENCY_BUDGET)) begin
      fail($sformatf("bound latency of stream %0d", stream), $sformatf(
           "at most %0d cycles", LATENCY_BUDGET), $sformatf("%0d cycles", bound_latency));
    end

    // Send one key through
    taken_before = total_taken;
    add_key(stream, level + 40'd3000);
    waited = 0;
    while (total_taken == taken_before && waited < 4 * int'(LATENCY_BUDGET)) begin
      tick(1);
      waited++;
    end
    key_latency = int'(last_latency);
    if (total_taken == taken_before || key_latency > int'(LATENCY_BUDGET)) begin
      fail($sformatf("key latency of stream %0d", stream), $sformatf(
           "at most %0d cycles", LATENCY_BUDGET),
           total_taken == taken_before ? "no take" : $sformatf("%0d cycles", key_latency));
    end
    $display("tb_merge: stream %0d, bound latency %0d cycles, key latency %0d cycles", stream,
             bound_latency, key_latency);
    bound_latency_max = (bound_latency > bound_latency_max) ? bound_latency : bound_latency_max;
    key_latency_max = (key_latency > key_latency_max) ? key_latency : key_latency_max;

    // Bring every stream level again
    level = level + 40'd8192;
    for (int other = 0; other < N_STREAMS; other++) manual_floor[other] = level;
    tick(2 * LATENCY_BUDGET);
  endtask

  task automatic run_latency();
    logic [TIME_W-1:0] level;
    int waited;
    phase_begin("latency");
    set_quiet();
    level = floor_time[0];
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      level = time_max(level, floor_time[stream]);
    end
    level = level + 40'd64;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      manual[stream] = 1'b1;
      manual_floor[stream] = level;
    end
    wait_bound(level, waited);
    bound_latency_max = 0;
    key_latency_max   = 0;
    probe_stream(0, level);
    if (N_STREAMS > 2) probe_stream(N_STREAMS / 2, level);
    probe_stream(N_STREAMS - 1, level);
    $display("tb_merge: idle tree, bound latency up to %0d cycles, key latency up to %0d cycles",
             bound_latency_max, key_latency_max);
    drain();
    phase_end();
  endtask

  // Every stream holds keys and the units take every cycle
  task automatic run_throughput();
    longint start_cycle;
    longint start_taken;
    int waited = 0;
    real measured;
    phase_begin("throughput");
    set_quiet();
    generating = 1'b1;
    pending_cap = 2;
    lag_max = 4096;
    floor_lag = 4096;
    for (int stream = 0; stream < N_STREAMS; stream++) rate[stream] = 1000;
    tick(200);
    start_cycle = cycle;
    start_taken = total_taken;
    while (total_taken - start_taken < RATE_KEYS && waited < 4 * RATE_KEYS) begin
      tick(1);
      waited++;
    end
    measured = real'(total_taken - start_taken) / real'(cycle - start_cycle);
    $display("tb_merge: throughput %.4f keys per cycle over %0d keys and %0d cycles", measured,
             total_taken - start_taken, cycle - start_cycle);
    if (measured < RATE_TARGET) begin
      fail("throughput", $sformatf("at least %.2f keys per cycle", RATE_TARGET), $sformatf(
           "%.4f", measured));
    end
    drain();
    phase_end();
  endtask

  // Random load, idle streams, ties, stalls of the units
  task automatic randomize_phase();
    int choice;
    set_quiet();
    generating = 1'b1;
    choice = rand_below(4);
    lag_max = (choice == 0) ? 0 : (choice == 1) ? 64 : (choice == 2) ? 1024 : 4096;
    choice = rand_below(4);
    floor_lag = lag_max + ((choice == 0) ? 0 : (choice == 1) ? 16 : (choice == 2) ? 256 : 2048);
    choice = rand_below(4);
    grid = (choice == 0) ? 1 : (choice == 1) ? 16 : (choice == 2) ? 64 : 1024;
    choice = rand_below(3);
    tie_rate = (choice == 0) ? 0 : (choice == 1) ? 100 : 400;
    choice = rand_below(3);
    same_rate = (choice == 0) ? 0 : (choice == 1) ? 100 : 300;
    choice = rand_below(3);
    enter_rate = (choice == 0) ? 1000 : (choice == 1) ? 500 : 200;
    choice = rand_below(4);
    prompt_rate = (choice == 0) ? 1000 : (choice == 1) ? 900 : (choice == 2) ? 500 : 200;
    choice = rand_below(4);
    delay_rate = (choice == 0) ? 1000 : (choice == 1) ? 900 : (choice == 2) ? 500 : 200;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      rate[stream] = chance(200) ? 0 : 5 + rand_below(1000 / N_STREAMS + 1);
    end
    rate[rand_below(N_STREAMS)] = 5 + rand_below(1000 / N_STREAMS + 1);
    $display("tb_merge: phase %s lag %0d floor lag %0d grid %0d ties %0d repeats %0d", phase_name,
             lag_max, floor_lag, grid, tie_rate, same_rate);
    $display("tb_merge: phase %s entry %0d ready %0d/%0d", phase_name, enter_rate, prompt_rate,
             delay_rate);
  endtask

  task automatic run_random(input int index, input int cycles);
    phase_begin($sformatf("random_%0d", index));
    randomize_phase();
    tick(cycles);
    drain();
    phase_end();
  endtask

  // One stream keeps its bound low while the others carry load
  task automatic run_hold(input int cycles);
    int stream;
    logic [TIME_W-1:0] held_at;
    longint held_taken;
    phase_begin("hold");
    randomize_phase();
    prompt_rate = 1000;
    delay_rate = 1000;
    stream = rand_below(N_STREAMS);
    rate[stream] = 0;
    held_at = floor_time[stream];
    manual[stream] = 1'b1;
    manual_floor[stream] = held_at;
    $display("tb_merge: stream %0d holds its bound at %h for %0d cycles", stream, held_at, cycles);
    tick(cycles / 4);
    held_taken = total_taken;
    tick(cycles - cycles / 4);
    $display("tb_merge: %0d keys taken while held", total_taken - held_taken);
    manual[stream] = 1'b0;
    tick(cycles / 4);
    drain();
    phase_end();
  endtask

  // The units stall until the tree and the regions fill
  task automatic run_stall(input int cycles);
    phase_begin("stall");
    randomize_phase();
    prompt_rate = 0;
    delay_rate  = 0;
    $display("tb_merge: units stalled for %0d cycles", cycles);
    tick(cycles);
    prompt_rate = 1000;
    delay_rate  = 1000;
    tick(cycles);
    drain();
    phase_end();
  endtask

  // Load a new time base while idle, as a sync does, then run on it
  task automatic run_reload(input string name, input logic [TIME_W-1:0] jump, input int cycles);
    phase_begin(name);
    reload_now = now_time + jump;
    reload_request = 1'b1;
    tick(1);
    $display("tb_merge: phase %s new time base %h", name, reload_now);
    randomize_phase();
    tick(cycles);
    drain();
    phase_end();
  endtask

  // Reset with keys in flight, which loses them, then run on the time base of the reset
  task automatic run_reset(input int cycles);
    longint lost = 0;
    phase_begin("reset");
    randomize_phase();
    prompt_rate = 500;
    tick(cycles);
    $display("tb_merge: reset with %0d keys in the tree and %0d generated keys not taken", in_tree,
             total_generated - total_taken);
    rst_n = 1'b0;
    tick(3);
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      lost += generated[stream] - taken[stream];
      entered[stream] = generated[stream];
      popped[stream] = generated[stream];
      read_count[stream] = generated[stream];
      taken[stream] = generated[stream];
    end
    total_lost += lost;
    in_tree = 0;
    last_take_valid = 1'b0;
    reload_now = '0;
    reload_request = 1'b1;
    rst_n = 1'b1;
    reload_cycle = cycle;
    tick(cycles);
    drain();
    phase_end();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 4;
    noise = {32'h9E37_79B9, seed} ^ 64'h5851_F42D_4C95_7F2D;
    for (int i = 0; i < 16; i++) void'(rand64());

    cycle = 0;
    errors = 0;
    phase_name = "reset";
    now_time = START_TIME;
    reload_request = 1'b0;
    reload_cycle = 0;
    last_take_valid = 1'b0;
    stall_cycles = 0;
    total_generated = 0;
    total_taken = 0;
    total_lost = 0;
    in_tree = 0;
    max_in_tree = 0;
    last_latency = 0;
    set_quiet();
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      generated[stream] = 0;
      entered[stream] = 0;
      popped[stream] = 0;
      read_count[stream] = 0;
      taken[stream] = 0;
      floor_time[stream] = START_TIME - TIME_W'(floor_lag);
      last_time[stream] = floor_time[stream];
      entered_valid[stream] = 1'b0;
      bound_change[stream] = 0;
    end
    $display("tb_merge: N_STREAMS %0d STREAM_DEPTH %0d TREE_DEPTH %0d seed %0d scale %0d",
             N_STREAMS, STREAM_DEPTH, TREE_DEPTH, seed, scale);

    // Reset
    rst_n = 1'b0;
    tick(8);
    rst_n = 1'b1;
    reload_cycle = cycle;
    tick(4);

    run_latency();
    run_throughput();
    for (int index = 0; index < 2 * int'(scale); index++) run_random(index, 1000 * int'(scale));
    run_hold(1000 * int'(scale));
    run_stall(500 * int'(scale));
    run_reload("reload_back", -40'd1 << 30, 1000 * int'(scale));
    run_reload("reload_far", (40'd1 << 39) + 40'd12345, 1000 * int'(scale));
    run_reset(500 * int'(scale));
    for (int index = 0; index < int'(scale); index++) begin
      run_random(2 * int'(scale) + index, 1000 * int'(scale));
    end

    $display("tb_merge: %0d keys generated, %0d taken, %0d lost at reset, at most %0d in the tree",
             total_generated, total_taken, total_lost, max_in_tree);
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if (taken[stream] != generated[stream]) begin
        fail($sformatf("keys of stream %0d", stream), $sformatf("%0d taken", generated[stream]),
             $sformatf("%0d", taken[stream]));
      end
    end
    if (errors == 0) begin
      $display("tb_merge PASS");
      $finish;
    end else begin
      $display("tb_merge FAIL, %0d errors", errors);
      $fatal(1, "tb_merge failed");
    end
  end

endmodule
