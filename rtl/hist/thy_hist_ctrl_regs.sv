// Histogrammer APB registers and configuration

module thy_hist_ctrl_regs
  import thy_hist_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    // verilator lint_off UNUSEDSIGNAL // bits 1:0 are ignored
    input  logic                [APB_ADDR_W-1:0] paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                [          31:0] pwdata,
    output logic                [          31:0] prdata,
    output logic                                 pready,
    output logic                                 pslverr,
           thy_hist_cfg_if.ctrl                  cfg,
    input  logic                                 idle,
    input  bank_state_e         [     BANKS-1:0] bank_state,
    input  logic                                 active_bank,
    input  logic                                 pending,
    input  logic                [     BANKS-1:0] closed,
    input  logic                [     BANKS-1:0] cleaned,
    input  logic                [     BANKS-1:0] bank_error,
    input  logic                                 overrun,
    input  logic                                 protocol_error,
    input  logic                [   COUNT_W-1:0] counter_word,
    input  logic                                 counter_mapped,
    output logic                                 enable_set,
    output logic                                 enable_bank,
    output logic                                 enable_clear,
    output logic                                 swap_write,
    output logic                                 snapshot,
    output logic                [     BANKS-1:0] clear_take,
    output logic                [     BANKS-1:0] make_dirty,
    output logic                                 irq
);

  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - 2;
  localparam int unsigned RULES = STATUS_REFUSE_BANK - STATUS_REFUSE_ALIGN + 1;
  localparam int unsigned RULE_ALIGN = STATUS_REFUSE_ALIGN - STATUS_REFUSE_ALIGN;
  localparam int unsigned RULE_OVERLAP = STATUS_REFUSE_OVERLAP - STATUS_REFUSE_ALIGN;
  localparam int unsigned RULE_STRIDE = STATUS_REFUSE_STRIDE - STATUS_REFUSE_ALIGN;
  localparam int unsigned RULE_BANK = STATUS_REFUSE_BANK - STATUS_REFUSE_ALIGN;
  localparam int unsigned HIGH_W = ADDR_W - 32;
  localparam int unsigned SELECT_W = 8;
  localparam logic [ADDR_W:0] ADDR_END = (ADDR_W + 1)'(1) << ADDR_W;

  // Match a word address against a register offset
  function automatic logic word_is(input logic [WORD_ADDR_W-1:0] word,
                                   input logic [APB_ADDR_W-1:0] offset);
    return {word, 2'b00} == offset;
  endfunction

  // Raise ready in the second cycle after reset
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready = ready_q && rst_n;

  // Decode the address
  logic access;
  logic write_access;
  logic decode_load;
  logic [WORD_ADDR_W-1:0] word;

  assign access = psel && penable && pready;
  assign write_access = access && pwrite;
  assign decode_load = psel && !access;
  assign word = paddr[APB_ADDR_W-1:2];

  logic sel_id;
  logic sel_param;
  logic sel_ctrl;
  logic sel_clear;
  logic sel_status;
  logic sel_irq_status;
  logic sel_irq_enable;
  logic sel_module_select;
  logic sel_origin_x;
  logic sel_origin_y;
  logic sel_axis;
  logic sel_depth;
  logic sel_axial;
  logic sel_module_write;
  logic sel_enable_lo;
  logic sel_enable_hi;
  logic sel_plane_select;
  logic sel_plane_data;
  logic sel_doi_scale;
  logic sel_doi_offset;
  logic sel_angles;
  logic sel_radial;
  logic sel_radial_scale;
  logic sel_radial_center;
  logic sel_rings;
  logic sel_z_min;
  logic sel_ring_scale;
  logic sel_tof_bins;
  logic sel_tof_scale;
  logic sel_tof_center;
  logic sel_tof_dt_scale;
  logic sel_kind_stride;
  logic sel_tof_stride;
  logic sel_plane_stride;
  logic sel_angle_stride;
  logic [BANKS-1:0] sel_base_lo;
  logic [BANKS-1:0] sel_base_hi;
  logic sel_size_lo;
  logic sel_size_hi;
  logic sel_config;
  logic mapped;

  assign sel_id = word_is(word, REG_ID);
  assign sel_param = word_is(word, REG_PARAM);
  assign sel_ctrl = word_is(word, REG_CTRL);
  assign sel_clear = word_is(word, REG_CLEAR);
  assign sel_status = word_is(word, REG_STATUS);
  assign sel_irq_status = word_is(word, REG_IRQ_STATUS);
  assign sel_irq_enable = word_is(word, REG_IRQ_ENABLE);
  assign sel_module_select = word_is(word, REG_MODULE_SELECT);
  assign sel_origin_x = word_is(word, REG_MODULE_ORIGIN_X);
  assign sel_origin_y = word_is(word, REG_MODULE_ORIGIN_Y);
  assign sel_axis = word_is(word, REG_MODULE_AXIS);
  assign sel_depth = word_is(word, REG_MODULE_DEPTH);
  assign sel_axial = word_is(word, REG_MODULE_AXIAL);
  assign sel_module_write = word_is(word, REG_MODULE_WRITE);
  assign sel_enable_lo = word_is(word, REG_MODULE_ENABLE_LO);
  assign sel_enable_hi = word_is(word, REG_MODULE_ENABLE_HI);
  assign sel_plane_select = word_is(word, REG_PLANE_SELECT);
  assign sel_plane_data = word_is(word, REG_PLANE_DATA);
  assign sel_doi_scale = word_is(word, REG_DOI_SCALE);
  assign sel_doi_offset = word_is(word, REG_DOI_OFFSET);
  assign sel_angles = word_is(word, REG_ANGLES);
  assign sel_radial = word_is(word, REG_RADIAL);
  assign sel_radial_scale = word_is(word, REG_RADIAL_SCALE);
  assign sel_radial_center = word_is(word, REG_RADIAL_CENTER);
  assign sel_rings = word_is(word, REG_RINGS);
  assign sel_z_min = word_is(word, REG_Z_MIN);
  assign sel_ring_scale = word_is(word, REG_RING_SCALE);
  assign sel_tof_bins = word_is(word, REG_TOF_BINS);
  assign sel_tof_scale = word_is(word, REG_TOF_SCALE);
  assign sel_tof_center = word_is(word, REG_TOF_CENTER);
  assign sel_tof_dt_scale = word_is(word, REG_TOF_DT_SCALE);
  assign sel_kind_stride = word_is(word, REG_KIND_STRIDE);
  assign sel_tof_stride = word_is(word, REG_TOF_STRIDE);
  assign sel_plane_stride = word_is(word, REG_PLANE_STRIDE);
  assign sel_angle_stride = word_is(word, REG_ANGLE_STRIDE);
  assign sel_base_lo[0] = word_is(word, REG_BANK0_BASE_LO);
  assign sel_base_hi[0] = word_is(word, REG_BANK0_BASE_HI);
  assign sel_base_lo[1] = word_is(word, REG_BANK1_BASE_LO);
  assign sel_base_hi[1] = word_is(word, REG_BANK1_BASE_HI);
  assign sel_size_lo = word_is(word, REG_BANK_SIZE_LO);
  assign sel_size_hi = word_is(word, REG_BANK_SIZE_HI);

  assign sel_config = sel_module_write || sel_enable_lo || sel_enable_hi || sel_plane_data ||
                      sel_doi_scale || sel_doi_offset || sel_angles || sel_radial ||
                      sel_radial_scale || sel_radial_center || sel_rings || sel_z_min ||
                      sel_ring_scale || sel_tof_bins || sel_tof_scale || sel_tof_center ||
                      sel_tof_dt_scale || sel_kind_stride || sel_tof_stride ||
                      sel_plane_stride || sel_angle_stride || (sel_base_lo != '0) ||
                      (sel_base_hi != '0) || sel_size_lo || sel_size_hi;
  assign mapped = sel_id || sel_param || sel_ctrl || sel_clear || sel_status || sel_irq_status ||
                  sel_irq_enable || sel_module_select || sel_origin_x || sel_origin_y ||
                  sel_axis || sel_depth || sel_axial || sel_plane_select || sel_config ||
                  counter_mapped;

  // Hold the control and staging registers
  logic enable_q;
  logic ctrl_bank_q;
  logic prompt_q;
  logic delayed_q;
  logic [RULES-1:0] refused_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [BANKS-1:0] error_q;
  logic protocol_q;
  logic [MODULE_W-1:0] module_select_q;
  module_entry_t module_stage_q;
  logic [SELECT_W-1:0] plane_select_q;

  // Hold the configuration
  logic [MODULES-1:0] module_enable_q;
  logic signed [DOI_SCALE_W-1:0] doi_scale_q;
  logic signed [DOI_OFFSET_W-1:0] doi_offset_q;
  logic [ANGLES_W-1:0] angles_q;
  logic [RADIAL_W-1:0] radial_q;
  logic [SCALE_W-1:0] radial_scale_q;
  logic signed [CENTER_W-1:0] radial_center_q;
  logic [RINGS_W-1:0] rings_q;
  logic signed [ZMIN_W-1:0] z_min_q;
  logic [SCALE_W-1:0] ring_scale_q;
  logic [TOF_BINS_W-1:0] tof_bins_q;
  logic [SCALE_W-1:0] tof_scale_q;
  logic signed [CENTER_W-1:0] tof_center_q;
  logic [SCALE_W-1:0] tof_dt_scale_q;
  logic [STRIDE_W-1:0] kind_stride_q;
  logic [STRIDE_W-1:0] tof_stride_q;
  logic [STRIDE_W-1:0] plane_stride_q;
  logic [STRIDE_W-1:0] angle_stride_q;
  logic [ADDR_W-1:0] bank_base_q[BANKS];
  logic [ADDR_W-1:0] bank_size_q;

  // Check the joint rules on the registers. They change only in an access cycle, so the
  // result registered in the setup cycle is exact in the access cycle that follows.
  logic [BANKS-1:0][ADDR_W:0] bank_end;
  logic align_failed;
  logic overlap_failed;
  logic stride_failed;
  logic align_failed_q;
  logic overlap_failed_q;
  logic stride_failed_q;

  always_comb begin
    align_failed = (bank_size_q == '0) || (bank_size_q[PAGE_SHIFT-1:0] != '0);
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_end[bank] = (ADDR_W + 1)'(bank_base_q[bank]) + (ADDR_W + 1)'(bank_size_q);
      align_failed = align_failed || (bank_base_q[bank] == '0) ||
                     (bank_base_q[bank][PAGE_SHIFT-1:0] != '0);
    end
    overlap_failed = (bank_end[0] > ADDR_END) || (bank_end[1] > ADDR_END) ||
                     ((bank_end[0] > (ADDR_W + 1)'(bank_base_q[1])) &&
                      (bank_end[1] > (ADDR_W + 1)'(bank_base_q[0])));
    stride_failed = (kind_stride_q[BIN_SHIFT-1:0] != '0) || (tof_stride_q[BIN_SHIFT-1:0] != '0) ||
                    (plane_stride_q[BIN_SHIFT-1:0] != '0) ||
                    (angle_stride_q[BIN_SHIFT-1:0] != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align_failed_q   <= 1'b1;
      overlap_failed_q <= 1'b0;
      stride_failed_q  <= 1'b0;
    end else begin
      align_failed_q   <= align_failed;
      overlap_failed_q <= overlap_failed;
      stride_failed_q  <= stride_failed;
    end
  end

  // Register the write checks that depend on the address and data in the setup cycle, so
  // that pslverr comes from flops and the current bank states only
  logic unmapped_q;
  logic config_q;
  logic bad_value_q;
  logic ctrl_q;
  logic fixed_change_q;
  logic enable_rise_q;
  logic named_bank_q;
  logic clear_q;
  logic [BANKS-1:0] clear_bits_q;
  logic bad_value;
  logic fixed_change;

  assign bad_value = (sel_angles && (pwdata[ANGLES_W-1:0] == '0)) ||
                     (sel_rings && (32'(pwdata[RINGS_W-1:0]) > RINGS_MAX)) ||
                     (sel_plane_data && (32'(plane_select_q) >= PLANE_ENTRIES));
  assign fixed_change = (pwdata[CTRL_BANK] != ctrl_bank_q) ||
                        (pwdata[CTRL_PROMPT] != prompt_q) ||
                        (pwdata[CTRL_DELAYED] != delayed_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unmapped_q     <= 1'b0;
      config_q       <= 1'b0;
      bad_value_q    <= 1'b0;
      ctrl_q         <= 1'b0;
      fixed_change_q <= 1'b0;
      enable_rise_q  <= 1'b0;
      named_bank_q   <= 1'b0;
      clear_q        <= 1'b0;
      clear_bits_q   <= '0;
    end else begin
      unmapped_q     <= decode_load && !mapped;
      config_q       <= decode_load && pwrite && sel_config;
      bad_value_q    <= decode_load && pwrite && bad_value;
      ctrl_q         <= decode_load && pwrite && sel_ctrl;
      fixed_change_q <= decode_load && pwrite && sel_ctrl && fixed_change;
      enable_rise_q  <= decode_load && pwrite && sel_ctrl && pwdata[CTRL_ENABLE] && !enable_q;
      named_bank_q   <= pwdata[CTRL_BANK];
      clear_q        <= decode_load && pwrite && sel_clear;
      clear_bits_q   <= pwdata[BANKS-1:0];
    end
  end

  // Decide the refusals of the access cycle
  logic config_open;
  logic [RULES-1:0] rule_failed;
  logic config_refused;
  logic enable_refused;
  logic ctrl_refused;
  logic clear_refused;
  logic [BANKS-1:0] clear_blocked;
  logic refused;
  logic taken;

  assign config_open = !enable_q && idle;

  always_comb begin
    rule_failed = '0;
    rule_failed[RULE_ALIGN] = align_failed_q;
    rule_failed[RULE_OVERLAP] = overlap_failed_q;
    rule_failed[RULE_STRIDE] = stride_failed_q;
    rule_failed[RULE_BANK] = bank_state[named_bank_q] != BANK_CLEAN;
    for (int bank = 0; bank < BANKS; bank++) begin
      clear_blocked[bank] = clear_bits_q[bank] && (bank_state[bank] != BANK_DIRTY) &&
                            (bank_state[bank] != BANK_CLOSED);
    end
  end

  assign config_refused = config_q && (!config_open || bad_value_q);
  assign enable_refused = enable_rise_q && (!idle || (rule_failed != '0));
  assign ctrl_refused = (fixed_change_q && !config_open) || enable_refused;
  assign clear_refused = clear_q && (align_failed_q || overlap_failed_q || (clear_blocked != '0));
  assign refused = unmapped_q || config_refused || ctrl_refused || clear_refused;
  assign taken = write_access && !refused;

  // Apply CTRL writes
  logic ctrl_taken;

  assign ctrl_taken = taken && sel_ctrl;
  assign enable_set = ctrl_taken && !enable_q && pwdata[CTRL_ENABLE];
  assign enable_bank = pwdata[CTRL_BANK];
  assign enable_clear = ctrl_taken && enable_q && !pwdata[CTRL_ENABLE];
  assign swap_write = ctrl_taken && pwdata[CTRL_SWAP];
  assign snapshot = ctrl_taken && pwdata[CTRL_SNAPSHOT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q    <= 1'b0;
      ctrl_bank_q <= 1'b0;
      prompt_q    <= 1'b0;
      delayed_q   <= 1'b0;
      refused_q   <= '0;
    end else begin
      if (ctrl_taken) begin
        enable_q    <= pwdata[CTRL_ENABLE];
        ctrl_bank_q <= pwdata[CTRL_BANK];
        prompt_q    <= pwdata[CTRL_PROMPT];
        delayed_q   <= pwdata[CTRL_DELAYED];
      end
      if (write_access && ctrl_q) begin
        refused_q <= enable_refused ? rule_failed : '0;
      end
    end
  end

  // Apply CLEAR writes and base or size writes
  assign clear_take = (taken && sel_clear) ? clear_bits_q : '0;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      make_dirty[bank] = taken && (sel_base_lo[bank] || sel_base_hi[bank] || sel_size_lo ||
                                   sel_size_hi);
    end
  end

  // Write the staging and select registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      module_select_q <= '0;
      module_stage_q  <= '0;
      plane_select_q  <= '0;
      irq_enable_q    <= '0;
    end else if (taken) begin
      if (sel_module_select) begin
        module_select_q <= pwdata[MODULE_W-1:0];
      end
      if (sel_origin_x) begin
        module_stage_q.origin_x <= pwdata[ORIGIN_W-1:0];
      end
      if (sel_origin_y) begin
        module_stage_q.origin_y <= pwdata[ORIGIN_W-1:0];
      end
      if (sel_axis) begin
        module_stage_q.axis_x <= pwdata[VECTOR_W-1:0];
        module_stage_q.axis_y <= pwdata[16+:VECTOR_W];
      end
      if (sel_depth) begin
        module_stage_q.depth_x <= pwdata[VECTOR_W-1:0];
        module_stage_q.depth_y <= pwdata[16+:VECTOR_W];
      end
      if (sel_axial) begin
        module_stage_q.axial    <= pwdata[AXIAL_W-1:0];
        module_stage_q.y_negate <= pwdata[31];
      end
      if (sel_plane_select) begin
        plane_select_q <= pwdata[SELECT_W-1:0];
      end
      if (sel_irq_enable) begin
        irq_enable_q <= pwdata[IRQ_W-1:0];
      end
    end
  end

  // Write the configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      module_enable_q <= '0;
      doi_scale_q     <= '0;
      doi_offset_q    <= '0;
      angles_q        <= ANGLES_RESET;
      radial_q        <= '0;
      radial_scale_q  <= '0;
      radial_center_q <= '0;
      rings_q         <= '0;
      z_min_q         <= '0;
      ring_scale_q    <= '0;
      tof_bins_q      <= '0;
      tof_scale_q     <= '0;
      tof_center_q    <= '0;
      tof_dt_scale_q  <= '0;
      kind_stride_q   <= '0;
      tof_stride_q    <= '0;
      plane_stride_q  <= '0;
      angle_stride_q  <= '0;
      bank_size_q     <= '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_base_q[bank] <= '0;
      end
    end else if (taken) begin
      if (sel_enable_lo) begin
        module_enable_q[31:0] <= pwdata;
      end
      if (sel_enable_hi) begin
        module_enable_q[63:32] <= pwdata;
      end
      if (sel_doi_scale) begin
        doi_scale_q <= pwdata[DOI_SCALE_W-1:0];
      end
      if (sel_doi_offset) begin
        doi_offset_q <= pwdata[DOI_OFFSET_W-1:0];
      end
      if (sel_angles) begin
        angles_q <= pwdata[ANGLES_W-1:0];
      end
      if (sel_radial) begin
        radial_q <= pwdata[RADIAL_W-1:0];
      end
      if (sel_radial_scale) begin
        radial_scale_q <= pwdata[SCALE_W-1:0];
      end
      if (sel_radial_center) begin
        radial_center_q <= pwdata[CENTER_W-1:0];
      end
      if (sel_rings) begin
        rings_q <= pwdata[RINGS_W-1:0];
      end
      if (sel_z_min) begin
        z_min_q <= pwdata[ZMIN_W-1:0];
      end
      if (sel_ring_scale) begin
        ring_scale_q <= pwdata[SCALE_W-1:0];
      end
      if (sel_tof_bins) begin
        tof_bins_q <= pwdata[TOF_BINS_W-1:0];
      end
      if (sel_tof_scale) begin
        tof_scale_q <= pwdata[SCALE_W-1:0];
      end
      if (sel_tof_center) begin
        tof_center_q <= pwdata[CENTER_W-1:0];
      end
      if (sel_tof_dt_scale) begin
        tof_dt_scale_q <= pwdata[SCALE_W-1:0];
      end
      if (sel_kind_stride) begin
        kind_stride_q <= pwdata;
      end
      if (sel_tof_stride) begin
        tof_stride_q <= pwdata;
      end
      if (sel_plane_stride) begin
        plane_stride_q <= pwdata;
      end
      if (sel_angle_stride) begin
        angle_stride_q <= pwdata;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (sel_base_lo[bank]) begin
          bank_base_q[bank][31:0] <= pwdata;
        end
        if (sel_base_hi[bank]) begin
          bank_base_q[bank][ADDR_W-1:32] <= pwdata[HIGH_W-1:0];
        end
      end
      if (sel_size_lo) begin
        bank_size_q[31:0] <= pwdata;
      end
      if (sel_size_hi) begin
        bank_size_q[ADDR_W-1:32] <= pwdata[HIGH_W-1:0];
      end
    end
  end

  // Pulse the table writes in the cycle after the access
  logic module_write_q;
  logic plane_write_q;
  logic signed [PLANE_OFFSET_W-1:0] plane_offset_q;
  logic plane_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      module_write_q <= 1'b0;
      plane_write_q  <= 1'b0;
      plane_offset_q <= '0;
      plane_valid_q  <= 1'b0;
    end else begin
      module_write_q <= taken && sel_module_write;
      plane_write_q  <= taken && sel_plane_data;
      if (taken && sel_plane_data) begin
        plane_offset_q <= pwdata[PLANE_OFFSET_W-1:0];
        plane_valid_q  <= pwdata[31];
      end
    end
  end

  // Collect status flags and interrupts
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_enable_d;
  logic irq_q;

  always_comb begin
    irq_set = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      irq_set[IRQ_CLOSED0+bank]  = closed[bank];
      irq_set[IRQ_CLEARED0+bank] = cleaned[bank];
    end
    irq_set[IRQ_BUS_ERROR] = bank_error != '0;
    irq_set[IRQ_OVERRUN] = overrun;
    irq_set[IRQ_PROTOCOL] = protocol_error;
    irq_status_d = irq_status_q;
    if (taken && sel_irq_status) begin
      irq_status_d = irq_status_q & ~pwdata[IRQ_W-1:0];
    end
    irq_status_d = irq_status_d | irq_set;
    irq_enable_d = (taken && sel_irq_enable) ? pwdata[IRQ_W-1:0] : irq_enable_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
      error_q      <= '0;
      protocol_q   <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q        <= (irq_status_d & irq_enable_d) != '0;
      error_q      <= (error_q & ~clear_take) | bank_error;
      protocol_q   <= protocol_q || protocol_error;
    end
  end

  assign irq = irq_q;

  // Read a register. The word is formed in the cycle before the access cycle and registered,
  // so prdata comes from a flop and holds the registers as they were in that cycle.
  logic [31:0] read_value;
  logic [31:0] read_q;

  always_comb begin
    read_value = '0;
    unique case (1'b1)
      sel_id:            read_value = HIST_ID;
      sel_param: begin
        read_value[6:0]   = 7'(PENDING);
        read_value[8]     = BIN_W == 32;
        read_value[23:16] = 8'(RINGS_MAX);
      end
      sel_ctrl: begin
        read_value[CTRL_ENABLE]  = enable_q;
        read_value[CTRL_BANK]    = ctrl_bank_q;
        read_value[CTRL_PROMPT]  = prompt_q;
        read_value[CTRL_DELAYED] = delayed_q;
      end
      sel_status: begin
        read_value[STATUS_IDLE] = idle;
        read_value[STATUS_ACTIVE_BANK] = active_bank;
        read_value[STATUS_SWAP_PENDING] = pending;
        read_value[STATUS_BANK0_LSB+:3] = bank_state[0];
        read_value[STATUS_BANK1_LSB+:3] = bank_state[1];
        read_value[STATUS_REFUSE_ALIGN+:RULES] = refused_q;
        read_value[STATUS_ERROR0] = error_q[0];
        read_value[STATUS_ERROR1] = error_q[1];
        read_value[STATUS_PROTOCOL] = protocol_q;
      end
      sel_irq_status:    read_value = 32'(irq_status_q);
      sel_irq_enable:    read_value = 32'(irq_enable_q);
      sel_module_select: read_value = 32'(module_select_q);
      sel_origin_x:      read_value = 32'(unsigned'(module_stage_q.origin_x));
      sel_origin_y:      read_value = 32'(unsigned'(module_stage_q.origin_y));
      sel_axis:          read_value = {module_stage_q.axis_y, module_stage_q.axis_x};
      sel_depth:         read_value = {module_stage_q.depth_y, module_stage_q.depth_x};
      sel_axial: begin
        read_value[AXIAL_W-1:0] = module_stage_q.axial;
        read_value[31] = module_stage_q.y_negate;
      end
      sel_enable_lo:     read_value = module_enable_q[31:0];
      sel_enable_hi:     read_value = module_enable_q[63:32];
      sel_plane_select:  read_value = 32'(plane_select_q);
      sel_doi_scale:     read_value = 32'(unsigned'(doi_scale_q));
      sel_doi_offset:    read_value = 32'(unsigned'(doi_offset_q));
      sel_angles:        read_value = 32'(angles_q);
      sel_radial:        read_value = 32'(radial_q);
      sel_radial_scale:  read_value = 32'(radial_scale_q);
      sel_radial_center: read_value = 32'(unsigned'(radial_center_q));
      sel_rings:         read_value = 32'(rings_q);
      sel_z_min:         read_value = 32'(unsigned'(z_min_q));
      sel_ring_scale:    read_value = 32'(ring_scale_q);
      sel_tof_bins:      read_value = 32'(tof_bins_q);
      sel_tof_scale:     read_value = 32'(tof_scale_q);
      sel_tof_center:    read_value = 32'(unsigned'(tof_center_q));
      sel_tof_dt_scale:  read_value = 32'(tof_dt_scale_q);
      sel_kind_stride:   read_value = kind_stride_q;
      sel_tof_stride:    read_value = tof_stride_q;
      sel_plane_stride:  read_value = plane_stride_q;
      sel_angle_stride:  read_value = angle_stride_q;
      sel_base_lo[0]:    read_value = bank_base_q[0][31:0];
      sel_base_hi[0]:    read_value = 32'(bank_base_q[0][ADDR_W-1:32]);
      sel_base_lo[1]:    read_value = bank_base_q[1][31:0];
      sel_base_hi[1]:    read_value = 32'(bank_base_q[1][ADDR_W-1:32]);
      sel_size_lo:       read_value = bank_size_q[31:0];
      sel_size_hi:       read_value = 32'(bank_size_q[ADDR_W-1:32]);
      counter_mapped:    read_value = counter_word;
      default:           read_value = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (decode_load && !pwrite) begin
      read_q <= read_value;
    end else begin
      read_q <= '0;
    end
  end

  assign prdata             = read_q;
  assign pslverr            = access && refused;

  // Drive the configuration
  assign cfg.enable         = enable_q;
  assign cfg.active_bank    = active_bank;
  assign cfg.hold           = pending;
  assign cfg.prompt_enable  = prompt_q;
  assign cfg.delayed_enable = delayed_q;
  assign cfg.module_enable  = module_enable_q;
  assign cfg.doi_scale      = doi_scale_q;
  assign cfg.doi_offset     = doi_offset_q;
  assign cfg.angles         = angles_q;
  assign cfg.radial         = radial_q;
  assign cfg.radial_scale   = radial_scale_q;
  assign cfg.radial_center  = radial_center_q;
  assign cfg.rings          = rings_q;
  assign cfg.z_min          = z_min_q;
  assign cfg.ring_scale     = ring_scale_q;
  assign cfg.tof_bins       = tof_bins_q;
  assign cfg.tof_scale      = tof_scale_q;
  assign cfg.tof_center     = tof_center_q;
  assign cfg.tof_dt_scale   = tof_dt_scale_q;
  assign cfg.kind_stride    = kind_stride_q;
  assign cfg.tof_stride     = tof_stride_q;
  assign cfg.plane_stride   = plane_stride_q;
  assign cfg.angle_stride   = angle_stride_q;
  assign cfg.bank_base      = bank_base_q;
  assign cfg.bank_size      = bank_size_q;
  assign cfg.module_write   = module_write_q;
  assign cfg.module_index   = module_select_q;
  assign cfg.module_entry   = module_stage_q;
  assign cfg.plane_write    = plane_write_q;
  assign cfg.plane_index    = plane_select_q[PLANE_INDEX_W-1:0];
  assign cfg.plane_offset   = plane_offset_q;
  assign cfg.plane_valid    = plane_valid_q;

endmodule
