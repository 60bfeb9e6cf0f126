// AXI4 memory slave

module thy_hist_tb_memory
  import thy_hist_pkg::*;
  import thy_hist_tb_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  longint               cycle,
    input  logic   [   ID_W-1:0] awid,
    input  logic   [ ADDR_W-1:0] awaddr,
    input  logic   [  LEN_W-1:0] awlen,
    input  logic   [ SIZE_W-1:0] awsize,
    input  logic   [BURST_W-1:0] awburst,
    input  logic                 awvalid,
    output logic                 awready,
    input  logic   [ DATA_W-1:0] wdata,
    input  logic   [ STRB_W-1:0] wstrb,
    input  logic                 wlast,
    input  logic                 wvalid,
    output logic                 wready,
    output logic   [   ID_W-1:0] bid,
    output logic   [ RESP_W-1:0] bresp,
    output logic                 bvalid,
    input  logic                 bready,
    input  logic   [   ID_W-1:0] arid,
    input  logic   [ ADDR_W-1:0] araddr,
    input  logic   [  LEN_W-1:0] arlen,
    input  logic   [ SIZE_W-1:0] arsize,
    input  logic   [BURST_W-1:0] arburst,
    input  logic                 arvalid,
    output logic                 arready,
    output logic   [   ID_W-1:0] rid,
    output logic   [ DATA_W-1:0] rdata,
    output logic   [ RESP_W-1:0] rresp,
    output logic                 rlast,
    output logic                 rvalid,
    input  logic                 rready,
    output bit                   r_stray,
    output bit                   b_stray
);

  localparam logic [RESP_W-1:0] RESP_SLVERR = 2'b10;
  localparam logic [BURST_W-1:0] BURST_FIXED = 2'b00;
  localparam logic [BURST_W-1:0] BURST_WRAP = 2'b10;
  localparam int unsigned IDS = 1 << ID_W;
  localparam longint BEATS_MAX = 256;
  localparam longint NONE = -1;

  typedef struct {
    logic [ID_W-1:0]    id;
    logic [ADDR_W-1:0]  addr;
    logic [LEN_W-1:0]   len;
    logic [SIZE_W-1:0]  size;
    logic [BURST_W-1:0] burst;
    longint             valid_from;
    longint             accepted;
    longint             data_from;
    longint             due;
    longint             offered;
    bit                 error;
  } transaction_t;

  typedef struct {
    bit              is_write;
    longint          first;
    longint          last;
    logic [ADDR_W:0] low;
    logic [ADDR_W:0] high;
  } error_range_t;

  // Configuration
  random_t seed;
  longint read_latency_low;
  longint read_latency_high;
  longint write_latency_low;
  longint write_latency_high;
  real aw_ready_chance;
  real w_ready_chance;
  real ar_ready_chance;
  real r_valid_chance;
  real b_valid_chance;
  bit out_of_order;
  error_range_t error_ranges[$];
  logic [DATA_W-1:0] presets[longint];
  longint stray_b_cycles[$];
  logic [ID_W-1:0] stray_b_ids[$];
  longint stray_r_cycles[$];
  logic [ID_W-1:0] stray_r_ids[$];

  // Storage and draws
  logic [DATA_W-1:0] storage[longint];
  longint image_words[$];
  random_t draw_state;

  // Transactions by number, in request order per ID and overall
  transaction_t reads[longint];
  transaction_t writes[longint];
  longint read_order[IDS][$];
  longint write_order[IDS][$];
  longint read_sequence[$];
  longint write_sequence[$];
  longint next_number;
  logic [DATA_W-1:0] staged_data[longint];
  logic [STRB_W-1:0] staged_strb[longint];
  int read_busy[longint];
  int write_busy[longint];

  // Write address and data waiting to be paired
  transaction_t aw_waiting[$];
  logic [DATA_W-1:0] w_data[$];
  logic [STRB_W-1:0] w_strb[$];
  longint w_burst_beats[$];
  longint w_burst_valid_from[$];
  longint w_burst_last[$];
  longint w_open_beats;

  // Channel state
  longint r_current;
  longint r_beat;
  bit r_taken;
  longint b_current;
  bit b_taken;
  longint aw_valid_from;
  longint ar_valid_from;
  longint w_valid_from;

  // Held payloads for the stability checks
  bit aw_held;
  bit w_held;
  bit ar_held;
  logic [ID_W+ADDR_W+LEN_W+SIZE_W+BURST_W-1:0] aw_payload;
  logic [DATA_W+STRB_W:0] w_payload;
  logic [ID_W+ADDR_W+LEN_W+SIZE_W+BURST_W-1:0] ar_payload;
  logic rst_n_past;

  // Results
  int errors;
  string first_error;
  longint read_wait;
  longint write_wait;
  longint read_count;
  longint write_count;
  longint stray_count;
  longint dropped;

  // Count every failure and show the first few
  function automatic void fail(input string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 10) $display("[%0d] memory: %s", cycle, message);
  endfunction

  // Read memory.cfg over the defaults
  function automatic string load_config(input string path);
    int fd;
    int line_number;
    string line;

    seed = 1;
    read_latency_low = 10;
    read_latency_high = 10;
    write_latency_low = 10;
    write_latency_high = 10;
    aw_ready_chance = 1.0;
    w_ready_chance = 1.0;
    ar_ready_chance = 1.0;
    r_valid_chance = 1.0;
    b_valid_chance = 1.0;
    out_of_order = 1'b1;
    errors = 0;
    first_error = "";
    read_wait = 0;
    write_wait = 0;
    read_count = 0;
    write_count = 0;
    stray_count = 0;
    dropped = 0;
    next_number = 0;
    rst_n_past = 1'b0;
    draw_state = seed;
    drop_all();
    quiet();

    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};

    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      string where;
      longint number;
      longint high;
      real chance;
      bit good;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;

      where = $sformatf("%s:%0d", path, line_number);
      good  = 1'b0;
      case (words[0])
        "seed": begin
          good = words.size() == 2 && parse_dec(words[1], number);
          seed = longint'(number);
        end
        "read_latency": begin
          good = words.size() == 3 && parse_dec(words[1], number) && parse_dec(words[2], high) &&
              number >= 1 && high >= number;
          read_latency_low = number;
          read_latency_high = high;
        end
        "write_latency": begin
          good = words.size() == 3 && parse_dec(words[1], number) && parse_dec(words[2], high) &&
              number >= 1 && high >= number;
          write_latency_low = number;
          write_latency_high = high;
        end
        "aw_ready", "w_ready", "ar_ready", "r_valid", "b_valid": begin
          good = words.size() == 2 && parse_probability(words[1], chance);
          case (words[0])
            "aw_ready": aw_ready_chance = chance;
            "w_ready": w_ready_chance = chance;
            "ar_ready": ar_ready_chance = chance;
            "r_valid": r_valid_chance = chance;
            default: b_valid_chance = chance;
          endcase
        end
        "out_of_order": begin
          good = words.size() == 2 && parse_dec(words[1], number) && number <= 1;
          out_of_order = number[0];
        end
        default: good = 1'b0;
      endcase
      if (!good) begin
        $fclose(fd);
        return {where, ": bad memory line"};
      end
    end
    $fclose(fd);

    // Ready and valid chances of 0 would stop the link for good
    if (aw_ready_chance == 0.0 || w_ready_chance == 0.0 || ar_ready_chance == 0.0 ||
        r_valid_chance == 0.0 || b_valid_chance == 0.0)
      return {path, ": a ready or valid probability of 0 stops the link"};
    draw_state = seed ^ 64'h6D65_6D6F_7279_0001;
    return "";
  endfunction

  // Override the seed of memory.cfg
  function automatic void reseed(input random_t value);
    seed = value;
    draw_state = seed ^ 64'h6D65_6D6F_7279_0001;
  endfunction

  // Read errors.txt
  function automatic string load_errors(input string path);
    int fd;
    int line_number;
    string line;

    error_ranges = {};
    fd = $fopen(path, "r");
    if (fd == 0) return "";

    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      error_range_t range;
      logic [255:0] low;
      logic [255:0] high;
      bit good;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;

      good = words.size() == 5 && (words[0] == "R" || words[0] == "B") &&
          parse_dec(words[1], range.first) && parse_dec(words[2], range.last) &&
          parse_hex(words[3], 11, low) && parse_hex(words[4], 11, high) &&
          low[255:ADDR_W+1] == '0 && high[255:ADDR_W+1] == '0;
      if (!good) begin
        $fclose(fd);
        return $sformatf("%s:%0d: bad error line", path, line_number);
      end
      range.is_write = words[0] == "B";
      range.low = low[ADDR_W:0];
      range.high = high[ADDR_W:0];
      error_ranges.push_back(range);
    end
    $fclose(fd);
    return "";
  endfunction

  // Read preset.txt
  function automatic string load_presets(input string path);
    int fd;
    int line_number;
    string line;

    presets.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return "";

    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      logic [255:0] addr;
      logic [255:0] data;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;

      if (words.size() != 2 || !parse_hex(
              words[0], 10, addr
          ) || !parse_hex(
              words[1], 32, data
          ) || addr[WORD_SHIFT-1:0] != '0 || addr[255:ADDR_W] != '0) begin
        $fclose(fd);
        return $sformatf("%s:%0d: bad preset line", path, line_number);
      end
      presets[longint'(addr[ADDR_W-1:WORD_SHIFT])] = data[DATA_W-1:0];
    end
    $fclose(fd);
    return "";
  endfunction

  // Read stray.txt
  function automatic string load_strays(input string path);
    int fd;
    int line_number;
    string line;
    longint last_b;
    longint last_r;

    stray_b_cycles = {};
    stray_b_ids = {};
    stray_r_cycles = {};
    stray_r_ids = {};
    fd = $fopen(path, "r");
    if (fd == 0) return "";

    line_number = 0;
    last_b = 0;
    last_r = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      longint start;
      longint id;
      bit good;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;

      good = words.size() == 3 && parse_dec(words[0], start) &&
          (words[1] == "B" || words[1] == "R") && parse_dec(words[2], id) && id < longint'(IDS);
      if (good && words[1] == "B") begin
        good   = start >= last_b;
        last_b = start;
        stray_b_cycles.push_back(start);
        stray_b_ids.push_back(ID_W'(id));
      end else if (good) begin
        good   = start >= last_r;
        last_r = start;
        stray_r_cycles.push_back(start);
        stray_r_ids.push_back(ID_W'(id));
      end
      if (!good) begin
        $fclose(fd);
        return $sformatf("%s:%0d: bad stray line, or cycles out of order", path, line_number);
      end
    end
    $fclose(fd);
    return "";
  endfunction

  // Draw from the memory's own generator
  // Step the state here instead of passing it as an inout argument, whose
  // write-back to a module variable was lost in simulation.
  function automatic random_t draw();
    draw_state += RANDOM_STEP;
    return random_mix(draw_state);
  endfunction

  // Value of a word never written
  function automatic logic [DATA_W-1:0] unwritten(input longint word);
    random_t state;
    logic [DATA_W-1:0] value;

    state = seed ^ (random_t'(word) * 64'hD6E8_FEB8_6659_FD93);
    value[63:0] = random_mix(state);
    value[127:64] = random_mix(state + RANDOM_STEP);
    return value;
  endfunction

  // Stored value of a word
  function automatic logic [DATA_W-1:0] peek(input longint word);
    if (storage.exists(word)) return storage[word];
    return unwritten(word);
  endfunction

  // List the written words of a range in address order, for the image dumps
  // The walk starts at the first key, because next() from a key that is not
  // stored returned nothing in simulation.
  function automatic void collect(input longint first_word, input longint end_word);
    longint key;

    image_words = {};
    if (storage.first(key) == 0) return;
    do begin
      if (key >= end_word) break;
      if (key >= first_word) image_words.push_back(key);
    end while (storage.next(
        key
    ) != 0);
  endfunction

  // Word number of a byte address
  function automatic longint word_of(input logic [ADDR_W-1:0] address);
    return longint'(64'(address) >> WORD_SHIFT);
  endfunction

  // Byte address of one beat of a burst
  function automatic logic [ADDR_W-1:0] beat_address(input transaction_t transaction,
                                                     input longint beat);
    logic [ADDR_W-1:0] bytes;
    logic [ADDR_W-1:0] aligned;
    logic [ADDR_W-1:0] span;
    logic [ADDR_W-1:0] address;

    bytes   = ADDR_W'(1) << transaction.size;
    aligned = transaction.addr & ~(bytes - 1);
    case (transaction.burst)
      BURST_FIXED: address = transaction.addr;
      BURST_WRAP: begin
        span = bytes * (ADDR_W'(transaction.len) + 1);
        address = (aligned & ~(span - 1)) | ((aligned + bytes * ADDR_W'(beat)) & (span - 1));
      end
      default: address = (beat == 0) ? transaction.addr : aligned + bytes * ADDR_W'(beat);
    endcase
    return address;
  endfunction

  // Check the address channel rules of one burst
  function automatic void check_burst(input transaction_t transaction, input string channel);
    logic [ADDR_W:0] first_byte;
    logic [ADDR_W:0] last_byte;
    logic [ADDR_W-1:0] bytes;
    int len;

    len   = int'(transaction.len);
    bytes = ADDR_W'(1) << transaction.size;
    if (transaction.burst == 2'b11) fail($sformatf("%s with the reserved burst type", channel));
    if (transaction.size > SIZE_WORD)
      fail($sformatf("%s size %0d wider than the bus", channel, transaction.size));
    if (transaction.burst == BURST_WRAP &&
        ((len != 1 && len != 3 && len != 7 && len != 15) ||
         (transaction.addr & (bytes - 1)) != '0))
      fail($sformatf("%s WRAP burst of %0d beats at %010h", channel, len + 1, transaction.addr));
    if (transaction.burst == BURST_FIXED && len > 15)
      fail($sformatf("%s FIXED burst of %0d beats", channel, len + 1));
    if (transaction.burst == BURST_INCR) begin
      first_byte = {1'b0, transaction.addr};
      last_byte  = {1'b0, transaction.addr & ~(bytes - 1)} + (ADDR_W + 1)'(bytes) * (ADDR_W + 1)'(len + 1) - 1;
      if ((first_byte >> PAGE_SHIFT) != (last_byte >> PAGE_SHIFT))
        fail($sformatf(
             "%s burst at %010h of %0d beats crosses a 4 KB boundary",
             channel,
             transaction.addr,
             len + 1
             ));
    end

    // Shapes the interface allows
    if (transaction.size != SIZE_WORD || transaction.burst != BURST_INCR ||
        transaction.addr[WORD_SHIFT-1:0] != '0)
      fail($sformatf(
           "%s ID %0d at %010h with size %0d and burst %0d, the interface gives 16-byte INCR",
           channel,
           transaction.id,
           transaction.addr,
           transaction.size,
           transaction.burst
           ));
  endfunction

  // Whether a burst touches an error range
  function automatic bit hits_error(input transaction_t transaction, input bit is_write);
    logic [ADDR_W:0] low;
    logic [ADDR_W:0] high;

    low  = {1'b0, transaction.addr};
    high = {1'b0, transaction.addr} + 1;
    for (longint beat = 0; beat <= longint'(transaction.len); beat++) begin
      logic [ADDR_W:0] start;

      start = {1'b0, beat_address(transaction, beat)};
      start = start & ~((ADDR_W + 1)'(1 << transaction.size) - 1);
      if (start < low) low = start;
      if (start + (1 << transaction.size) > high) high = start + (1 << transaction.size);
    end
    foreach (error_ranges[i]) begin
      if (error_ranges[i].is_write == is_write && cycle >= error_ranges[i].first &&
          cycle <= error_ranges[i].last && low < error_ranges[i].high &&
          high > error_ranges[i].low)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Mark the words of a burst outstanding
  // The table must never have a read and a write, or two writes, of one
  // word outstanding, because AXI orders neither.
  function automatic void claim(input transaction_t transaction, input bit is_write);
    for (longint beat = 0; beat <= longint'(transaction.len); beat++) begin
      longint word;

      word = word_of(beat_address(transaction, beat));
      if (write_busy.exists(word))
        fail($sformatf(
             "%s of word %010h while a write of it is outstanding",
             is_write ? "write" : "read",
             word << WORD_SHIFT
             ));
      else if (is_write && read_busy.exists(word))
        fail($sformatf("write of word %010h while a read of it is outstanding", word << WORD_SHIFT
             ));
      if (is_write) write_busy[word] = write_busy.exists(word) ? write_busy[word] + 1 : 1;
      else read_busy[word] = read_busy.exists(word) ? read_busy[word] + 1 : 1;
    end
  endfunction

  function automatic void release_words(input transaction_t transaction, input bit is_write);
    for (longint beat = 0; beat <= longint'(transaction.len); beat++) begin
      longint word;

      word = word_of(beat_address(transaction, beat));
      if (is_write && write_busy.exists(word)) begin
        write_busy[word] = write_busy[word] - 1;
        if (write_busy[word] == 0) write_busy.delete(word);
      end
      if (!is_write && read_busy.exists(word)) begin
        read_busy[word] = read_busy[word] - 1;
        if (read_busy[word] == 0) read_busy.delete(word);
      end
    end
  endfunction

  // Drop every transaction in flight, keep the storage
  function automatic void drop_all();
    dropped += longint'(reads.num()) + longint'(writes.num()) + longint'(aw_waiting.size());
    reads.delete();
    writes.delete();
    for (int i = 0; i < IDS; i++) begin
      read_order[i]  = {};
      write_order[i] = {};
    end
    read_sequence  = {};
    write_sequence = {};
    staged_data.delete();
    staged_strb.delete();
    read_busy.delete();
    write_busy.delete();
    aw_waiting = {};
    w_data = {};
    w_strb = {};
    w_burst_beats = {};
    w_burst_valid_from = {};
    w_burst_last = {};
    w_open_beats = 0;
    r_current = NONE;
    r_beat = 0;
    r_stray = 1'b0;
    r_taken = 1'b0;
    b_current = NONE;
    b_stray = 1'b0;
    b_taken = 1'b0;
    aw_valid_from = NONE;
    ar_valid_from = NONE;
    w_valid_from = NONE;
    aw_held = 1'b0;
    w_held = 1'b0;
    ar_held = 1'b0;
  endfunction

  // Drive every output low
  function automatic void quiet();
    awready = 1'b0;
    wready = 1'b0;
    arready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
  endfunction

  // Pair waiting AW with complete W bursts in order
  function automatic void pair_writes();
    while (aw_waiting.size() != 0 && w_burst_beats.size() != 0) begin
      transaction_t transaction;
      longint beats;
      longint number;

      transaction = aw_waiting.pop_front();
      beats = w_burst_beats.pop_front();
      transaction.data_from = w_burst_valid_from.pop_front();
      transaction.due = w_burst_last.pop_front();
      if (beats != longint'(transaction.len) + 1)
        fail($sformatf(
             "write ID %0d at %010h has %0d W beats for awlen %0d",
             transaction.id,
             transaction.addr,
             beats,
             transaction.len
             ));
      if (transaction.accepted > transaction.due) transaction.due = transaction.accepted;
      transaction.due += random_range(draw(), write_latency_low, write_latency_high);

      number = next_number++;
      for (longint beat = 0; beat < beats; beat++) begin
        logic [DATA_W-1:0] data;
        logic [STRB_W-1:0] strb;

        data = w_data.pop_front();
        strb = w_strb.pop_front();
        if (beat <= longint'(transaction.len)) begin
          staged_data[number*BEATS_MAX+beat] = data;
          staged_strb[number*BEATS_MAX+beat] = strb;
        end
      end
      writes[number] = transaction;
      write_order[transaction.id].push_back(number);
      write_sequence.push_back(number);
    end
  endfunction

  // Store the beats of a write that completed
  function automatic void commit(input longint number);
    transaction_t transaction;

    transaction = writes[number];
    for (longint beat = 0; beat <= longint'(transaction.len); beat++) begin
      longint word;
      logic [DATA_W-1:0] mask;

      if (!staged_data.exists(number * BEATS_MAX + beat)) continue;
      word = word_of(beat_address(transaction, beat));
      for (int b = 0; b < STRB_W; b++) mask[b*8+:8] = {8{staged_strb[number*BEATS_MAX+beat][b]}};
      if (!transaction.error) begin
        if (transaction.id == CLEAR_ID && presets.exists(word)) storage[word] = presets[word];
        else storage[word] = (peek(word) & ~mask) | (staged_data[number*BEATS_MAX+beat] & mask);
      end
      staged_data.delete(number * BEATS_MAX + beat);
      staged_strb.delete(number * BEATS_MAX + beat);
    end
  endfunction

  // Pick the next response of one channel, NONE when nothing is due
  function automatic longint pick(input bit is_write, input longint edge_number);
    longint due[$];
    longint number;
    longint count;

    count = is_write ? longint'(write_sequence.size()) : longint'(read_sequence.size());
    for (longint i = 0; i < count; i++) begin
      transaction_t transaction;
      bit head;

      number = is_write ? write_sequence[i] : read_sequence[i];
      transaction = is_write ? writes[number] : reads[number];
      head = is_write ? write_order[transaction.id][0] == number :
          read_order[transaction.id][0] == number;

      // Request order holds the channel for the oldest response
      if (!out_of_order) return (transaction.due <= edge_number) ? number : NONE;
      if (head && transaction.due <= edge_number) due.push_back(number);
    end
    if (due.size() == 0) return NONE;
    return due[random_range(draw(), 0, longint'(due.size())-1)];
  endfunction

  // Remove a finished transaction from the orders
  function automatic void retire(input longint number, input bit is_write);
    logic [ID_W-1:0] id;

    id = is_write ? writes[number].id : reads[number].id;
    if (is_write) begin
      void'(write_order[id].pop_front());
      foreach (write_sequence[i]) begin
        if (write_sequence[i] == number) begin
          write_sequence.delete(i);
          break;
        end
      end
      writes.delete(number);
    end else begin
      void'(read_order[id].pop_front());
      foreach (read_sequence[i]) begin
        if (read_sequence[i] == number) begin
          read_sequence.delete(i);
          break;
        end
      end
      reads.delete(number);
    end
  endfunction

  // Sample the edge
  always @(posedge clk) begin
    // Quiet master in reset and the cycle after it
    if (!rst_n || !rst_n_past) begin
      string high;

      high = "";
      if (awvalid) high = {high, " awvalid"};
      if (wvalid) high = {high, " wvalid"};
      if (arvalid) high = {high, " arvalid"};
      if (bready) high = {high, " bready"};
      if (rready) high = {high, " rready"};
      if (high != "") fail({"m_axi", high, " high in reset or the first cycle after it"});
    end else if (!bready) begin
      fail("m_axi_bready low outside reset");
    end

    if (!rst_n) begin
      drop_all();
    end else begin
      // Valid and payload held until ready
      if (aw_held && (!awvalid || aw_payload != {awid, awaddr, awlen, awsize, awburst}))
        fail("AW dropped or changed before awready");
      if (w_held && (!wvalid || w_payload != {wdata, wstrb, wlast}))
        fail("W dropped or changed before wready");
      if (ar_held && (!arvalid || ar_payload != {arid, araddr, arlen, arsize, arburst}))
        fail("AR dropped or changed before arready");
      aw_held = awvalid && !awready;
      w_held = wvalid && !wready;
      ar_held = arvalid && !arready;
      aw_payload = {awid, awaddr, awlen, awsize, awburst};
      w_payload = {wdata, wstrb, wlast};
      ar_payload = {arid, araddr, arlen, arsize, arburst};

      if (awvalid && aw_valid_from == NONE) aw_valid_from = cycle;
      if (arvalid && ar_valid_from == NONE) ar_valid_from = cycle;
      if (wvalid && w_valid_from == NONE) w_valid_from = cycle;

      // Write address
      if (awvalid && awready) begin
        transaction_t transaction;

        transaction.id = awid;
        transaction.addr = awaddr;
        transaction.len = awlen;
        transaction.size = awsize;
        transaction.burst = awburst;
        transaction.valid_from = aw_valid_from;
        transaction.accepted = cycle;
        transaction.data_from = NONE;
        transaction.due = NONE;
        transaction.offered = NONE;
        transaction.error = 1'b0;
        check_burst(transaction, "AW");
        if (!(awlen == '0 && awid < ID_W'(PENDING)) &&
            !(awid == CLEAR_ID && int'(awlen) == CLEAR_BEATS - 1))
          fail($sformatf("AW ID %0d with awlen %0d", awid, awlen));
        transaction.error = hits_error(transaction, 1'b1);
        claim(transaction, 1'b1);
        aw_waiting.push_back(transaction);
        aw_valid_from = NONE;
      end

      // Write data, checked against its AW as soon as that is known
      if (wvalid && wready) begin
        w_data.push_back(wdata);
        w_strb.push_back(wstrb);
        w_open_beats++;
        if (wstrb != '1) fail($sformatf("W beat with wstrb %04h", wstrb));
        if (aw_waiting.size() > w_burst_beats.size()) begin
          transaction_t owner;

          owner = aw_waiting[w_burst_beats.size()];
          if (w_open_beats > longint'(owner.len) + 1 || (wlast != (w_open_beats == longint'(owner.len) + 1)))
            fail($sformatf(
                 "W beat %0d with wlast %0d for AW ID %0d of awlen %0d",
                 w_open_beats - 1,
                 wlast,
                 owner.id,
                 owner.len
                 ));
        end
        if (wlast) begin
          w_burst_beats.push_back(w_open_beats);
          w_burst_valid_from.push_back(w_valid_from);
          w_burst_last.push_back(cycle);
          w_open_beats = 0;
        end
        w_valid_from = NONE;
      end
      pair_writes();

      // Read address
      if (arvalid && arready) begin
        transaction_t transaction;
        longint number;

        transaction.id = arid;
        transaction.addr = araddr;
        transaction.len = arlen;
        transaction.size = arsize;
        transaction.burst = arburst;
        transaction.valid_from = ar_valid_from;
        transaction.accepted = cycle;
        transaction.data_from = NONE;
        transaction.due = cycle + random_range(draw(), read_latency_low, read_latency_high);
        transaction.offered = NONE;
        check_burst(transaction, "AR");
        if (arlen != '0 || arid >= ID_W'(PENDING))
          fail($sformatf("AR ID %0d with arlen %0d", arid, arlen));
        transaction.error = hits_error(transaction, 1'b0);
        claim(transaction, 1'b0);
        number = next_number++;
        reads[number] = transaction;
        read_order[arid].push_back(number);
        read_sequence.push_back(number);
        ar_valid_from = NONE;
      end

      // Note when a response is first offered
      if (rvalid && !r_stray && r_current != NONE && reads[r_current].offered == NONE) begin
        reads[r_current].offered = cycle;
        if (cycle - reads[r_current].valid_from > read_wait)
          read_wait = cycle - reads[r_current].valid_from;
      end
      if (bvalid && !b_stray && b_current != NONE && writes[b_current].offered == NONE) begin
        longint start;

        writes[b_current].offered = cycle;
        start = writes[b_current].valid_from;
        if (writes[b_current].data_from > start) start = writes[b_current].data_from;
        if (cycle - start > write_wait) write_wait = cycle - start;
      end

      // Read data
      if (rvalid && rready) begin
        r_taken = 1'b1;
        if (r_stray) begin
          stray_count++;
        end else if (r_beat == longint'(reads[r_current].len)) begin
          release_words(reads[r_current], 1'b0);
          retire(r_current, 1'b0);
          read_count++;
        end
      end

      // Write response
      if (bvalid && bready) begin
        b_taken = 1'b1;
        if (b_stray) begin
          stray_count++;
        end else begin
          commit(b_current);
          release_words(writes[b_current], 1'b1);
          retire(b_current, 1'b1);
          write_count++;
        end
      end
    end

    rst_n_past <= rst_n;
  end

  // Drive the coming edge
  always @(negedge clk) begin
    if (!rst_n) begin
      quiet();
    end else begin
      awready = random_chance(draw(), aw_ready_chance);
      wready  = random_chance(draw(), w_ready_chance);
      arready = random_chance(draw(), ar_ready_chance);

      // Next beat of the same read, or a new response
      if (rvalid && r_taken && !r_stray && r_current != NONE && reads.exists(r_current)) begin
        r_beat++;
        rdata = reads[r_current].error ? {draw(), draw()} :
            peek(word_of(beat_address(reads[r_current], r_beat)));
        rlast = r_beat == longint'(reads[r_current].len);
      end else if (!rvalid || r_taken) begin
        rvalid = 1'b0;
        r_stray = 1'b0;
        r_current = NONE;
        if (stray_r_cycles.size() != 0 && stray_r_cycles[0] <= cycle) begin
          void'(stray_r_cycles.pop_front());
          rvalid = 1'b1;
          r_stray = 1'b1;
          rid = stray_r_ids.pop_front();
          rdata = {draw(), draw()};
          rresp = RESP_OKAY;
          rlast = 1'b1;
        end else begin
          r_current = pick(1'b0, cycle);
          if (r_current != NONE && !random_chance(draw(), r_valid_chance)) r_current = NONE;
          if (r_current != NONE) begin
            rvalid = 1'b1;
            r_beat = 0;
            rid = reads[r_current].id;
            rresp = reads[r_current].error ? RESP_SLVERR : RESP_OKAY;
            rdata = reads[r_current].error ? {draw(), draw()} :
                peek(word_of(beat_address(reads[r_current], 0)));
            rlast = reads[r_current].len == '0;
          end
        end
      end
      r_taken = 1'b0;

      if (!bvalid || b_taken) begin
        bvalid = 1'b0;
        b_stray = 1'b0;
        b_current = NONE;
        if (stray_b_cycles.size() != 0 && stray_b_cycles[0] <= cycle) begin
          void'(stray_b_cycles.pop_front());
          bvalid = 1'b1;
          b_stray = 1'b1;
          bid = stray_b_ids.pop_front();
          bresp = RESP_OKAY;
        end else begin
          b_current = pick(1'b1, cycle);
          if (b_current != NONE && !random_chance(draw(), b_valid_chance)) b_current = NONE;
          if (b_current != NONE) begin
            bvalid = 1'b1;
            bid = writes[b_current].id;
            bresp = writes[b_current].error ? RESP_SLVERR : RESP_OKAY;
          end
        end
      end
      b_taken = 1'b0;
    end
  end

endmodule
