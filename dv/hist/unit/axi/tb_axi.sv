// Memory port unit testbench

module tb_axi;
  import thy_hist_pkg::*;

  // Memory map and limits
  localparam int unsigned TABLE_WORDS = 512;
  localparam logic [WORD_W-1:0] TABLE_FIRST = WORD_W'(40'h40_0000_0000 >> WORD_SHIFT);
  localparam logic [ADDR_W-1:0] CLEAR_BASE = 40'h00_0010_0000;
  localparam logic [ADDR_W-1:0] CLEAR_STEP = 40'h00_0010_0000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned PHASE_LIMIT = 200000;
  localparam int unsigned PROGRESS_STEP = 20000;
  localparam int unsigned IDS = 1 << ID_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  thy_hist_mem_if mem ();
  thy_hist_clear_if clear ();
  thy_hist_bank_if bank ();
  thy_hist_count_if count ();

  logic [   ID_W-1:0] m_axi_awid;
  logic [ ADDR_W-1:0] m_axi_awaddr;
  logic [  LEN_W-1:0] m_axi_awlen;
  logic [ SIZE_W-1:0] m_axi_awsize;
  logic [BURST_W-1:0] m_axi_awburst;
  logic               m_axi_awvalid;
  logic               m_axi_awready;
  logic [ DATA_W-1:0] m_axi_wdata;
  logic [ STRB_W-1:0] m_axi_wstrb;
  logic               m_axi_wlast;
  logic               m_axi_wvalid;
  logic               m_axi_wready;
  logic [   ID_W-1:0] m_axi_bid;
  logic [ RESP_W-1:0] m_axi_bresp;
  logic               m_axi_bvalid;
  logic               m_axi_bready;
  logic [   ID_W-1:0] m_axi_arid;
  logic [ ADDR_W-1:0] m_axi_araddr;
  logic [  LEN_W-1:0] m_axi_arlen;
  logic [ SIZE_W-1:0] m_axi_arsize;
  logic [BURST_W-1:0] m_axi_arburst;
  logic               m_axi_arvalid;
  logic               m_axi_arready;
  logic [   ID_W-1:0] m_axi_rid;
  logic [ DATA_W-1:0] m_axi_rdata;
  logic [ RESP_W-1:0] m_axi_rresp;
  logic               m_axi_rvalid;
  logic               m_axi_rready;

  thy_hist_clear u_clear (
      .clk  (clk),
      .rst_n(rst_n),
      .bank (bank),
      .clear(clear)
  );

  thy_hist_axi u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .mem          (mem),
      .clear        (clear),
      .count        (count),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  always #1 clk = ~clk;

  // Slave requests and responses
  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
  } request_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [RESP_W-1:0] resp;
    logic [ADDR_W-1:0] addr;
    longint            due;
    bit                stray;
  } response_t;

  typedef enum int {
    ENTRY_IDLE,
    ENTRY_READ,
    ENTRY_WAIT,
    ENTRY_WRITE
  } entry_t;

  // Run state
  int unsigned seed;
  int unsigned scale;
  logic [63:0] noise;
  longint cycle;
  int errors;
  string phase_name;

  // Slave settings of the running phase, rates in per mille
  int aw_rate;
  int w_rate;
  int ar_rate;
  int b_rate;
  int r_rate;
  int latency_min;
  int latency_max;
  int b_error_rate;
  int r_error_rate;
  int stray_rate;
  int slave_mode;

  // Table settings of the running phase
  int read_rate;
  int write_rate;
  int rewrite_rate;
  int rready_rate;

  // Slave state
  request_t aw_list[$];
  logic [DATA_W-1:0] beat_data[$];
  logic beat_last[$];
  response_t b_list[$];
  response_t r_list[$];
  bit b_showing;
  bit r_showing;
  response_t b_shown;
  response_t r_shown;
  logic [DATA_W-1:0] r_shown_data;
  int b_outstanding[IDS];
  int r_outstanding[IDS];
  logic [DATA_W-1:0] memory[logic [WORD_W-1:0]];

  // Table stand-in
  entry_t entry_state[PENDING];
  logic [WORD_W-1:0] entry_word[PENDING];
  logic [DATA_W-1:0] entry_data[PENDING];
  bit word_busy[logic [WORD_W-1:0]];
  logic [DATA_W-1:0] image[logic [WORD_W-1:0]];
  int read_order[$];
  int write_order[$];
  bit read_ready_seen;
  bit write_ready_seen;

  // Clear stand-in
  bit clear_request;
  logic [ADDR_W-1:0] clear_base;
  logic [ADDR_W-1:0] clear_size;
  bit clear_running;
  bit clear_failed;
  int clear_dones;
  longint clear_started;

  // Figures
  longint reads_done;
  longint writes_done;
  longint bursts_done;
  longint strays_sent;
  longint strays_seen;
  longint first_clear_aw;
  longint last_clear_aw;
  int passed;
  int passed_max;
  bit aw_held;
  bit clear_waited;
  bit reset_request;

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

  function automatic int rand_range(input int low, input int high);
    return low + int'(rand_below(high - low + 1));
  endfunction

  // Contents of a word never written
  function automatic logic [DATA_W-1:0] pattern(input logic [WORD_W-1:0] word);
    return {~word[31:0], 32'hA5A5_0000 | 32'(word[15:0]), word[31:0], 32'h5A5A_FFFF};
  endfunction

  function automatic logic [DATA_W-1:0] memory_word(input logic [WORD_W-1:0] word);
    return memory.exists(word) ? memory[word] : pattern(word);
  endfunction

  function automatic logic [DATA_W-1:0] image_word(input logic [WORD_W-1:0] word);
    return image.exists(word) ? image[word] : pattern(word);
  endfunction

  task automatic fail(input string event_name, input string expected, input string seen);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $display("FAIL tb_axi seed %0d cycle %0d phase %s %s expected %s seen %s", seed, cycle,
               phase_name, event_name, expected, seen);
    end
  endtask

  // Pick a response that is due, oldest first within its ID
  function automatic int pick_due(ref response_t list[$]);
    int choices[$];
    for (int index = 0; index < list.size(); index++) begin
      bit older = 1'b0;
      for (int earlier = 0; earlier < index; earlier++) begin
        if (list[earlier].id == list[index].id) older = 1'b1;
      end
      if (!older && list[index].due <= cycle) choices.push_back(index);
    end
    if (choices.size() == 0) return -1;
    return choices[rand_below(choices.size())];
  endfunction

  // True when an entry has a request queued for the AXI master
  function automatic bit queued(ref int order[$], input int entry);
    foreach (order[index]) begin
      if (order[index] == entry) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ID with nothing outstanding or queued on one channel
  function automatic logic [ID_W-1:0] stray_id(input bit write_channel);
    for (int attempt = 0; attempt < 16; attempt++) begin
      logic [ID_W-1:0] id;
      case (rand_below(
          3
      ))
        0: id = CLEAR_ID;
        1: id = ID_W'(PENDING + rand_below(IDS - 1 - PENDING));
        default: id = ID_W'(rand_below(PENDING));
      endcase
      if (write_channel && b_outstanding[id] == 0 && !(m_axi_awvalid && m_axi_awid == id)
          && (id == CLEAR_ID || int'(id) >= int'(PENDING) || !queued(
              write_order, int'(id)
          ))) begin
        return id;
      end
      if (!write_channel && r_outstanding[id] == 0 && (int'(id) >= int'(PENDING) || !queued(
              read_order, int'(id)
          ))) begin
        return id;
      end
    end
    return ID_W'(PENDING);
  endfunction

  // Slave and stand-ins back to their reset state
  task automatic reset_models();
    aw_list.delete();
    beat_data.delete();
    beat_last.delete();
    b_list.delete();
    r_list.delete();
    b_showing = 1'b0;
    r_showing = 1'b0;
    for (int id = 0; id < int'(IDS); id++) begin
      b_outstanding[id] = 0;
      r_outstanding[id] = 0;
    end
    for (int entry = 0; entry < int'(PENDING); entry++) begin
      if (entry_state[entry] == ENTRY_WRITE) begin
        image[entry_word[entry]] = memory_word(entry_word[entry]);
      end
      if (entry_state[entry] != ENTRY_IDLE) word_busy.delete(entry_word[entry]);
      entry_state[entry] = ENTRY_IDLE;
    end
    read_order.delete();
    write_order.delete();
    read_ready_seen = 1'b0;
    write_ready_seen = 1'b0;
    clear_running = 1'b0;
    clear_request = 1'b0;
    aw_held = 1'b0;
    clear_waited = 1'b0;
    passed = 0;
    m_axi_awready <= 1'b0;
    m_axi_wready <= 1'b0;
    m_axi_arready <= 1'b0;
    m_axi_bvalid <= 1'b0;
    m_axi_rvalid <= 1'b0;
    mem.read_valid <= 1'b0;
    mem.write_valid <= 1'b0;
    mem.rready <= 1'b0;
    bank.start <= 1'b0;
  endtask

  // Slave: take requests and beats, finish writes
  task automatic slave_take();
    if (m_axi_awvalid && m_axi_awready) begin
      aw_list.push_back('{id: m_axi_awid, addr: m_axi_awaddr, len: m_axi_awlen});
      b_outstanding[m_axi_awid]++;
      if (m_axi_awid == CLEAR_ID) begin
        bursts_done++;
        if (first_clear_aw < 0) first_clear_aw = cycle;
        last_clear_aw = cycle;
      end else begin
        int entry = int'(m_axi_awid);
        if (write_order.size() == 0 || write_order[0] != entry) begin
          fail("AW order", $sformatf("entry %0d", (write_order.size() > 0) ? write_order[0] : -1),
               $sformatf("entry %0d", entry));
        end else begin
          void'(write_order.pop_front());
        end
        if (entry_state[entry] != ENTRY_WRITE || m_axi_awaddr != {entry_word[entry], 4'h0}) begin
          fail($sformatf("AW of entry %0d", entry), $sformatf(
               "write of %h", {entry_word[entry], 4'h0}), $sformatf("%h", m_axi_awaddr));
        end
      end
    end
    if (m_axi_wvalid && m_axi_wready) begin
      beat_data.push_back(m_axi_wdata);
      beat_last.push_back(m_axi_wlast);
      if (!m_axi_wlast) reset_request = 1'b1;
    end
    if (m_axi_arvalid && m_axi_arready) begin
      int entry = int'(m_axi_arid);
      r_outstanding[m_axi_arid]++;
      r_list.push_back('{id: m_axi_arid, resp: chance(r_error_rate) ? 2'b10 : RESP_OKAY,
                       addr: m_axi_araddr, due: cycle + rand_range(latency_min, latency_max),
                       stray: 1'b0});
      if (read_order.size() == 0 || read_order[0] != entry) begin
        fail("AR order", $sformatf("entry %0d", (read_order.size() > 0) ? read_order[0] : -1),
             $sformatf("entry %0d", entry));
      end else begin
        void'(read_order.pop_front());
      end
      if (entry_state[entry] != ENTRY_READ || m_axi_araddr != {entry_word[entry], 4'h0}) begin
        fail($sformatf("AR of entry %0d", entry), $sformatf("read of %h", {entry_word[entry], 4'h0}
             ), $sformatf("%h", m_axi_araddr));
      end
    end

    // Apply every write whose beats have all arrived
    while (aw_list.size() > 0 && beat_data.size() > int'(aw_list[0].len)) begin
      request_t request = aw_list.pop_front();
      logic [RESP_W-1:0] resp = chance(b_error_rate) ? 2'b10 : RESP_OKAY;
      for (int beat = 0; beat <= int'(request.len); beat++) begin
        logic [DATA_W-1:0] data = beat_data.pop_front();
        logic last = beat_last.pop_front();
        logic [WORD_W-1:0] word = WORD_W'((request.addr >> WORD_SHIFT) + ADDR_W'(beat));
        if (last != (beat == int'(request.len))) begin
          fail($sformatf("wlast of beat %0d, id %0d", beat, request.id), $sformatf(
               "%0d", beat == int'(request.len)), $sformatf("%0d", last));
        end
        if (request.id != CLEAR_ID && data != entry_data[request.id]) begin
          fail($sformatf("W data of entry %0d", request.id), $sformatf("%h", entry_data[request.id]
               ), $sformatf("%h", data));
        end
        if (resp == RESP_OKAY) memory[word] = data;
      end
      b_list.push_back('{id: request.id, resp: resp, addr: request.addr,
                       due: cycle + rand_range(latency_min, latency_max), stray: 1'b0});
    end
  endtask

  // Slave: offer responses and set the ready lines
  task automatic slave_offer();
    int owed;
    int index;

    // B channel
    if (b_showing && m_axi_bvalid && m_axi_bready) b_showing = 1'b0;
    if (!b_showing && chance(stray_rate)) begin
      b_shown   = '{id: stray_id(1'b1), resp: RESP_OKAY, addr: '0, due: cycle, stray: 1'b1};
      b_showing = 1'b1;
    end else if (!b_showing && chance(b_rate)) begin
      index = pick_due(b_list);
      if (index >= 0) begin
        b_shown = b_list[index];
        b_list.delete(index);
        b_showing = 1'b1;
      end
    end
    m_axi_bvalid <= b_showing;
    m_axi_bid <= b_showing ? b_shown.id : ID_W'(rand64());
    m_axi_bresp <= b_shown.resp;

    // R channel
    if (r_showing && m_axi_rvalid && m_axi_rready) r_showing = 1'b0;
    if (!r_showing && chance(stray_rate)) begin
      r_shown = '{id: stray_id(1'b0), resp: RESP_OKAY, addr: '0, due: cycle, stray: 1'b1};
      r_shown_data = rand64();
      r_showing = 1'b1;
    end else if (!r_showing && chance(r_rate)) begin
      index = pick_due(r_list);
      if (index >= 0) begin
        r_shown = r_list[index];
        r_list.delete(index);
        r_shown_data = memory_word(r_shown.addr[ADDR_W-1:WORD_SHIFT]);
        r_showing = 1'b1;
      end
    end
    m_axi_rvalid <= r_showing;
    m_axi_rid <= r_showing ? r_shown.id : ID_W'(rand64());
    m_axi_rresp <= r_shown.resp;
    m_axi_rdata <= r_showing ? r_shown_data : {rand64(), rand64()};

    // Ready lines, by the slave's ordering mode
    owed = 0;
    foreach (aw_list[index_aw]) owed += int'(aw_list[index_aw].len) + 1;
    case (slave_mode)
      1: begin
        m_axi_awready <= chance(aw_rate);
        m_axi_wready  <= chance(w_rate) && (owed > beat_data.size());
      end
      2: begin
        m_axi_awready <= chance(
            aw_rate
        ) && m_axi_awvalid && !m_axi_awready && (beat_data.size() - owed > int'(m_axi_awlen));
        m_axi_wready <= chance(w_rate);
      end
      default: begin
        m_axi_awready <= chance(aw_rate);
        m_axi_wready  <= chance(w_rate);
      end
    endcase
    m_axi_arready <= chance(ar_rate);
  endtask

  // Check the responses routed in the cycle that ends
  task automatic check_routing();
    bit r_take = m_axi_rvalid && m_axi_rready;
    bit b_take = m_axi_bvalid && m_axi_bready;
    bit table_r = mem.rvalid && mem.rready;

    if (table_r != (r_take && !r_shown.stray)) begin
      fail($sformatf("R of id %0d to the table", m_axi_rid), $sformatf(
           "%0d", r_take && !r_shown.stray), $sformatf("%0d", table_r));
    end
    if (r_showing && m_axi_rvalid && r_shown.stray && !m_axi_rready && mem.rready) begin
      fail($sformatf("R of id %0d with nothing outstanding", m_axi_rid),
           "taken while the table is ready", "waiting");
    end
    if (m_axi_rready && !mem.rready) begin
      fail("rready", "low while the table holds off", "high");
    end
    if (r_take) begin
      if (r_shown.stray) strays_sent++;
      else r_outstanding[m_axi_rid]--;
    end
    if (mem.bvalid != (b_take && !b_shown.stray && m_axi_bid != CLEAR_ID)) begin
      fail($sformatf("B of id %0d to the table", m_axi_bid), $sformatf(
           "%0d", b_take && !b_shown.stray && m_axi_bid != CLEAR_ID), $sformatf("%0d", mem.bvalid));
    end
    if (clear.bvalid != (b_take && !b_shown.stray && m_axi_bid == CLEAR_ID)) begin
      fail("B to the clear engine", $sformatf(
           "%0d", b_take && !b_shown.stray && m_axi_bid == CLEAR_ID), $sformatf("%0d", clear.bvalid
           ));
    end
    if (b_take) begin
      if (b_shown.stray) begin
        strays_sent++;
      end else begin
        b_outstanding[m_axi_bid]--;
        if (m_axi_bid == CLEAR_ID && b_shown.resp != RESP_OKAY) clear_failed = 1'b1;
      end
    end
    if (count.protocol_error) strays_seen++;
  endtask

  // Table stand-in: take responses, then decide next cycle's pushes
  task automatic table_step();
    if (mem.rvalid && mem.rready) begin
      int entry = int'(mem.rid);
      if (entry_state[entry] != ENTRY_READ) begin
        fail($sformatf("R of entry %0d", entry), "a read outstanding", entry_state[entry].name());
      end else if (mem.rerror != (r_shown.resp != RESP_OKAY)) begin
        fail($sformatf("R error of entry %0d", entry), $sformatf("%0d", r_shown.resp != RESP_OKAY),
             $sformatf("%0d", mem.rerror));
      end else if (mem.rerror) begin
        word_busy.delete(entry_word[entry]);
        entry_state[entry] = ENTRY_IDLE;
      end else begin
        if (mem.rdata != image_word(entry_word[entry])) begin
          fail($sformatf("R data of entry %0d word %h", entry, entry_word[entry]), $sformatf(
               "%h", image_word(entry_word[entry])), $sformatf("%h", mem.rdata));
        end
        entry_state[entry] = ENTRY_WAIT;
        reads_done++;
      end
    end
    if (mem.bvalid) begin
      int entry = int'(mem.bid);
      if (entry_state[entry] != ENTRY_WRITE) begin
        fail($sformatf("B of entry %0d", entry), "a write outstanding", entry_state[entry].name());
      end else if (mem.berror != (b_shown.resp != RESP_OKAY)) begin
        fail($sformatf("B error of entry %0d", entry), $sformatf("%0d", b_shown.resp != RESP_OKAY),
             $sformatf("%0d", mem.berror));
      end else if (mem.berror) begin
        word_busy.delete(entry_word[entry]);
        entry_state[entry] = ENTRY_IDLE;
      end else begin
        image[entry_word[entry]] = entry_data[entry];
        writes_done++;
        if (chance(rewrite_rate)) begin
          entry_state[entry] = ENTRY_WAIT;
        end else begin
          word_busy.delete(entry_word[entry]);
          entry_state[entry] = ENTRY_IDLE;
        end
      end
    end

    // Push on the ready seen in this cycle, as a table that registers its choice
    mem.read_valid  <= 1'b0;
    mem.write_valid <= 1'b0;
    if (mem.read_ready && chance(read_rate)) begin
      int idle[$];
      for (int entry = 0; entry < int'(PENDING); entry++) begin
        if (entry_state[entry] == ENTRY_IDLE) idle.push_back(entry);
      end
      if (idle.size() > 0) begin
        int entry = idle[rand_below(idle.size())];
        logic [WORD_W-1:0] word = TABLE_FIRST + WORD_W'(rand_below(TABLE_WORDS));
        if (!word_busy.exists(word)) begin
          word_busy[word] = 1'b1;
          entry_word[entry] = word;
          entry_state[entry] = ENTRY_READ;
          read_order.push_back(entry);
          mem.read_valid <= 1'b1;
          mem.read_id <= ENTRY_W'(entry);
          mem.read_word <= word;
        end
      end
    end
    if (mem.write_ready && chance(write_rate)) begin
      int waiting[$];
      for (int entry = 0; entry < int'(PENDING); entry++) begin
        if (entry_state[entry] == ENTRY_WAIT) waiting.push_back(entry);
      end
      if (waiting.size() > 0) begin
        int entry = waiting[rand_below(waiting.size())];
        entry_data[entry]  = {rand64(), rand64()};
        entry_state[entry] = ENTRY_WRITE;
        write_order.push_back(entry);
        mem.write_valid <= 1'b1;
        mem.write_id <= ENTRY_W'(entry);
        mem.write_word <= entry_word[entry];
        mem.write_data <= entry_data[entry];
      end
    end
    mem.rready <= chance(rready_rate);
  endtask

  // Clear stand-in and the clear's share of the AW channel
  task automatic clear_step();
    bit new_aw = m_axi_awvalid && !aw_held;
    if (new_aw && m_axi_awid == CLEAR_ID) begin
      passed = 0;
    end else if (new_aw && clear_waited) begin
      passed++;
      passed_max = (passed > passed_max) ? passed : passed_max;
      if (passed > int'(CLEAR_SHARE)) begin
        fail("clear share", $sformatf("a burst after %0d table writes", CLEAR_SHARE), $sformatf(
             "%0d table writes", passed));
      end
    end
    aw_held = m_axi_awvalid && !m_axi_awready;
    clear_waited = clear.burst_valid && !clear.burst_ready;

    if (bank.busy != (clear_running && cycle > clear_started)) begin
      fail("busy", $sformatf("%0d", clear_running && cycle > clear_started), $sformatf(
           "%0d", bank.busy));
    end
    if (bank.done) begin
      clear_dones++;
      if (!clear_running) begin
        fail("done", "a clear running", "none");
      end else begin
        $display("tb_axi: clear of %0d bytes at %h done in %0d cycles, error %0d", clear_size,
                 clear_base, cycle - clear_started, bank.error);
        if (bank.error != clear_failed) begin
          fail("clear error", $sformatf("%0d", clear_failed), $sformatf("%0d", bank.error));
        end
        for (int side = 0; side < 2; side++) begin
          logic [WORD_W-1:0] word = side == 0 ? WORD_W'((clear_base >> WORD_SHIFT) - 1) :
              WORD_W'((clear_base + clear_size) >> WORD_SHIFT);
          if (memory_word(word) != pattern(word)) begin
            fail($sformatf("word %h next to the cleared bank", word), "untouched", $sformatf(
                 "%h", memory_word(word)));
          end
        end
        if (!clear_failed) begin
          for (
              logic [ADDR_W:0] addr = (ADDR_W + 1)'(clear_base);
              addr < (ADDR_W + 1)'(clear_base) + (ADDR_W + 1)'(clear_size);
              addr += (ADDR_W + 1)'(WORD_BYTES)
          ) begin
            logic [WORD_W-1:0] word = addr[ADDR_W-1:WORD_SHIFT];
            if (memory_word(word) != '0) begin
              fail($sformatf("cleared word %h", word), "zero", $sformatf("%h", memory_word(word)));
              break;
            end
          end
        end
        clear_running = 1'b0;
      end
    end
    bank.start <= 1'b0;
    if (clear_request) begin
      clear_request = 1'b0;
      clear_running = 1'b1;
      clear_failed  = 1'b0;
      clear_started = cycle + 1;
      bank.start <= 1'b1;
      bank.bank  <= 1'b0;
      bank.base  <= clear_base;
      bank.size  <= clear_size;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_routing();
      slave_take();
      table_step();
      clear_step();
      slave_offer();
    end else begin
      reset_models();
    end
    if (rst_n && cycle % PROGRESS_STEP == 0) begin
      $display("tb_axi: cycle %0d phase %s reads %0d writes %0d bursts %0d errors %0d", cycle,
               phase_name, reads_done, writes_done, bursts_done, errors);
    end
    cycle++;
  end

  // Phase control, acting between edges
  task automatic tick(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic set_slave(input int low, input int high, input int latency_low,
                           input int latency_high);
    aw_rate = rand_range(low, high);
    w_rate = rand_range(low, high);
    ar_rate = rand_range(low, high);
    b_rate = rand_range(low, high);
    r_rate = rand_range(low, high);
    latency_min = latency_low;
    latency_max = latency_high;
    b_error_rate = 0;
    r_error_rate = 0;
    stray_rate = 0;
    slave_mode = 0;
  endtask

  task automatic set_table(input int reads, input int writes, input int rewrites, input int ready);
    read_rate = reads;
    write_rate = writes;
    rewrite_rate = rewrites;
    rready_rate = ready;
  endtask

  // Dirty a bank and start its clear
  task automatic start_clear(input logic [ADDR_W-1:0] base, input logic [ADDR_W-1:0] size);
    for (
        logic [ADDR_W:0] addr = (ADDR_W + 1)'(base) - (ADDR_W + 1)'(WORD_BYTES);
        addr <= (ADDR_W + 1)'(base) + (ADDR_W + 1)'(size);
        addr += (ADDR_W + 1)'(WORD_BYTES)
    ) begin
      memory.delete(addr[ADDR_W-1:WORD_SHIFT]);
    end
    clear_base = base;
    clear_size = size;
    clear_request = 1'b1;
    tick(1);
  endtask

  // Stop new reads and wait for every transaction and the clear to finish
  task automatic drain();
    int waited = 0;
    bit busy = 1'b1;
    read_rate = 0;
    rewrite_rate = 0;
    write_rate = 1000;
    rready_rate = (rready_rate < 200) ? 200 : rready_rate;
    stray_rate = 0;
    while (busy && waited < int'(PHASE_LIMIT)) begin
      tick(1);
      waited++;
      busy = clear_running || clear_request || b_showing || r_showing || b_list.size() > 0
          || r_list.size() > 0 || aw_list.size() > 0 || m_axi_awvalid || m_axi_wvalid
          || m_axi_arvalid;
      for (int entry = 0; entry < int'(PENDING); entry++) begin
        if (entry_state[entry] != ENTRY_IDLE) busy = 1'b1;
      end
    end
    if (busy) fail("drain", "every transaction finished", "still busy, deadlock");
    tick(2);
    if (strays_seen != strays_sent) begin
      fail("protocol error pulses", $sformatf("%0d", strays_sent), $sformatf("%0d", strays_seen));
      strays_seen = strays_sent;
    end

    // Compare the table's words with the image
    foreach (image[word]) begin
      if (memory_word(word) != image[word]) begin
        fail($sformatf("memory word %h", word), $sformatf("%h", image[word]), $sformatf(
             "%h", memory_word(word)));
      end
    end
  endtask

  longint phase_cycle;
  longint phase_reads;
  longint phase_writes;
  longint phase_bursts;

  task automatic phase_begin(input string name);
    phase_name = name;
    phase_cycle = cycle;
    phase_reads = reads_done;
    phase_writes = writes_done;
    phase_bursts = bursts_done;
    passed_max = 0;
    first_clear_aw = -1;
    last_clear_aw = -1;
  endtask

  task automatic phase_end();
    longint cycles = cycle - phase_cycle;
    $display("tb_axi: phase %s %0d cycles, %0d reads, %0d writes, %0d clear bursts, %0d strays",
             phase_name, cycles, reads_done - phase_reads, writes_done - phase_writes,
             bursts_done - phase_bursts, strays_sent);
  endtask

  // Random traffic with no clear
  task automatic run_random(input int index, input int cycles);
    phase_begin($sformatf("random_%0d", index));
    set_slave(300, 1000, 1, 60);
    set_table(rand_range(300, 1000), rand_range(300, 1000), rand_range(0, 800), rand_range(200, 1000
              ));
    b_error_rate = (index % 2 == 1) ? 20 : 0;
    r_error_rate = (index % 2 == 1) ? 20 : 0;
    tick(cycles);
    drain();
    phase_end();
  endtask

  // Full table load with a clear and a slave that is always ready
  task automatic run_share(input int bursts);
    longint span;
    phase_begin("share");
    set_slave(1000, 1000, 8, 24);
    set_table(1000, 1000, 1000, 1000);
    tick(200);
    start_clear(CLEAR_BASE, ADDR_W'(bursts * CLEAR_BYTES));
    while (clear_running && cycle - phase_cycle < PHASE_LIMIT) tick(1);
    span = last_clear_aw - first_clear_aw;
    $display(
        "tb_axi: share, %0d bursts in %0d cycles, one per %.1f cycles, %0d table writes at most passed a waiting clear",
        bursts, span, real'(span) / real'(bursts - 1), passed_max);
    if (span > longint'((bursts - 1) * (CLEAR_SHARE * 3) + CLEAR_SHARE * 3)) begin
      fail("clear rate", $sformatf("a burst per %0d cycles", CLEAR_SHARE * 3), $sformatf(
           "%0d bursts in %0d cycles", bursts, span));
    end
    drain();
    phase_end();
  endtask

  // Clear and table traffic under a random slave
  task automatic run_clear(input string name, input int mode, input int bursts, input bit errors_on,
                           input logic [ADDR_W-1:0] base);
    phase_begin(name);
    set_slave(300, 1000, 1, 80);
    slave_mode = mode;
    set_table(rand_range(500, 1000), rand_range(500, 1000), 500, rand_range(300, 1000));
    b_error_rate = errors_on ? 30 : 0;
    r_error_rate = errors_on ? 30 : 0;
    tick(100);
    start_clear(base, ADDR_W'(bursts * CLEAR_BYTES));
    while (clear_running && cycle - phase_cycle < PHASE_LIMIT) tick(1);
    drain();
    phase_end();
  endtask

  // Responses with nothing outstanding among the traffic
  task automatic run_stray(input int cycles);
    phase_begin("stray");
    set_slave(300, 1000, 1, 40);
    set_table(800, 800, 300, 700);
    stray_rate = 30;
    start_clear(CLEAR_BASE + 3 * CLEAR_STEP, ADDR_W'(32 * CLEAR_BYTES));
    tick(cycles);
    drain();
    phase_end();
  endtask

  // Reset in the middle of a clear burst, then clear again
  task automatic run_reset();
    int waited = 0;
    phase_begin("reset");
    set_slave(300, 900, 1, 40);
    set_table(800, 800, 500, 700);
    tick(50);
    start_clear(CLEAR_BASE + 4 * CLEAR_STEP, ADDR_W'(64 * CLEAR_BYTES));
    tick(rand_range(20, 200));
    reset_request = 1'b0;
    while (!reset_request && waited < 10000) begin
      tick(1);
      waited++;
    end
    if (!reset_request) fail("reset", "a clear beat in the middle of a burst", "none");
    $display("tb_axi: reset after %0d clear bursts with %0d writes in flight",
             bursts_done - phase_bursts, aw_list.size());
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(2);
    start_clear(CLEAR_BASE + 4 * CLEAR_STEP, ADDR_W'(64 * CLEAR_BYTES));
    while (clear_running && cycle - phase_cycle < PHASE_LIMIT) tick(1);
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
    reads_done = 0;
    writes_done = 0;
    bursts_done = 0;
    strays_sent = 0;
    strays_seen = 0;
    clear_dones = 0;
    passed_max = 0;
    reset_request = 1'b0;
    for (int entry = 0; entry < int'(PENDING); entry++) entry_state[entry] = ENTRY_IDLE;
    set_slave(1000, 1000, 1, 1);
    set_table(0, 0, 0, 0);
    $display("tb_axi: PENDING %0d seed %0d scale %0d", PENDING, seed, scale);

    // Reset
    rst_n = 1'b0;
    tick(8);
    rst_n = 1'b1;
    tick(4);

    for (int index = 0; index < int'(scale); index++) run_random(index, 1000 * int'(scale));
    run_share(64);
    run_clear("clear_random", 0, 32, 1'b0, CLEAR_BASE + CLEAR_STEP);
    run_clear("clear_errors", 0, 32, 1'b1, CLEAR_BASE + 2 * CLEAR_STEP);
    run_clear("aw_first", 1, 32, 1'b0, CLEAR_BASE + 5 * CLEAR_STEP);
    run_clear("w_first", 2, 32, 1'b0, CLEAR_BASE + 6 * CLEAR_STEP);
    run_stray(1000 * int'(scale));
    run_reset();
    run_random(int'(scale), 1000 * int'(scale));

    $display("tb_axi: %0d reads, %0d writes, %0d clear bursts, %0d clears done, %0d strays",
             reads_done, writes_done, bursts_done, clear_dones, strays_sent);
    if (errors == 0) begin
      $display("tb_axi PASS");
      $finish;
    end else begin
      $display("tb_axi FAIL, %0d errors", errors);
      $fatal(1, "tb_axi failed");
    end
  end

endmodule
