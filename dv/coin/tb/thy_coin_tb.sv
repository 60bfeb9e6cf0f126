// Coincidence processor testbench

module thy_coin_tb;
  timeunit 1ns; timeprecision 1ps;

  import thy_coin_pkg::*;
  import thy_coin_tb_pkg::*;

  // 384 MHz, reset and sync change a little after the rising edge
  localparam realtime HALF_PERIOD = 1.302ns;
  localparam realtime DRIVE_DELAY = 0.4ns;
  localparam longint PROGRESS_STEP = 100_000;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  logic clk;
  logic rst_n;
  logic sync;
  longint cycle;

  logic [N_STREAMS-1:0] s_axis_tvalid;
  logic [N_STREAMS-1:0] s_axis_tready;
  logic [AXIS_IN_W*N_STREAMS-1:0] s_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [AXIS_OUT_W-1:0] m_axis_tdata;
  logic m_axis_tlast;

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

  // Device under test
  thy_coin_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sync         (sync),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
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
  thy_coin_tb_source u_source (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (s_axis_tdata)
  );

  thy_coin_tb_sink u_sink (
      .clk   (clk),
      .cycle (cycle),
      .tready(m_axis_tready)
  );

  thy_coin_tb_apb u_apb (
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
      .pready (pready)
  );

  // Monitors and port checks
  thy_coin_tb_monitor u_monitor (
      .clk          (clk),
      .rst_n        (rst_n),
      .sync         (sync),
      .cycle        (cycle),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  thy_coin_tb_protocol u_protocol (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tready(s_axis_tready),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pready       (pready),
      .pslverr      (pslverr)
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
  bit sync_edges[longint];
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
      $fclose(fd);
    end

    $display("thy_coin_tb: %0d cycles, %0d singles taken, %0d records, %0d APB accesses", last + 1,
             u_monitor.takes, u_monitor.records, u_monitor.accesses);
    if (u_apb.options != 0)
      $display(
          "thy_coin_tb: %0d APB access cycles without pready, %0d accesses restarted by reset",
          u_apb.waits,
          u_apb.restarts
      );
    if (fd == 0) $display("thy_coin_tb: cannot write %s/mon_end.txt", test_dir);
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
      string  spaced;

      line_number++;
      spaced = line;
      for (int i = 0; i < spaced.len(); i++) if (spaced.getc(i) == "=") spaced.putc(i, " ");
      words = split_words(spaced);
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

  // Read sync.txt
  function automatic string read_syncs(input string path);
    int fd;
    int line_number;
    string line;

    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};

    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      words_t words;
      longint edge_number;

      line_number++;
      words = split_words(line);
      if (words.size() == 0) continue;
      if (words.size() != 1 || !parse_dec(words[0], edge_number)) begin
        $fclose(fd);
        return $sformatf("%s:%0d: bad sync line", path, line_number);
      end
      sync_edges[edge_number] = 1'b1;
    end
    $fclose(fd);
    return "";
  endfunction

  // Drive reset and sync for one edge
  function automatic void drive_control(input longint edge_number);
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
    sync  = sync_edges.exists(edge_number);
  endfunction

  // Set reset and sync before the falling edge, where the bus models read
  // rst_n for the coming edge
  always @(posedge clk) begin
    #(DRIVE_DELAY);
    if (started) drive_control(cycle);
  end

  // Main sequence
  initial begin
    string error;

    started = 1'b0;
    concluded = 1'b0;
    reset_from = -1;
    reset_to = -1;
    rst_n = 1'b0;
    sync = 1'b0;

    if (!$value$plusargs("test=%s", test_dir)) begin
      $display("thy_coin_tb: give the test folder with +test=");
      $fatal(1, "no test folder");
    end
    test_name = test_dir;
    if (!$value$plusargs("progress=%d", progress_step)) progress_step = PROGRESS_STEP;
    $display("thy_coin_tb: N_STREAMS %0d STREAM_DEPTH %0d MAX_GROUP %0d OPENER_DEPTH %0d",
             N_STREAMS, STREAM_DEPTH, MAX_GROUP, OPENER_DEPTH);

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
    if (error == "") error = read_syncs({test_dir, "/sync.txt"});
    if (error == "") error = u_source.load({test_dir, "/streams.txt"});
    if (error == "") error = u_sink.load({test_dir, "/sink.txt"});
    if (error == "") error = u_apb.load({test_dir, "/apb.txt"});
    if (error == "") error = u_apb.load_options({test_dir, "/apb_drive.txt"});
    if (error != "") begin
      $display("thy_coin_tb: %s", error);
      conclude(0, error);
    end
    $display("thy_coin_tb: test %s, build %s, %0d cycles, watchdog %0d", test_name, build_name,
             last_cycle + 1, watchdog);
    $display("thy_coin_tb: %0d singles, %0d APB accesses, %0d resets, %0d syncs", u_source.loaded,
             u_apb.accesses.size(), reset_end.num(), sync_edges.num());
    if (u_apb.options != 0)
      $display(
          "thy_coin_tb: %0d APB accesses with pprot and reset mode from apb_drive.txt",
          u_apb.options
      );

    // Drive edge 0, the others follow each edge
    drive_control(0);
    u_sink.drive();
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
            "thy_coin_tb: cycle %0d of %0d, %0d singles taken, %0d records, %0d APB accesses",
            edge_number,
            last_cycle,
            u_monitor.takes,
            u_monitor.records,
            u_monitor.accesses
        );

      if (u_protocol.errors != 0) conclude(edge_number, u_protocol.first_error);
      if (u_apb.error != "") conclude(edge_number, u_apb.error);
      if (watchdog > 0 && edge_number - u_monitor.last_handshake >= watchdog)
        conclude(edge_number, $sformatf("watchdog, no handshake in %0d cycles", watchdog));

      if (edge_number == last_cycle) begin
        longint waiting;

        waiting = u_source.waiting(last_cycle);
        if (waiting != 0) $display("thy_coin_tb: %0d singles due were not taken", waiting);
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
    if (started && !concluded) $display("thy_coin_tb: stopped in cycle %0d", cycle);
  end

endmodule
