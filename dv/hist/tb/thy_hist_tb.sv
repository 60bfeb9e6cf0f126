// Histogrammer testbench

module thy_hist_tb;
  timeunit 1ns; timeprecision 1ps;

  import thy_hist_pkg::*;
  import thy_hist_tb_pkg::*;

  // 384 MHz, reset changes a little after the rising edge
  localparam realtime HALF_PERIOD = 1.302ns;
  localparam realtime DRIVE_DELAY = 0.4ns;
  localparam longint PROGRESS_STEP = 100_000;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  logic clk;
  logic rst_n;
  logic frame;
  logic irq;
  longint cycle;

  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [AXIS_W-1:0] s_axis_tdata;
  logic s_axis_tlast;

  logic [ID_W-1:0] m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic [LEN_W-1:0] m_axi_awlen;
  logic [SIZE_W-1:0] m_axi_awsize;
  logic [BURST_W-1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [DATA_W-1:0] m_axi_wdata;
  logic [STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [ID_W-1:0] m_axi_bid;
  logic [RESP_W-1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic [LEN_W-1:0] m_axi_arlen;
  logic [SIZE_W-1:0] m_axi_arsize;
  logic [BURST_W-1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [ID_W-1:0] m_axi_rid;
  logic [DATA_W-1:0] m_axi_rdata;
  logic [RESP_W-1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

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

  bit r_stray;
  bit b_stray;
  logic [BANKS-1:0][$bits(bank_state_e)-1:0] bank_state;

  // Device under test
  thy_hist_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (frame),
      .irq          (irq),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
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
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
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

  // Bank states of the control unit
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_state
    assign bank_state[bank] = dut.u_ctrl.bank_state_q[bank];
  end

  // Bus models
  thy_hist_tb_source u_source (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (s_axis_tdata),
      .tlast (s_axis_tlast)
  );

  thy_hist_tb_apb u_apb (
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
      .frame  (frame)
  );

  thy_hist_tb_memory u_memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .r_stray(r_stray),
      .b_stray(b_stray)
  );

  // Monitors
  thy_hist_tb_monitor u_monitor (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .frame        (frame),
      .irq          (irq),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .r_stray      (r_stray),
      .b_stray      (b_stray),
      .bank_state   (bank_state)
  );

  // Test state
  string test_dir;
  string test_name;
  string build_name;
  longint last_cycle;
  longint watchdog;
  longint progress_step;
  bit started;
  bit concluded;

  longint reset_end[longint];
  longint reset_from;
  longint reset_to;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Write mon_end.txt and stop
  function automatic void conclude(input longint last, input string reason);
    int fd;

    if (concluded) return;
    concluded = 1'b1;
    u_monitor.close(last);

    fd = $fopen({test_dir, "/mon_end.txt"}, "w");
    if (fd != 0) begin
      $fdisplay(fd, "cycles %0d", last);
      $fdisplay(fd, "status %s", (reason == "") ? "PASS" : {"FAIL ", reason});
      $fdisplay(fd, "read_wait %0d", u_memory.read_wait);
      $fdisplay(fd, "write_wait %0d", u_memory.write_wait);
      $fclose(fd);
    end

    $display("thy_hist_tb: %0d cycles, %0d records taken, %0d APB accesses, %0d bank closes",
             last + 1, u_monitor.takes, u_monitor.accesses, u_monitor.closes);
    $display(
        "thy_hist_tb: memory %0d reads, %0d writes, %0d strays, %0d dropped by reset, longest wait %0d read and %0d write",
        u_memory.read_count, u_memory.write_count, u_memory.stray_count, u_memory.dropped,
        u_memory.read_wait, u_memory.write_wait);
    if (fd == 0) $display("thy_hist_tb: cannot write %s/mon_end.txt", test_dir);
    if (reason == "" && fd != 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s", test_name, reason);
      $fatal(1, "test failed");
    end
  endfunction

  // Read test.cfg
  function automatic string read_config(input string path);
    int fd;
    int line_number;
    string line;
    bit have_cycles;
    bit have_watchdog;

    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};

    build_name = "?";
    have_cycles = 1'b0;
    have_watchdog = 1'b0;
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;
      if (words.size() != 2) begin
        $fclose(fd);
        return $sformatf("%s:%0d: bad line", path, line_number);
      end
      case (words[0])
        "name": test_name = words[1];
        "build": build_name = words[1];
        "cycles": have_cycles = parse_dec(words[1], last_cycle);
        "watchdog": have_watchdog = parse_dec(words[1], watchdog);
        default: ;
      endcase
    end
    $fclose(fd);
    if (!have_cycles) return {path, ": no cycles"};
    if (!have_watchdog) return {path, ": no watchdog"};
    return "";
  endfunction

  // Read reset.txt into merged spans
  function automatic string read_resets(input string path);
    int fd;
    int line_number;
    string line;
    bit first;
    longint start;

    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};

    first = 1'b1;
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      longint length;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;
      if (words.size() != 2 || !parse_dec(
              words[0], start
          ) || !parse_dec(
              words[1], length
          ) || length < 1) begin
        $fclose(fd);
        return $sformatf("%s:%0d: bad reset line", path, line_number);
      end
      if (first && start != 0) begin
        $fclose(fd);
        return $sformatf("%s:%0d: the first reset must start at cycle 0", path, line_number);
      end
      first = 1'b0;
      if (!reset_end.exists(start) || reset_end[start] < start + length - 1)
        reset_end[start] = start + length - 1;
    end
    $fclose(fd);
    if (first) return {path, ": no power-on reset"};

    // Join spans that overlap or touch
    if (reset_end.first(start) != 0) begin
      longint span_start;
      longint span_end;
      longint joined[longint];

      span_start = start;
      span_end   = reset_end[start];
      while (reset_end.next(
          start
      ) != 0) begin
        if (start <= span_end + 1) begin
          if (reset_end[start] > span_end) span_end = reset_end[start];
        end else begin
          joined[span_start] = span_end;
          span_start = start;
          span_end = reset_end[start];
        end
      end
      joined[span_start] = span_end;
      reset_end = joined;
    end
    return "";
  endfunction

  // Drive reset for one edge
  function automatic void drive_reset(input longint edge_number);
    while (edge_number > reset_to) begin
      longint start;

      if (reset_end.first(start) != 0) begin
        reset_from = start;
        reset_to   = reset_end[start];
        reset_end.delete(start);
      end else begin
        reset_from = -1;
        reset_to   = NEVER;
      end
    end
    rst_n = reset_from < 0 || edge_number < reset_from;
  endfunction

  // Set reset before the falling edge, where the bus models read rst_n for
  // the coming edge
  always @(posedge clk) begin
    #(DRIVE_DELAY);
    if (started) drive_reset(cycle);
  end

  // Main sequence
  initial begin
    string  error;
    longint seed;

    started = 1'b0;
    concluded = 1'b0;
    reset_from = -1;
    reset_to = -1;
    rst_n = 1'b0;

    if (!$value$plusargs("test=%s", test_dir)) begin
      $display("thy_hist_tb: give the test folder with +test=");
      $fatal(1, "no test folder");
    end
    test_name = test_dir;
    if (!$value$plusargs("progress=%d", progress_step)) progress_step = PROGRESS_STEP;
    $display("thy_hist_tb: PENDING %0d BIN_W %0d RINGS_MAX %0d", PENDING, BIN_W, RINGS_MAX);

    // Mark the run failed until it ends at its last cycle
    error = u_monitor.open(test_dir);
    if (error == "") begin
      int fd;

      fd = $fopen({test_dir, "/mon_end.txt"}, "w");
      if (fd == 0) error = {"cannot write ", test_dir, "/mon_end.txt"};
      else begin
        $fdisplay(fd, "cycles 0");
        $fdisplay(fd, "status FAIL the simulation stopped before its last cycle, see its log");
        $fclose(fd);
      end
    end

    // Read the stimulus
    if (error == "") error = read_config({test_dir, "/test.cfg"});
    if (error == "") error = read_resets({test_dir, "/reset.txt"});
    if (error == "") error = u_source.load({test_dir, "/records.txt"});
    if (error == "") error = u_apb.load({test_dir, "/apb.txt"});
    if (error == "") error = u_apb.load_frames({test_dir, "/frame.txt"});
    if (error == "") error = u_memory.load_config({test_dir, "/memory.cfg"});
    if (error == "") error = u_memory.load_errors({test_dir, "/errors.txt"});
    if (error == "") error = u_memory.load_presets({test_dir, "/preset.txt"});
    if (error == "") error = u_memory.load_strays({test_dir, "/stray.txt"});
    if (error == "" && $value$plusargs("seed=%d", seed)) u_memory.reseed(random_t'(seed));
    if (error != "") begin
      $display("thy_hist_tb: %s", error);
      conclude(0, error);
    end
    $display("thy_hist_tb: test %s, build %s, %0d cycles, watchdog %0d", test_name, build_name,
             last_cycle + 1, watchdog);
    $display(
        "thy_hist_tb: %0d records, %0d APB accesses, %0d resets, %0d frame pulses, memory seed %0d",
        u_source.loaded, u_apb.loaded, reset_end.num(), u_apb.frames.num(), u_memory.seed);
    $display(
        "thy_hist_tb: memory latency %0d to %0d read, %0d to %0d write, %0s, %0d error ranges, %0d presets",
        u_memory.read_latency_low, u_memory.read_latency_high, u_memory.write_latency_low,
        u_memory.write_latency_high, u_memory.out_of_order ? "out of order" : "in order",
        u_memory.error_ranges.size(), u_memory.presets.num());

    drive_reset(0);
    started = 1'b1;
  end

  // Stop on an error, the watchdog or the last cycle
  // Every check runs at the falling edge, after the monitors have logged the
  // rising edge before it.
  always @(negedge clk) begin
    longint edge_number;

    edge_number = cycle - 1;
    if (started && !concluded) begin
      if (progress_step > 0 && edge_number % progress_step == 0 && edge_number != 0)
        $display(
            "thy_hist_tb: cycle %0d of %0d, %0d records taken, %0d APB accesses, %0d closes",
            edge_number,
            last_cycle,
            u_monitor.takes,
            u_monitor.accesses,
            u_monitor.closes
        );

      if (u_memory.errors != 0) conclude(edge_number, u_memory.first_error);
      if (u_source.errors != 0) conclude(edge_number, u_source.first_error);
      if (u_apb.error != "") conclude(edge_number, u_apb.error);
      if (watchdog > 0 && edge_number - u_monitor.last_handshake >= watchdog)
        conclude(edge_number, $sformatf("watchdog, no handshake in %0d cycles", watchdog));

      if (edge_number == last_cycle) begin
        longint waiting;

        waiting = u_source.waiting(last_cycle);
        if (waiting != 0) $display("thy_hist_tb: %0d records due were not taken", waiting);
        if (u_apb.accesses.size() != 0)
          conclude(edge_number, $sformatf(
                   "%0d APB accesses not done, the next from %s",
                   u_apb.accesses.size(),
                   u_apb.accesses[0].where
                   ));
        conclude(edge_number, "");
      end
    end
  end

  // Report a run that ends some other way
  final begin
    if (started && !concluded) $display("thy_hist_tb: stopped in cycle %0d", cycle);
  end

endmodule
