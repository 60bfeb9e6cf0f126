// Control, status and output unit

module thy_ctrl
  import thy_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    // verilator lint_off UNUSEDSIGNAL // bits 1:0 are ignored
    input  logic               [APB_ADDR_W-1:0] paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic               [APB_DATA_W-1:0] pwdata,
    input  logic               [APB_STRB_W-1:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL // protection is ignored
    input  logic               [APB_PROT_W-1:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic               [APB_DATA_W-1:0] prdata,
    output logic                                pready,
    output logic                                pslverr,
    output logic                                m_axis_tvalid,
    input  logic                                m_axis_tready,
    output logic               [    AXIS_W-1:0] m_axis_tdata,
    output logic                                m_axis_tlast,
           thy_cfg_if.src                       cfg,
           thy_count_if.dst                     count,
           thy_verdict_if.dst                   verdict,
           thy_launch_if.dst                    launch,
           thy_decision_if.dst                  decision,
           thy_result_if.dst                    result,
           thy_time_if.dst                      time_in,
           thy_load_if.ctrl                     load
);

  localparam int unsigned EVENT_COUNTERS = COUNTERS - 1;
  localparam int unsigned CREDIT_COUNT_W = $clog2(CREDITS + 1);
  localparam int unsigned BYTE_SEL_W = $clog2(APB_STRB_W);
  localparam int unsigned WORD_W = APB_ADDR_W - BYTE_SEL_W;
  localparam logic [ENERGY_FIELD_W-1:0] E_HIGH_RESET = '1;
  localparam logic [KCODE_W-1:0] KCODE_CAP = KCODE_W'(KLOG_MAX);

  // Counter order, which is also the register order
  localparam int unsigned CNT_ACCEPTED = 0;
  localparam int unsigned CNT_OUTPUT = 1;
  localparam int unsigned CNT_DROP_FULL = 2;
  localparam int unsigned CNT_DROP_LOAD = 3;
  localparam int unsigned CNT_DROP_DISABLED = 4;
  localparam int unsigned CNT_ENERGY_REJECT = 5;
  localparam int unsigned CNT_ERR_LENGTH = 6;
  localparam int unsigned CNT_ERR_TRUNC = 7;
  localparam int unsigned CNT_ERR_ORDER = 8;
  localparam int unsigned CNT_RECENTERED = 9;

  // Merge a write into a register byte by byte
  function automatic logic [APB_DATA_W-1:0] merge_bytes(input logic [APB_DATA_W-1:0] old_value,
                                                        input logic [APB_DATA_W-1:0] new_value,
                                                        input logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  // Match a register offset
  function automatic logic is_register(input logic [WORD_W-1:0] word,
                                       input logic [APB_ADDR_W-1:0] offset);
    return {word, BYTE_SEL_W'(0)} == offset;
  endfunction

  // Ready one cycle after reset ends
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready = ready_q && rst_n;

  // Decode the access
  logic access;
  logic write_access;
  logic [WORD_W-1:0] word;
  logic counter_window;
  logic mapped;

  assign access = psel && penable && pready;
  assign write_access = access && pwrite;
  assign word = paddr[APB_ADDR_W-1:BYTE_SEL_W];
  assign counter_window = (word >= REG_CNT_ACCEPTED[APB_ADDR_W-1:BYTE_SEL_W]) &&
                          (word <= REG_SNAP_IN_FLIGHT[APB_ADDR_W-1:BYTE_SEL_W]);
  assign mapped = is_register(
      word, REG_ID
  ) || is_register(
      word, REG_PARAM
  ) || is_register(
      word, REG_CTRL
  ) || is_register(
      word, REG_STATUS
  ) || is_register(
      word, REG_CFG_K
  ) || is_register(
      word, REG_CFG_E_LOW
  ) || is_register(
      word, REG_CFG_E_HIGH
  ) || is_register(
      word, REG_ACTIVE
  ) || counter_window;

  // Writes to the control register
  logic ctrl_write;
  logic apply_write;
  logic snapshot_write;

  assign ctrl_write = write_access && is_register(word, REG_CTRL) && pstrb[0];
  assign apply_write = ctrl_write && pwdata[CTRL_APPLY];
  assign snapshot_write = ctrl_write && pwdata[CTRL_SNAPSHOT];

  // Shadow configuration and load request
  logic enable_shadow;
  logic load_request;
  logic [KCODE_W-1:0] kcode_shadow;
  logic [ENERGY_FIELD_W-1:0] e_low_shadow;
  logic [ENERGY_FIELD_W-1:0] e_high_shadow;
  logic [ENERGY_FIELD_W-1:0] e_low_merged;
  logic [ENERGY_FIELD_W-1:0] e_high_merged;

  assign e_low_merged  = ENERGY_FIELD_W'(merge_bytes(APB_DATA_W'(e_low_shadow), pwdata, pstrb));
  assign e_high_merged = ENERGY_FIELD_W'(merge_bytes(APB_DATA_W'(e_high_shadow), pwdata, pstrb));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_shadow <= 1'b0;
      load_request  <= 1'b0;
      kcode_shadow  <= '0;
      e_low_shadow  <= '0;
      e_high_shadow <= E_HIGH_RESET;
    end else if (write_access) begin
      if (ctrl_write) begin
        enable_shadow <= pwdata[CTRL_ENABLE];
        load_request  <= pwdata[CTRL_LOAD_REQ];
      end
      if (is_register(word, REG_CFG_K) && pstrb[0]) begin
        kcode_shadow <= pwdata[KCODE_W-1] ? KCODE_CAP : pwdata[KCODE_W-1:0];
      end
      if (is_register(word, REG_CFG_E_LOW)) begin
        e_low_shadow <= e_low_merged;
      end
      if (is_register(word, REG_CFG_E_HIGH)) begin
        e_high_shadow <= e_high_merged;
      end
    end
  end

  // Copy the shadow one cycle after APPLY, so a shadow written by the same access is taken
  logic apply_q;
  logic enable_active;
  logic [KCODE_W-1:0] kcode_active;
  logic [ENERGY_FIELD_W-1:0] e_low_active;
  logic [ENERGY_FIELD_W-1:0] e_high_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_q <= 1'b0;
    end else begin
      apply_q <= apply_write;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_active <= 1'b0;
      kcode_active  <= '0;
      e_low_active  <= '0;
      e_high_active <= E_HIGH_RESET;
    end else if (apply_q) begin
      enable_active <= enable_shadow;
      kcode_active  <= kcode_shadow;
      e_low_active  <= e_low_shadow;
      e_high_active <= e_high_shadow;
    end
  end

  // Load gate and drain
  logic load_gate;
  logic load_ready_q;
  logic write_pending;
  logic [CREDIT_COUNT_W-1:0] credits_used;

  assign load_gate = load_request || load.port_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_ready_q <= 1'b0;
    end else begin
      load_ready_q <= load_gate && (count.level == '0) && !write_pending;
    end
  end

  assign load.load_ready = load_ready_q;

  assign cfg.enable      = enable_active;
  assign cfg.kcode       = kcode_active;
  assign cfg.e_low       = e_low_active;
  assign cfg.e_high      = e_high_active;
  assign cfg.load_gate   = load_gate;

  // Credits, packer and output FIFO
  logic record_taken;

  thy_ctrl_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .launch       (launch),
      .result       (result),
      .time_in      (time_in),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .credits_used (credits_used),
      .record_taken (record_taken),
      .write_pending(write_pending)
  );

  // Counters
  logic [EVENT_COUNTERS-1:0][COUNTER_STEP_W-1:0] step;
  logic [COUNTER_W-1:0] in_flight;
  // verilator lint_off UNUSEDSIGNAL // read by the bound checker
  logic [EVENT_COUNTERS-1:0][COUNTER_W-1:0] counter;
  // verilator lint_on UNUSEDSIGNAL
  logic [COUNTERS-1:0][COUNTER_W-1:0] snapped;

  // Two frames of one kind can end in the same cycle
  always_comb begin
    step                    = '0;
    step[CNT_ACCEPTED]      = COUNTER_STEP_W'(count.accepted);
    step[CNT_OUTPUT]        = COUNTER_STEP_W'(record_taken);
    step[CNT_DROP_FULL]     = COUNTER_STEP_W'(count.drop_full);
    step[CNT_DROP_LOAD]     = count.drop_load;
    step[CNT_DROP_DISABLED] = COUNTER_STEP_W'(count.drop_disabled);
    step[CNT_ENERGY_REJECT] = COUNTER_STEP_W'(verdict.valid && !verdict.accept);
    step[CNT_ERR_LENGTH]    = COUNTER_STEP_W'(count.err_length);
    step[CNT_ERR_TRUNC]     = count.err_trunc;
    step[CNT_ERR_ORDER]     = COUNTER_STEP_W'(count.err_order);
    step[CNT_RECENTERED]    = COUNTER_STEP_W'(decision.valid && decision.recenter);
  end

  assign in_flight = COUNTER_W'(count.level) + COUNTER_W'(credits_used);

  thy_ctrl_count #(
      .EVENT_COUNTERS(EVENT_COUNTERS)
  ) u_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (step),
      .in_flight(in_flight),
      .snapshot (snapshot_write),
      .live     (counter),
      .snapped  (snapped)
  );

  // Register read
  logic [APB_DATA_W-1:0] read_value;
  logic [$clog2(COUNTERS)-1:0] counter_index;

  assign counter_index = $clog2(COUNTERS)'(word - REG_CNT_ACCEPTED[APB_ADDR_W-1:BYTE_SEL_W]);

  always_comb begin
    read_value = '0;
    if (is_register(word, REG_ID)) begin
      read_value = ID_VALUE;
    end else if (is_register(word, REG_PARAM)) begin
      read_value[PARAM_CH_SIDE_LSB+:PARAM_CH_SIDE_W] = PARAM_CH_SIDE_W'(CH_SIDE);
      read_value[PARAM_GRID_LSB+:PARAM_GRID_W] = PARAM_GRID_W'(GRID);
      read_value[PARAM_WIN_LSB+:PARAM_WIN_W] = PARAM_WIN_W'(WIN);
      read_value[PARAM_DOI_BINS_LSB+:PARAM_DOI_BINS_W] = PARAM_DOI_BINS_W'(DOI_BINS);
    end else if (is_register(word, REG_CTRL)) begin
      read_value[CTRL_ENABLE]   = enable_shadow;
      read_value[CTRL_LOAD_REQ] = load_request;
    end else if (is_register(word, REG_STATUS)) begin
      read_value[STATUS_LOAD_READY] = load_ready_q;
      read_value[STATUS_IDLE] = (count.level == '0) && (credits_used == '0);
      read_value[STATUS_ENABLED] = enable_active;
      read_value[STATUS_LOAD_GATE] = load_gate;
      read_value[STATUS_LEVEL_LSB+:LEVEL_W] = count.level;
      read_value[STATUS_CREDITS_LSB+:CREDIT_COUNT_W] = credits_used;
    end else if (is_register(word, REG_CFG_K)) begin
      read_value[KCODE_W-1:0] = kcode_shadow;
    end else if (is_register(word, REG_CFG_E_LOW)) begin
      read_value[ENERGY_FIELD_W-1:0] = e_low_shadow;
    end else if (is_register(word, REG_CFG_E_HIGH)) begin
      read_value[ENERGY_FIELD_W-1:0] = e_high_shadow;
    end else if (is_register(word, REG_ACTIVE)) begin
      read_value[ACTIVE_ENABLE] = enable_active;
      read_value[ACTIVE_KCODE_LSB+:KCODE_W] = kcode_active;
    end else if (counter_window) begin
      read_value = snapped[counter_index];
    end
  end

  assign prdata  = (access && !pwrite) ? read_value : '0;
  assign pslverr = access && !mapped;

endmodule
