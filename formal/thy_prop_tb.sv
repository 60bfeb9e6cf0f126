// Random run of the property wrappers

module thy_prop_tb;
  import thy_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned REPORT = 50000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Draw a bit that is set with the given percentage
  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // FIFO stimulus
  logic       fifo_push;
  logic [3:0] fifo_wdata;
  logic       fifo_pop;
  logic       fifo_mark;
  logic [3:0] fifo_pick;

  thy_fifo_prop u_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (fifo_push),
      .wdata(fifo_wdata),
      .pop  (fifo_pop),
      .mark (fifo_mark),
      .pick (fifo_pick)
  );

  // Framing stimulus
  logic               beat_take;
  logic [CHNUM_W-1:0] beat_channel;
  logic               beat_tlast;
  logic               frame_enable;
  logic               frame_load_gate;
  logic               reject_request;
  logic [ SLOT_W-1:0] reject_slot;
  logic               launch_request;
  logic [ SLOT_W-1:0] launch_slot;

  thy_ingest_frame_prop u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_take     (beat_take),
      .beat_channel  (beat_channel),
      .beat_tlast    (beat_tlast),
      .enable        (frame_enable),
      .load_gate     (frame_load_gate),
      .reject_request(reject_request),
      .reject_slot   (reject_slot),
      .launch_request(launch_request),
      .launch_slot   (launch_slot)
  );

  // Selector stimulus
  logic              select_valid;
  logic              select_restart;
  logic [DIST_W-1:0] select_distance;
  logic [ IDX_W-1:0] select_index;
  logic [ KEY_W-1:0] select_pick;

  thy_knn_select_prop u_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (select_valid),
      .in_restart (select_restart),
      .in_distance(select_distance),
      .in_index   (select_index),
      .pick       (select_pick)
  );

  // Control stimulus
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic                  m_axis_tready;
  logic                  accepted;
  logic                  drop_full;
  logic [           1:0] drop_load;
  logic                  drop_disabled;
  logic                  err_length;
  logic [           1:0] err_trunc;
  logic                  err_order;
  logic                  verdict_valid;
  logic                  verdict_accept;
  logic                  ctrl_launch;
  logic                  decision_valid;
  logic                  decision_recenter;
  logic                  result_request;
  logic                  port_busy;

  thy_ctrl_prop u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .m_axis_tready    (m_axis_tready),
      .accepted         (accepted),
      .drop_full        (drop_full),
      .drop_load        (drop_load),
      .drop_disabled    (drop_disabled),
      .err_length       (err_length),
      .err_trunc        (err_trunc),
      .err_order        (err_order),
      .verdict_valid    (verdict_valid),
      .verdict_accept   (verdict_accept),
      .launch_request   (ctrl_launch),
      .launch_energy    (ESUM_W'($urandom)),
      .launch_sat_count (SATCNT_W'($urandom)),
      .decision_valid   (decision_valid),
      .decision_recenter(decision_recenter),
      .result_request   (result_request),
      .result_pos       (POS_W'($urandom)),
      .time_value       (STAMP_W'($urandom)),
      .port_busy        (port_busy)
  );

  // Coarse stimulus
  logic               prep_request;
  logic [ CELL_W-1:0] cell_x;
  logic [ CELL_W-1:0] cell_y;
  logic               credit_avail;
  logic               recenter_request;
  logic [ GRID_W-1:0] pick_x;
  logic [ GRID_W-1:0] pick_y;
  logic [KCODE_W-1:0] prep_kcode;

  thy_coarse_prop u_coarse (
      .clk             (clk),
      .rst_n           (rst_n),
      .prep_request    (prep_request),
      .cell_x          (cell_x),
      .cell_y          (cell_y),
      .prep_energy     (ESUM_W'($urandom)),
      .prep_sat_count  (SATCNT_W'($urandom)),
      .prep_kcode      (prep_kcode),
      .credit_avail    (credit_avail),
      .recenter_request(recenter_request),
      .pick_x          (pick_x),
      .pick_y          (pick_y)
  );

  // Draw new inputs away from the clock edge
  always @(negedge clk) begin
    fifo_push <= chance(50);
    fifo_wdata <= 4'($urandom);
    fifo_pop <= chance(45);
    fifo_mark <= chance(10);
    fifo_pick <= 4'($urandom);

    beat_take <= chance(70);
    beat_channel <= chance(
        15
    ) ? '0 : chance(
        85
    ) ? CHNUM_W'(4 * u_frame.u_dut.beat_q) : CHNUM_W'($urandom % 40);
    beat_tlast <= chance(12);
    frame_enable <= chance(95);
    frame_load_gate <= chance(3);
    reject_request <= chance(10);
    reject_slot <= SLOT_W'($urandom);
    launch_request <= chance(10);
    launch_slot <= SLOT_W'($urandom);

    select_valid <= chance(80);
    select_restart <= chance(3);
    select_distance <= DIST_W'($urandom % 48);
    select_index <= IDX_W'($urandom % 16);
    select_pick <= KEY_W'({DIST_W'($urandom % 48), IDX_W'($urandom % 16)});

    psel <= chance(30);
    penable <= chance(50);
    pwrite <= chance(50);
    paddr <= chance(50) ? REG_CTRL : APB_ADDR_W'($urandom % 128);
    pwdata <= $urandom;
    pstrb <= 4'($urandom);
    m_axis_tready <= chance(60);
    accepted <= chance(40);
    drop_full <= chance(8);
    drop_load <= chance(5) ? 2'($urandom) : 2'd0;
    drop_disabled <= chance(5);
    err_length <= chance(5);
    err_trunc <= chance(5) ? 2'($urandom) : 2'd0;
    err_order <= chance(5);
    verdict_valid <= chance(15);
    verdict_accept <= chance(70);
    ctrl_launch <= chance(15);
    decision_valid <= chance(5);
    decision_recenter <= chance(50);
    result_request <= chance(15);
    port_busy <= chance(2);

    prep_request <= chance(20);
    cell_x <= CELL_W'($urandom);
    cell_y <= CELL_W'($urandom);
    credit_avail <= chance(80);
    recenter_request <= chance(60);
    pick_x <= GRID_W'($urandom);
    pick_y <= GRID_W'($urandom);
    prep_kcode <= KCODE_W'($urandom);

    rst_n <= ($time > 40) && ($urandom % 20000 != 0);
  end

  // Run and report
  initial begin
    $display("thy_prop_tb: %0d cycles", CYCLES);
    for (int cycle = 1; cycle <= CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % REPORT == 0) begin
        $display("thy_prop_tb: cycle %0d", cycle);
      end
    end
    $display("thy_prop_tb: PASS");
    $finish;
  end

endmodule
