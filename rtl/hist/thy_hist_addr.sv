// Histogrammer bin address and update FIFO

module thy_hist_addr
  import thy_hist_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
          thy_hist_cfg_if.unit        cfg,
          thy_hist_bin_if.dst         bin,
          thy_hist_update_if.src      update,
          thy_hist_credit_if.src      credit,
          thy_hist_count_if.addr_side count
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned HALF_W = STRIDE_W / 2;
  localparam int unsigned TOF_PRODUCT_W = TOF_BINS_W + STRIDE_W;
  localparam int unsigned PLANE_PRODUCT_W = PLANE_W + STRIDE_W;
  localparam int unsigned ANGLE_PRODUCT_W = ANGLES_W + STRIDE_W;
  localparam int unsigned FIFO_W = $bits(update_t);

  // Stage state
  logic    [           STAGES-1:0]                    valid_q;
  cause_e                                             cause_q           [STAGES];
  logic    [           STAGES-1:0]                    bank_q;
  logic    [           STAGES-1:0]                    kind_q;

  // Half products of each stride
  logic    [TOF_BINS_W+HALF_W-1:0]                    tof_low_q;
  logic    [TOF_BINS_W+HALF_W-1:0]                    tof_high_q;
  logic    [   PLANE_W+HALF_W-1:0]                    plane_low_q;
  logic    [   PLANE_W+HALF_W-1:0]                    plane_high_q;
  logic    [  ANGLES_W+HALF_W-1:0]                    angle_low_q;
  logic    [  ANGLES_W+HALF_W-1:0]                    angle_high_q;
  logic    [         OFFSET_W-1:0]                    radial_bytes_q;

  // Whole products, partial sums, offset and address
  logic    [    TOF_PRODUCT_W-1:0]                    tof_product_q;
  logic    [  PLANE_PRODUCT_W-1:0]                    plane_product_q;
  logic    [  ANGLE_PRODUCT_W-1:0]                    angle_product_q;
  logic    [         OFFSET_W-1:0]                    radial_bytes_2_q;
  logic    [         OFFSET_W-1:0]                    sum_kind_tof_q;
  logic    [         OFFSET_W-1:0]                    sum_plane_angle_q;
  logic    [         OFFSET_W-1:0]                    offset_q;
  logic    [   ADDR_W-1:BIN_SHIFT]                    address_q;

  // FIFO
  update_t                                            fifo_in;
  update_t                                            fifo_head;
  logic                                               fifo_push;
  logic                                               fifo_pop;
  logic                                               fifo_empty;
  logic                                               fifo_full;
  logic    [   UPDATE_COUNT_W-1:0]                    fifo_level;
  logic    [            BANKS-1:0][OUTSTANDING_W-1:0] fifo_held_q;

  // Move the valid bits and causes along
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], bin.valid};
    end
  end

  always_ff @(posedge clk) begin
    cause_q[0] <= bin.cause;
    bank_q[0]  <= bin.bank;
    kind_q[0]  <= bin.bin.kind;
    for (int stage = 1; stage < STAGES; stage++) begin
      cause_q[stage] <= cause_q[stage-1];
      bank_q[stage]  <= bank_q[stage-1];
      kind_q[stage]  <= kind_q[stage-1];
    end

    // Reject an offset at or past the bank size
    if ((cause_q[3] == CAUSE_NONE) && (offset_q >= OFFSET_W'(cfg.bank_size))) begin
      cause_q[4] <= CAUSE_RANGE;
    end
  end

  // Multiply each coordinate by both halves of its stride
  always_ff @(posedge clk) begin
    tof_low_q <= bin.bin.tof * cfg.tof_stride[HALF_W-1:0];
    tof_high_q <= bin.bin.tof * cfg.tof_stride[STRIDE_W-1:HALF_W];
    plane_low_q <= bin.bin.plane * cfg.plane_stride[HALF_W-1:0];
    plane_high_q <= bin.bin.plane * cfg.plane_stride[STRIDE_W-1:HALF_W];
    angle_low_q <= bin.bin.angle * cfg.angle_stride[HALF_W-1:0];
    angle_high_q <= bin.bin.angle * cfg.angle_stride[STRIDE_W-1:HALF_W];
    radial_bytes_q <= OFFSET_W'(bin.bin.radial) << BIN_SHIFT;
  end

  // Join the half products
  always_ff @(posedge clk) begin
    tof_product_q <= TOF_PRODUCT_W'(tof_low_q) + (TOF_PRODUCT_W'(tof_high_q) << HALF_W);
    plane_product_q <= PLANE_PRODUCT_W'(plane_low_q) + (PLANE_PRODUCT_W'(plane_high_q) << HALF_W);
    angle_product_q <= ANGLE_PRODUCT_W'(angle_low_q) + (ANGLE_PRODUCT_W'(angle_high_q) << HALF_W);
    radial_bytes_2_q <= radial_bytes_q;
  end

  // Add the terms in two levels
  always_ff @(posedge clk) begin
    sum_kind_tof_q <= (kind_q[1] ? OFFSET_W'(cfg.kind_stride) : '0) + OFFSET_W'(tof_product_q)
        + radial_bytes_2_q;
    sum_plane_angle_q <= OFFSET_W'(plane_product_q) + OFFSET_W'(angle_product_q);
  end

  always_ff @(posedge clk) begin
    offset_q <= sum_kind_tof_q + sum_plane_angle_q;
  end

  // Add the bank base
  always_ff @(posedge clk) begin
    address_q <= cfg.bank_base[bank_q[3]][ADDR_W-1:BIN_SHIFT] + offset_q[ADDR_W-1:BIN_SHIFT];
  end

  // Queue binned records, report rejected ones
  assign fifo_push = valid_q[4] && (cause_q[4] == CAUSE_NONE);
  assign fifo_in = '{
          bank: bank_q[4],
          kind: kind_q[4],
          word: address_q[ADDR_W-1:WORD_SHIFT],
          lane: LANE_W'(address_q[WORD_SHIFT-1:BIN_SHIFT])
      };

  thy_hist_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(UPDATE_DEPTH)
  ) u_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (fifo_push),
      .wdata(fifo_in),
      .pop  (fifo_pop),
      .rdata(fifo_head),
      .empty(fifo_empty),
      .full (fifo_full),
      .count(fifo_level)
  );

  assign update.valid = !fifo_empty;
  assign update.update = fifo_head;
  assign fifo_pop = update.valid && update.ready;

  assign count.reject = valid_q[4] && (cause_q[4] != CAUSE_NONE);
  assign count.reject_bank = bank_q[4];
  assign count.reject_cause = cause_q[4];

  assign credit.reject = count.reject;
  assign credit.pop = fifo_pop;

  // Count records held per bank for the identities
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_held_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        fifo_held_q[bank] <= fifo_held_q[bank]
            + OUTSTANDING_W'(fifo_push && (fifo_in.bank == 1'(bank)))
            - OUTSTANDING_W'(fifo_pop && (fifo_head.bank == 1'(bank)));
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      count.addr_held[bank] = fifo_held_q[bank];
      for (int stage = 0; stage < STAGES; stage++) begin
        count.addr_held[bank] += OUTSTANDING_W'(valid_q[stage] && (bank_q[stage] == 1'(bank)));
      end
    end
  end

endmodule
