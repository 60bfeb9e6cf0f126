// Thyone-PET top-level testbench

module thy_tb;
  import thy_pkg::*;
  import thy_tb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  // 384 MHz
  localparam realtime HALF_PERIOD = 1.302ns;
  localparam int INITIAL_RESET = 8;
  localparam longint OVERDUE = 2000;
  localparam longint SETUP_BUDGET = 4_000_000;
  localparam longint PROGRESS_STEP = 100_000;
  localparam int POLL_LIMIT = 100_000;
  localparam int SHOWN_LIMIT = 10;

  // Later records of a backlog leave closer than II, so the port formula is
  // only applied once the sink has been ready for this many cycles before
  // the previous record.
  localparam longint FORMULA_LOOKBACK = 16;
  localparam longint L1 = longint'(SCHED_L1);
  localparam longint G = longint'(SCHED_G);
  localparam longint II = longint'(SCHED_II);
  localparam longint M_MAX = longint'(REPASS_MAX);
  localparam longint RECORD_GAP_MAX = II + G + M_MAX;

  logic clk;
  logic rst_n;
  longint cycle;

  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [AXIS_W-1:0] s_axis_tdata;
  logic [TUSER_W-1:0] s_axis_tuser;
  logic s_axis_tlast;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [AXIS_W-1:0] m_axis_tdata;
  logic m_axis_tlast;

  logic [AXI_ID_W-1:0] s_axi_awid;
  logic [AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [AXI_DATA_W-1:0] s_axi_wdata;
  logic [7:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [AXI_ID_W-1:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [AXI_ID_W-1:0] s_axi_arid;
  logic [AXI_ADDR_W-1:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [AXI_ID_W-1:0] s_axi_rid;
  logic [AXI_DATA_W-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

`ifdef THY_GLS
  // Clock the netlist a little after the testbench, so the monitors read the
  // netlist outputs of the cycle before whatever order Verilator evaluates the
  // cells in. The reset follows later still, so the netlist sees it change in
  // the same cycle as the RTL does.
  localparam realtime GLS_CLOCK_SKEW = 0.1ns;
  localparam realtime GLS_RESET_SKEW = 0.2ns;

  logic dut_clk;
  logic dut_rst_n;

  assign #(GLS_CLOCK_SKEW) dut_clk   = clk;
  assign #(GLS_RESET_SKEW) dut_rst_n = rst_n;
`endif

  // Device under test
  thy_top u_dut (
`ifdef THY_GLS
      .clk          (dut_clk),
      .rst_n        (dut_rst_n),
`else
      .clk          (clk),
      .rst_n        (rst_n),
`endif
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  // Bus models
  thy_tb_axis_source u_source (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (s_axis_tdata),
      .tuser (s_axis_tuser),
      .tlast (s_axis_tlast)
  );

  thy_tb_axis_sink u_sink (
      .clk   (clk),
      .cycle (cycle),
      .tready(m_axis_tready)
  );

  thy_tb_apb_master u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  thy_tb_axi_master u_axi (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awid   (s_axi_awid),
      .awaddr (s_axi_awaddr),
      .awlen  (s_axi_awlen),
      .awsize (s_axi_awsize),
      .awburst(s_axi_awburst),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .wdata  (s_axi_wdata),
      .wstrb  (s_axi_wstrb),
      .wlast  (s_axi_wlast),
      .wvalid (s_axi_wvalid),
      .wready (s_axi_wready),
      .bid    (s_axi_bid),
      .bresp  (s_axi_bresp),
      .bvalid (s_axi_bvalid),
      .bready (s_axi_bready),
      .arid   (s_axi_arid),
      .araddr (s_axi_araddr),
      .arlen  (s_axi_arlen),
      .arsize (s_axi_arsize),
      .arburst(s_axi_arburst),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .rid    (s_axi_rid),
      .rdata  (s_axi_rdata),
      .rresp  (s_axi_rresp),
      .rlast  (s_axi_rlast),
      .rvalid (s_axi_rvalid),
      .rready (s_axi_rready)
  );

  thy_tb_protocol u_protocol (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .psel         (psel),
      .penable      (penable),
      .pready       (pready)
  );

  // Test state
  string test_dir;
  string out_dir;
  int errors;
  int shown;
  bit concluded;
  int records_fd;

  longint base;
  bit base_known;
  longint end_cycle;
  bit end_seen;
  longint max_cycles;

  logic [AXIS_W-1:0] expect_data[$];
  longint expect_cycle[$];
  longint expect_last[$];
  string counter_names[$];
  logic [31:0] counter_values[$];

  int record_count;
  longint last_record;
  bit previous_valid;
  longint previous_record;
  longint ready_since;
  longint reset_release;
  int formula_checked;
  int formula_no_column;
  int formula_stalled;
  int formula_random;

  logic [31:0] ctrl_written;
  int load_bursts;
  bit stall_used;

  logic [31:0] snapshot_values[COUNTERS];
  logic [COUNTERS-1:0] snapshot_read;
  int snapshots_checked;

  command_list_t setup_commands;
  command_list_t stim_commands;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Report a failure, showing only the first few
  function automatic void fail(input string message);
    errors++;
    if (shown < SHOWN_LIMIT) begin
      shown++;
      $display("[cycle %0d] ERROR: %s", stim_cycle(cycle), message);
    end
  endfunction

  function automatic longint stim_cycle(input longint absolute);
    return base_known ? absolute - base : absolute;
  endfunction

  function automatic longint max2(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  // Print the verdict and stop
  function automatic void conclude(input string reason);
    if (concluded) return;
    concluded = 1'b1;
    errors += u_protocol.errors;
    if (records_fd != 0) $fclose(records_fd);

    if (reason != "") $display("thy_tb: stopped early: %s", reason);
    $display("thy_tb: %0d of %0d records seen", record_count, expect_data.size());
    $display("thy_tb: port formula checked on %0d records", formula_checked);
    if (formula_no_column != 0)
      $display(
          "thy_tb: port formula skipped on %0d records, expect.txt gives no t_last",
          formula_no_column
      );
    if (formula_stalled != 0)
      $display("thy_tb: port formula skipped on %0d records after a sink stall", formula_stalled);
    if (formula_random != 0)
      $display("thy_tb: port formula skipped on %0d records after SINKRAND", formula_random);
    $display("thy_tb: counter identity checked on %0d snapshots", snapshots_checked);
    if (u_axi.cuts_checked != 0)
      $display("thy_tb: load port bursts cut in their expected phase checked on %0d resets",
               u_axi.cuts_checked);
    if (u_protocol.first_offers != 0)
      $display(
          "thy_tb: %0d transfers offered in the first cycle after reset", u_protocol.first_offers
      );
    if (u_protocol.errors != 0)
      $display("thy_tb: %0d protocol assertion failures", u_protocol.errors);

    if (errors == 0 && reason == "") begin
      $display("PASS %s", test_dir);
      $finish;
    end else begin
      $display("FAIL %s (%0d errors)", test_dir, errors + (reason != "" ? 1 : 0));
      $fatal(1, "test failed");
    end
  endfunction

  // Read expect.txt
  function automatic bit read_expect(input string path);
    int fd;
    int line_number;
    string line;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return 0;
    end

    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      logic [127:0] value;
      longint number;

      line_number++;
      words = split_words(line);
      if (words.size() == 0 || words[0].getc(0) == "#") continue;
      if (words.size() < 2 || words.size() > 3 || !parse_hex(words[0], value)) begin
        fail($sformatf("%s:%0d: bad record line", path, line_number));
        $fclose(fd);
        return 0;
      end
      expect_data.push_back(value[AXIS_W-1:0]);

      if (words[1] == "-") expect_cycle.push_back(-1);
      else if (parse_dec(words[1], number)) expect_cycle.push_back(number);
      else begin
        fail($sformatf("%s:%0d: bad record cycle", path, line_number));
        $fclose(fd);
        return 0;
      end

      if (words.size() < 3 || words[2] == "-") expect_last.push_back(-1);
      else if (parse_dec(words[2], number)) expect_last.push_back(number);
      else begin
        fail($sformatf("%s:%0d: bad t_last", path, line_number));
        $fclose(fd);
        return 0;
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  // Read expect_counters.txt
  function automatic bit read_counters(input string path);
    int fd;
    string line;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return 0;
    end

    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      longint value;
      bit known;

      words = split_words(line);
      if (words.size() == 0 || words[0].getc(0) == "#") continue;
      known = 1'b0;
      for (int i = 0; i < COUNTERS; i++) if (words[0] == counter_name(i)) known = 1'b1;
      if (words.size() != 2 || !known || !parse_dec(words[1], value) || value < 0) begin
        fail({path, ": bad counter line: ", line});
        continue;
      end
      counter_names.push_back(words[0]);
      counter_values.push_back(value[31:0]);
    end
    $fclose(fd);
    return 1;
  endfunction

  // Check one record against expect.txt and the port formula
  function automatic void check_record(input longint absolute, input logic [AXIS_W-1:0] data);
    int index;
    longint seen;

    index = record_count;
    record_count++;
    seen = stim_cycle(absolute);
    last_record = absolute;
    $fdisplay(records_fd, "%0d %032h", seen, data);

    if (index >= expect_data.size()) begin
      fail($sformatf("record %0d not expected, seen %032h", index, data));
    end else begin
      if (data !== expect_data[index])
        fail($sformatf("record %0d expected %032h, seen %032h", index, expect_data[index], data));
      if (expect_cycle[index] >= 0 && !u_sink.random_seen && seen != expect_cycle[index])
        fail($sformatf(
             "record %0d expected in cycle %0d, seen in cycle %0d", index, expect_cycle[index], seen
             ));
      check_formula(index, absolute, data);
    end

    previous_valid  = 1'b1;
    previous_record = absolute;
  endfunction

  function automatic void check_formula(input int index, input longint absolute,
                                        input logic [AXIS_W-1:0] data);
    longint frame_last;
    longint bound;
    bit settled;

    if (expect_last[index] < 0) begin
      formula_no_column++;
      return;
    end
    if (u_sink.random_seen) begin
      formula_random++;
      return;
    end

    frame_last = base + expect_last[index];
    if (previous_valid) begin
      settled = ready_since <= previous_record - FORMULA_LOOKBACK;
      bound   = max2(frame_last + L1, previous_record + II);
    end else begin
      settled = ready_since <= frame_last;
      bound   = frame_last + L1;
    end
    if (!settled) begin
      formula_stalled++;
      return;
    end

    formula_checked++;
    if (!data[REC_RECENTERED]) begin
      if (absolute != bound)
        fail($sformatf(
             "record %0d left in cycle %0d, port formula gives %0d",
             index,
             stim_cycle(
                 absolute
             ),
             stim_cycle(
                 bound
             )
             ));
    end else begin
      longint extra;

      extra = absolute - bound - G;
      if (extra < 1 || extra > M_MAX)
        fail($sformatf(
             "record %0d re-centered in cycle %0d, port formula gives M = %0d",
             index,
             stim_cycle(
                 absolute
             ),
             extra
             ));
    end
  endfunction

  // Watch the output port
  always @(posedge clk) begin
    if (!rst_n) begin
      previous_valid = 1'b0;
      reset_release  = cycle + 1;
    end
    if (!m_axis_tready) ready_since = cycle + 1;
    if (m_axis_tvalid && m_axis_tready) check_record(cycle, m_axis_tdata);
  end

  // Check the counter identity on every snapshot read back in full
  // The bus is watched rather than the commands, so a snapshot taken by the
  // stimulus is covered as well as the final one.
  always @(posedge clk) begin
    if (!rst_n) begin
      snapshot_read = '0;
    end else if (psel && penable && pready) begin
      logic [APB_ADDR_W-1:0] word;

      word = {paddr[APB_ADDR_W-1:2], 2'b00};
      if (pwrite && word == REG_CTRL && pwdata[CTRL_SNAPSHOT]) snapshot_read = '0;
      for (int i = 0; i < COUNTERS; i++) begin
        if (!pwrite && word == counter_addr(i) && !snapshot_read[i]) begin
          snapshot_values[i] = prdata;
          snapshot_read[i]   = 1'b1;
          if (&snapshot_read) check_snapshot();
        end
      end
    end
  end

  function automatic void check_snapshot();
    logic [31:0] outgoing;

    outgoing = '0;
    for (int i = 1; i < COUNTERS; i++) begin
      if (counter_name(i) != "CNT_RECENTERED") outgoing += snapshot_values[i];
    end
    snapshots_checked++;
    if (snapshot_values[0] != outgoing)
      fail($sformatf(
           "snapshot %0d breaks the counter identity, accepted %0d, sum of the others %0d",
           snapshots_checked,
           snapshot_values[0],
           outgoing
           ));
  endfunction

  // Watchdogs and progress
  always @(posedge clk) begin
    if (!concluded) begin
      if (!base_known && cycle > SETUP_BUDGET) conclude("setup exceeds its cycle budget");

      if (base_known && cycle - base > max_cycles) conclude("test exceeds its cycle budget");

      if (base_known && record_count < expect_data.size()) begin
        longint due;

        due = -1;
        if (expect_cycle[record_count] >= 0 && !u_sink.random_seen)
          due = base + expect_cycle[record_count];
        else if (end_seen) due = max2(end_cycle, last_record) + RECORD_GAP_MAX;
        if (due >= 0 && cycle > due + OVERDUE)
          conclude($sformatf("record %0d overdue by more than %0d cycles", record_count, OVERDUE));
      end

      if (cycle % PROGRESS_STEP == 0 && cycle != 0)
        $display(
            "thy_tb: cycle %0d, %0d of %0d records",
            stim_cycle(
                cycle
            ),
            record_count,
            expect_data.size()
        );
    end
  end

  // APB accesses with their checks
  function automatic void check_slverr(input logic [APB_ADDR_W-1:0] addr, input bit slverr,
                                       input string where);
    if (slverr != !apb_mapped(addr))
      fail($sformatf("%s: pslverr %0d for address %03h", where, slverr, addr));
  endfunction

  task automatic apb_write(input longint start, input logic [APB_ADDR_W-1:0] addr,
                           input logic [31:0] data, input string where);
    logic [31:0] unused;
    bit slverr;
    longint done;

    u_apb.transfer(start, 1'b1, addr, data, unused, slverr, done);
    check_slverr(addr, slverr, where);
    if (addr[APB_ADDR_W-1:2] == REG_CTRL[APB_ADDR_W-1:2]) ctrl_written = data;
  endtask

  task automatic apb_read(input longint start, input logic [APB_ADDR_W-1:0] addr,
                          output logic [31:0] data, input string where);
    bit slverr;
    longint done;

    u_apb.transfer(start, 1'b0, addr, '0, data, slverr, done);
    check_slverr(addr, slverr, where);
  endtask

  task automatic apb_poll(input longint start, input logic [APB_ADDR_W-1:0] addr,
                          input logic [31:0] mask, input logic [31:0] value, input string where);
    logic [31:0] data;
    int reads;

    apb_read(start, addr, data, where);
    reads = 1;
    while ((data & mask) != value && reads < POLL_LIMIT) begin
      apb_read(0, addr, data, where);
      reads++;
    end
    if ((data & mask) != value)
      fail($sformatf("%s: POLL %03h gave up after %0d reads, last %08h", where, addr, reads, data));
  endtask

  // Run one APB command from setup.txt or stim.txt
  task automatic apb_command(input longint start, input thy_tb_command command);
    logic [127:0] addr;
    logic [127:0] data;
    logic [127:0] mask;
    logic [ 31:0] seen;

    if (command.op == "APBW") begin
      if (command.args.size() != 2 || !parse_hex(
              command.args[0], addr
          ) || !parse_hex(
              command.args[1], data
          )) begin
        fail({command.where, ": bad APBW"});
        return;
      end
      apb_write(start, addr[APB_ADDR_W-1:0], data[31:0], command.where);
    end else if (command.op == "APBR") begin
      bit compare;

      compare = command.args.size() == 2 && command.args[1] != "-";
      if (command.args.size() != 2 || !parse_hex(
              command.args[0], addr
          ) || (compare && !parse_hex(
              command.args[1], data
          ))) begin
        fail({command.where, ": bad APBR"});
        return;
      end
      apb_read(start, addr[APB_ADDR_W-1:0], seen, command.where);
      if (compare && seen != data[31:0])
        fail($sformatf(
             "%s: APBR %03h expected %08h, seen %08h",
             command.where,
             addr[APB_ADDR_W-1:0],
             data[31:0],
             seen
             ));
    end else begin
      if (command.args.size() != 3 || !parse_hex(
              command.args[0], addr
          ) || !parse_hex(
              command.args[1], mask
          ) || !parse_hex(
              command.args[2], data
          )) begin
        fail({command.where, ": bad POLL"});
        return;
      end
      apb_poll(start, addr[APB_ADDR_W-1:0], mask[31:0], data[31:0], command.where);
    end
  endtask

  // AXI bursts with their checks
  task automatic axi_write(input longint start, input logic [AXI_ID_W-1:0] id,
                           input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] len,
                           input logic [1:0] burst, input logic [2:0] size, input word_list_t data,
                           input strobe_list_t strobes, input logic [1:0] response,
                           input string where, output longint taken);
    logic [AXI_ID_W-1:0] seen_id;
    logic [1:0] seen_response;
    bit early;
    longint done;

    u_axi.write_burst(start, id, addr, len, burst, size, data, strobes, seen_id, seen_response,
                      early, taken, done);
    if (early) fail($sformatf("%s: B response before the burst was complete", where));
    if (seen_id != id) fail($sformatf("%s: bid %0h, expected %0h", where, seen_id, id));
    if (seen_response != response)
      fail($sformatf("%s: bresp %0d, expected %0d", where, seen_response, response));
  endtask

  // Set the load port stall rate from cycle start
  task automatic axi_stall(input longint start, input thy_tb_command command);
    longint percent;
    longint seed;

    if (command.args.size() != 2 || !parse_dec(
            command.args[0], percent
        ) || !parse_dec(
            command.args[1], seed
        ) || percent < 0 || percent > 100 || seed < 0) begin
      fail({command.where, ": bad AXISTALL"});
      return;
    end
    while (cycle + 1 < start) @(posedge clk);
    u_axi.set_stall(int'(percent), seed[31:0]);
    stall_used = stall_used || (percent != 0);
    $display("thy_tb: load port stalls at %0d percent from cycle %0d", percent, command.cycle);
  endtask

  // Set wlast placement or a hold for the next burst
  task automatic axi_option(input thy_tb_command command);
    longint beat;
    longint from;

    if (command.op == "AXIWLAST") begin
      if (command.args.size() != 1) fail({command.where, ": bad AXIWLAST"});
      else if (command.args[0] == "last") u_axi.set_wlast(u_axi.WLAST_LAST, 0);
      else if (command.args[0] == "late") u_axi.set_wlast(u_axi.WLAST_LATE, 0);
      else if (command.args[0] == "none") u_axi.set_wlast(u_axi.WLAST_NONE, 0);
      else if (parse_dec(command.args[0], beat) && beat >= 0 && beat < 256)
        u_axi.set_wlast(u_axi.WLAST_EARLY, int'(beat));
      else fail({command.where, ": bad AXIWLAST"});
    end else if (command.op == "AXIHOLDW") begin
      if (command.args.size() != 2 || !parse_dec(
              command.args[0], beat
          ) || !parse_dec(
              command.args[1], from
          ) || beat < 0 || beat > 255)
        fail({command.where, ": bad AXIHOLDW"});
      else u_axi.set_hold_beat(int'(beat), base + from);
    end else if (command.op == "AXIHOLDR") begin
      if (command.args.size() != 2 || !parse_dec(
              command.args[0], beat
          ) || !parse_dec(
              command.args[1], from
          ) || beat < 0 || beat > 255)
        fail({command.where, ": bad AXIHOLDR"});
      else u_axi.set_hold_read_beat(int'(beat), base + from);
    end else if (command.op == "AXIRETRY") begin
      if (command.args.size() != 1 || (command.args[0] != "first" && command.args[0] != "second"))
        fail({command.where, ": bad AXIRETRY"});
      else u_axi.set_retry_first(command.args[0] == "first");
    end else if (command.op == "AXICUT") begin
      if (command.args.size() == 1 && command.args[0] == "address")
        u_axi.set_cut(u_axi.CUT_ADDRESS, 0);
      else if (command.args.size() == 1 && command.args[0] == "taken")
        u_axi.set_cut(u_axi.CUT_TAKEN, 0);
      else if (command.args.size() == 1 && command.args[0] == "response")
        u_axi.set_cut(u_axi.CUT_RESPONSE, 0);
      else if (command.args.size() == 2 && command.args[0] == "data" && parse_dec(
              command.args[1], beat
          ) && beat >= 0 && beat <= 256)
        u_axi.set_cut(u_axi.CUT_DATA, int'(beat));
      else fail({command.where, ": bad AXICUT"});
    end else begin
      if (command.args.size() != 1 || !parse_dec(command.args[0], from))
        fail({command.where, ": bad AXIHOLDRESP"});
      else u_axi.set_hold_response(base + from);
    end
  endtask

  function automatic bit is_option(input thy_tb_command command);
    return command.op == "AXISTALL" || command.op == "AXIWLAST" || command.op == "AXIHOLDW"
        || command.op == "AXIHOLDRESP" || command.op == "AXIHOLDR" || command.op == "AXIRETRY"
        || command.op == "AXICUT";
  endfunction

  // Run one AXIW, AXIWS or AXIR and return the cycle its address was taken
  task automatic axi_command(input longint start, input thy_tb_command command,
                             output longint taken);
    longint field[6];
    logic [127:0] addr;
    int beats;
    int words;
    bit early;
    longint done;

    // Read id, len, burst, size and resp as decimal and the address as hex
    taken = -1;
    if (command.args.size() < 6 || !parse_hex(command.args[1], addr)) begin
      fail({command.where, ": bad ", command.op});
      return;
    end
    field[1] = longint'(addr[AXI_ADDR_W-1:0]);
    for (int i = 0; i < 6; i++) begin
      if (i != 1 && !parse_dec(command.args[i], field[i])) begin
        fail({command.where, ": bad ", command.op});
        return;
      end
    end
    beats = int'(field[2][7:0]) + 1;
    words = (command.op == "AXIWS") ? 2 * beats : beats;
    if (command.args.size() != 6 + words) begin
      fail($sformatf("%s: %s needs %0d data fields", command.where, command.op, words));
      return;
    end

    if (command.op != "AXIR") begin
      word_list_t   data;
      strobe_list_t strobes;
      int           step;

      step = (command.op == "AXIWS") ? 2 : 1;
      for (int i = 0; i < beats; i++) begin
        logic [127:0] word;
        logic [127:0] strobe;

        strobe = 128'hFF;
        if (!parse_hex(
                command.args[6+step*i], word
            ) || (step == 2 && (!parse_hex(
                command.args[7+step*i], strobe
            ) || strobe > 128'hFF))) begin
          fail({command.where, ": bad ", command.op, " data"});
          return;
        end
        data.push_back(word[AXI_DATA_W-1:0]);
        strobes.push_back(strobe[7:0]);
      end
      axi_write(start, field[0][AXI_ID_W-1:0], field[1][AXI_ADDR_W-1:0], field[2][7:0],
                field[3][1:0], field[4][2:0], data, strobes, field[5][1:0], command.where, taken);
    end else begin
      read_list_t seen;

      u_axi.read_burst(start, field[0][AXI_ID_W-1:0], field[1][AXI_ADDR_W-1:0], field[2][7:0],
                       field[3][1:0], field[4][2:0], seen, early, taken, done);
      if (early) fail($sformatf("%s: R beat before the AR was taken", command.where));
      for (int i = 0; i < beats; i++) begin
        logic [127:0] word;

        if (seen[i].id != field[0][AXI_ID_W-1:0])
          fail($sformatf("%s: beat %0d rid %0h", command.where, i, seen[i].id));
        if (seen[i].resp != field[5][1:0])
          fail($sformatf(
               "%s: beat %0d rresp %0d, expected %0d", command.where, i, seen[i].resp, field[5][1:0]
               ));
        if (seen[i].last != (i == beats - 1))
          fail($sformatf("%s: beat %0d rlast %0d", command.where, i, seen[i].last));
        if (command.args[6+i] != "-") begin
          if (!parse_hex(command.args[6+i], word)) fail({command.where, ": bad AXIR data"});
          else if (seen[i].data != word[AXI_DATA_W-1:0])
            fail($sformatf(
                 "%s: beat %0d rdata %016h, expected %016h",
                 command.where,
                 i,
                 seen[i].data,
                 word[AXI_DATA_W-1:0]
                 ));
        end
      end
    end
    if (u_axi.hold_problem != "") begin
      fail({command.where, ": ", u_axi.hold_problem});
      u_axi.hold_problem = "";
    end
    if (u_axi.cut_problem != "") begin
      fail({command.where, ": ", u_axi.cut_problem});
      u_axi.cut_problem = "";
    end
    if (u_axi.stall_percent != 0)
      $display(
          "thy_tb: %s from cycle %0d ended in cycle %0d",
          command.op,
          command.cycle,
          stim_cycle(
              cycle
          )
      );
  endtask

  // Load a table file in bursts that never cross 4 KB
  task automatic load_file(input string name, input string where);
    int fd;
    string line;
    string path;
    logic [AXI_ADDR_W-1:0] first;
    logic [AXI_ADDR_W-1:0] next;
    word_list_t data;
    strobe_list_t strobes;
    int words;
    longint taken;

    path = {test_dir, "/", name};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      fail({where, ": cannot open ", path});
      return;
    end

    words = 0;
    first = '0;
    next  = '0;
    forever begin
      words_t fields;
      logic [127:0] addr;
      logic [127:0] word;
      logic [127:0] strobe;
      bit more;

      more = $fgets(line, fd) > 0;
      if (more) begin
        fields = split_words(line);
        if (fields.size() == 0 || fields[0].getc(0) == "#") continue;
        if (fields.size() != 3 || !parse_hex(
                fields[0], addr
            ) || !parse_hex(
                fields[1], word
            ) || !parse_hex(
                fields[2], strobe
            )) begin
          fail({path, ": bad load line: ", line});
          continue;
        end
        words++;
      end

      // Send the open burst when the next word cannot join it
      if (data.size() != 0 && (!more || addr[AXI_ADDR_W-1:0] != next || data.size() == 256
          || next[11:0] == 12'h000)) begin
        axi_write(0, AXI_ID_W'(load_bursts), first, 8'(data.size() - 1), 2'b01, 3'b011, data,
                  strobes, 2'b00, $sformatf("%s burst at %06h", where, first), taken);
        load_bursts++;
        data = {};
        strobes = {};
      end
      if (!more) break;

      if (data.size() == 0) first = addr[AXI_ADDR_W-1:0];
      data.push_back(word[AXI_DATA_W-1:0]);
      strobes.push_back(strobe[7:0]);
      next = addr[AXI_ADDR_W-1:0] + AXI_ADDR_W'(8);
    end
    $fclose(fd);
    $display("thy_tb: loaded %0d words from %s", words, name);
  endtask

  // Setup commands in order
  task automatic run_setup();
    foreach (setup_commands[i]) begin
      thy_tb_command command;
      longint count;

      command = setup_commands[i];
      case (command.op)
        "APBW", "APBR", "POLL": apb_command(0, command);
        "LOAD": begin
          if (command.args.size() != 1) fail({command.where, ": bad LOAD"});
          else load_file(command.args[0], command.where);
        end
        "WAIT": begin
          if (command.args.size() != 1 || !parse_dec(command.args[0], count) || count < 0)
            fail({command.where, ": bad WAIT"});
          else repeat (int'(count)) @(posedge clk);
        end
        default: fail({command.where, ": unknown setup command ", command.op});
      endcase
    end
  endtask

  // Stimulus threads, one per port
  command_list_t beat_commands;
  command_list_t apb_commands;
  command_list_t axi_commands;
  command_list_t reset_commands;

  task automatic play_beats();
    foreach (beat_commands[i]) begin
      thy_tb_command command;
      logic [127:0] data;
      logic [127:0] user;
      logic [127:0] last;
      longint taken;

      command = beat_commands[i];
      if (command.args.size() != 3 || !parse_hex(
              command.args[0], data
          ) || !parse_hex(
              command.args[1], user
          ) || !parse_hex(
              command.args[2], last
          )) begin
        fail({command.where, ": bad BEAT"});
        continue;
      end
      u_source.send(base + command.cycle, data[AXIS_W-1:0], user[TUSER_W-1:0], last[0], taken);
    end
  endtask

  task automatic play_apb();
    foreach (apb_commands[i]) apb_command(base + apb_commands[i].cycle, apb_commands[i]);
  endtask

  function automatic bit is_write(input thy_tb_command command);
    return command.op == "AXIW" || command.op == "AXIWS";
  endfunction

  // A write and a read in the same cycle are offered together
  task automatic play_axi();
    int i;

    i = 0;
    while (i < axi_commands.size()) begin
      thy_tb_command command;
      thy_tb_command other;
      longint write_taken;
      longint read_taken;

      command = axi_commands[i];
      other   = (i + 1 < axi_commands.size()) ? axi_commands[i+1] : null;
      if (command.op == "AXISTALL") begin
        axi_stall(base + command.cycle, command);
        i++;
        continue;
      end
      if (is_option(command)) begin
        axi_option(command);
        i++;
        continue;
      end
      if (other == null || other.cycle != command.cycle || is_option(other)) begin
        axi_command(base + command.cycle, command, write_taken);
        i++;
        continue;
      end

      if (is_write(command) == is_write(other)) begin
        fail({other.where, ": two bursts of one kind in the same cycle"});
        i += 2;
        continue;
      end
      if (!is_write(command)) begin
        other   = command;
        command = axi_commands[i+1];
      end
      if (u_axi.holds_pending())
        fail({command.where, ": hold on a write and read offered together"});
      fork
        axi_command(base + command.cycle, command, write_taken);
        axi_command(base + other.cycle, other, read_taken);
      join
      // Both are taken at once, the bound checker of thy_ref holds the read behind the write
      if (write_taken < 0 || read_taken < 0 || read_taken != write_taken)
        fail($sformatf(
             "%s: AW taken in cycle %0d, AR in cycle %0d, both must be taken together",
             command.where,
             stim_cycle(
                 write_taken
             ),
             stim_cycle(
                 read_taken
             )
             ));
      else
        $display(
            "thy_tb: AW and AR offered in cycle %0d, taken in cycles %0d and %0d",
            command.cycle,
            stim_cycle(
                write_taken
            ),
            stim_cycle(
                read_taken
            )
        );
      i += 2;
    end
  endtask

  task automatic play_resets();
    foreach (reset_commands[i]) begin
      longint count;

      if (!parse_dec(reset_commands[i].args[0], count)) continue;
      while (cycle + 1 < base + reset_commands[i].cycle) @(posedge clk);
      $display("thy_tb: reset in cycle %0d for %0d cycles", reset_commands[i].cycle, count);
      rst_n <= 1'b0;
      ctrl_written = '0;
      repeat (int'(count)) @(posedge clk);
      rst_n <= 1'b1;
    end
  endtask

  // Sort stim.txt by port
  function automatic void split_stimulus();
    longint previous;

    previous  = 0;
    end_seen  = 1'b0;
    end_cycle = -1;
    foreach (stim_commands[i]) begin
      thy_tb_command command;
      logic [127:0] value;
      longint number;

      command = stim_commands[i];
      if (command.cycle < previous) fail({command.where, ": stim.txt is not sorted by cycle"});
      previous = command.cycle;
      if (end_cycle >= 0) fail({command.where, ": command after END"});

      case (command.op)
        "BEAT": beat_commands.push_back(command);
        "APBW", "APBR", "POLL": apb_commands.push_back(command);
        "AXIW", "AXIWS", "AXIR", "AXISTALL", "AXIWLAST", "AXIHOLDW", "AXIHOLDRESP", "AXIHOLDR",
            "AXIRETRY", "AXICUT":
        axi_commands.push_back(command);
        "RESET": begin
          if (command.args.size() != 1 || !parse_dec(command.args[0], number) || number < 1)
            fail({command.where, ": bad RESET"});
          else reset_commands.push_back(command);
        end
        "SINK": begin
          if (command.args.size() != 1 || !parse_dec(command.args[0], number) || number > 1)
            fail({command.where, ": bad SINK"});
          else u_sink.add_level(base + command.cycle, number[0]);
        end
        "SINKRAND": begin
          longint seed;

          if (command.args.size() != 2 || !parse_dec(
                  command.args[0], number
              ) || !parse_dec(
                  command.args[1], seed
              ) || number > 100)
            fail({command.where, ": bad SINKRAND"});
          else u_sink.add_random(base + command.cycle, int'(number), seed[31:0]);
        end
        "END": end_cycle = command.cycle;
        default: fail({command.where, ": unknown command ", command.op});
      endcase
    end
    if (end_cycle < 0) fail("stim.txt has no END");
  endfunction

  // Snapshot the counters and compare them
  task automatic check_counters();
    logic [31:0] values[COUNTERS];
    logic [31:0] unused;
    logic [31:0] outgoing;
    bit slverr;
    longint done;
    int fd;

    u_apb.transfer(0, 1'b1, REG_CTRL,
                   (ctrl_written & ~(32'd1 << CTRL_APPLY)) | (32'd1 << CTRL_SNAPSHOT), unused,
                   slverr, done);
    check_slverr(REG_CTRL, slverr, "snapshot");

    fd = $fopen({out_dir, "/counters.txt"}, "w");
    for (int i = 0; i < COUNTERS; i++) begin
      apb_read(0, counter_addr(i), values[i], counter_name(i));
      if (fd != 0) $fdisplay(fd, "%s %0d", counter_name(i), values[i]);
    end
    if (fd != 0) $fclose(fd);
    else fail({"cannot write ", out_dir, "/counters.txt"});

    foreach (counter_names[j]) begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (counter_name(i) == counter_names[j] && values[i] != counter_values[j])
          fail($sformatf("%s expected %0d, seen %0d", counter_names[j], counter_values[j], values[i]
               ));
      end
    end
    if (counter_names.size() != COUNTERS)
      $display(
          "thy_tb: expect_counters.txt gives %0d of %0d counters", counter_names.size(), COUNTERS
      );

    // Check the counter identity
    outgoing = '0;
    for (int i = 1; i < COUNTERS; i++)
      if (counter_name(i) != "CNT_RECENTERED") outgoing += values[i];
    if (values[0] != outgoing)
      fail($sformatf(
           "counter identity broken, accepted %0d, sum of the others %0d", values[0], outgoing));
  endtask

  // Compare neighbors.txt with expect_neighbors.txt when the model gives it
  function automatic void check_neighbors();
    int expect_fd;
    int seen_fd;
    int index;
    string expect_line;
    string seen_line;

`ifdef THY_GLS
    // Skip the comparison, the selector monitor is not bound to a netlist
    $display("thy_tb: gate-level build, selector results not compared");
    return;
`endif

    expect_fd = $fopen({test_dir, "/expect_neighbors.txt"}, "r");
    if (expect_fd == 0) begin
      $display("thy_tb: no expect_neighbors.txt, selector results not compared");
      return;
    end
    seen_fd = $fopen({out_dir, "/neighbors.txt"}, "r");
    if (seen_fd == 0) begin
      fail("neighbors.txt missing, the selector monitor is not bound");
      $fclose(expect_fd);
      return;
    end

    index = 0;
    forever begin
      words_t expect_words;
      words_t seen_words;
      bit expect_more;
      bit seen_more;

      expect_more = 1'b0;
      while (!expect_more && $fgets(
          expect_line, expect_fd
      ) > 0) begin
        expect_words = split_words(expect_line);
        expect_more  = expect_words.size() != 0 && expect_words[0].getc(0) != "#";
      end
      seen_more = $fgets(seen_line, seen_fd) > 0;
      if (seen_more) seen_words = split_words(seen_line);
      if (!expect_more && !seen_more) break;

      if (expect_more != seen_more) begin
        fail($sformatf("selector result %0d %s", index, seen_more ? "not expected" : "missing"));
        break;
      end
      for (int i = 0; i < expect_words.size() || i < seen_words.size(); i++) begin
        string wanted;
        string got;

        wanted = (i < expect_words.size()) ? expect_words[i] : "nothing";
        got = (i < seen_words.size()) ? seen_words[i] : "nothing";
        if (wanted != got) begin
          fail($sformatf("selector result %0d field %0d expected %s, seen %s", index, i, wanted, got
               ));
          break;
        end
      end
      index++;
    end
    $fclose(expect_fd);
    $fclose(seen_fd);
    $display("thy_tb: %0d selector results compared", index);
  endfunction

  // Main sequence
  initial begin
    string  error;
    longint quiet;

    errors = 0;
    shown = 0;
    concluded = 1'b0;
    records_fd = 0;
    base = 0;
    base_known = 1'b0;
    end_seen = 1'b0;
    end_cycle = -1;
    record_count = 0;
    last_record = 0;
    previous_valid = 1'b0;
    previous_record = 0;
    ready_since = 0;
    reset_release = 0;
    formula_checked = 0;
    formula_no_column = 0;
    formula_stalled = 0;
    formula_random = 0;
    ctrl_written = '0;
    load_bursts = 0;
    stall_used = 1'b0;
    snapshot_read = '0;
    snapshots_checked = 0;
    rst_n = 1'b0;

    if (!$value$plusargs("test=%s", test_dir)) begin
      $display("thy_tb: give the test folder with +test=");
      conclude("no test folder");
    end
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = test_dir;
    $display("thy_tb: test %s, parameters CH_SIDE %0d GRID %0d WIN %0d DOI_BINS %0d", test_dir,
             CH_SIDE, GRID, WIN, DOI_BINS);

    // Read the test files
    if (!read_commands({test_dir, "/setup.txt"}, 1'b0, setup_commands, error)) conclude(error);
    if (!read_commands({test_dir, "/stim.txt"}, 1'b1, stim_commands, error)) conclude(error);
    if (!read_expect({test_dir, "/expect.txt"})) conclude("expect.txt unreadable");
    if (!read_counters({test_dir, "/expect_counters.txt"}))
      conclude("expect_counters.txt unreadable");
    records_fd = $fopen({out_dir, "/records.txt"}, "w");
    if (records_fd == 0) conclude({"cannot write ", out_dir, "/records.txt"});
    $display("thy_tb: %0d setup commands, %0d stimulus commands, %0d records expected",
             setup_commands.size(), stim_commands.size(), expect_data.size());

    // Reset and set up
    repeat (INITIAL_RESET) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_setup();
    base = cycle + 1;
    base_known = 1'b1;
    $display("thy_tb: setup done, cycle 0 is clock %0d", base);

    // Play the stimulus
    split_stimulus();
    if (!$value$plusargs("max_cycles=%d", max_cycles))
      max_cycles = end_cycle + (longint'(expect_data.size()) + 16) * RECORD_GAP_MAX + 20_000;
    if (errors != 0) conclude("stimulus file errors");
    fork
      u_sink.run();
      play_resets();
    join_none
    fork
      play_beats();
      play_apb();
      play_axi();
    join
    while (cycle + 1 < base + end_cycle) @(posedge clk);
    end_cycle = base + end_cycle;
    end_seen  = 1'b1;
    $display("thy_tb: END, %0d beats taken, %0d of %0d records seen", u_source.beats_taken,
             record_count, expect_data.size());
    if (stall_used)
      $display(
          "thy_tb: load port stalls seen: %0d W gaps, %0d cycles of B and %0d of R held",
          u_axi.w_gaps,
          u_axi.b_waits,
          u_axi.r_waits
      );

    // Drain and let the last frames settle
    while (record_count < expect_data.size()) @(posedge clk);
    quiet = max2(max2(end_cycle, last_record), u_source.last_taken) + L1 + 16;
    while (cycle + 1 < quiet) @(posedge clk);
    $display("thy_tb: %0d records seen, taking the counter snapshot", record_count);

    check_counters();
    check_neighbors();

    // Let the bus monitor see the last counter read
    @(posedge clk);
    if (record_count != expect_data.size())
      fail($sformatf("%0d records seen, %0d expected", record_count, expect_data.size()));
    conclude("");
  end

endmodule
