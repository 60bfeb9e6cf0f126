// Histogrammer record input

module thy_hist_in
  import thy_hist_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  s_axis_tvalid,
    output logic                                  s_axis_tready,
    input  logic                     [AXIS_W-1:0] s_axis_tdata,
           thy_hist_cfg_if.unit                   cfg,
           thy_hist_record_if.src                 record,
           thy_hist_credit_if.dst                 credit,
           thy_hist_count_if.in_side              count
);

  logic                         ready_q;
  logic    [UPDATE_COUNT_W-1:0] in_flight_q;
  logic                         credit_ok;
  logic                         take;
  logic                         accept;
  single_t                      side_a;
  single_t                      side_b;
  logic                         kind;
  logic                         kind_off;
  cause_e                       cause;

  // Open the port from the second cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Take records while credits last, or always while disabled
  assign credit_ok = (in_flight_q < UPDATE_COUNT_W'(UPDATE_DEPTH));
  assign s_axis_tready = ready_q && (!cfg.enable || (!cfg.hold && credit_ok));
  assign take = s_axis_tvalid && s_axis_tready;
  assign accept = take && cfg.enable;

  // Decode both singles
  assign side_a = '{
          module_index: s_axis_tdata[REC_MODULE_A_LSB+:MODULE_W],
          pos_x: s_axis_tdata[REC_SIDE_A_LSB+SIDE_POS_X_LSB+:POS_W],
          pos_y: s_axis_tdata[REC_SIDE_A_LSB+SIDE_POS_Y_LSB+:POS_W],
          doi: s_axis_tdata[REC_SIDE_A_LSB+SIDE_DOI_LSB+:DOI_W]
      };
  assign side_b = '{
          module_index: s_axis_tdata[REC_MODULE_B_LSB+:MODULE_W],
          pos_x: s_axis_tdata[REC_SIDE_B_LSB+SIDE_POS_X_LSB+:POS_W],
          pos_y: s_axis_tdata[REC_SIDE_B_LSB+SIDE_POS_Y_LSB+:POS_W],
          doi: s_axis_tdata[REC_SIDE_B_LSB+SIDE_DOI_LSB+:DOI_W]
      };
  assign kind = s_axis_tdata[REC_KIND_BIT];

  // Reject a disabled kind, then equal modules
  assign kind_off = (kind == KIND_PROMPT) ? !cfg.prompt_enable : !cfg.delayed_enable;
  always_comb begin
    if (kind_off) begin
      cause = CAUSE_KIND;
    end else if (side_a.module_index == side_b.module_index) begin
      cause = CAUSE_MODULE;
    end else begin
      cause = CAUSE_NONE;
    end
  end

  // Register the record with its bank tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record.valid <= 1'b0;
    end else begin
      record.valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      record.cause <= cause;
      record.record <= '{
          bank: cfg.active_bank,
          kind: kind,
          dt: s_axis_tdata[REC_DT_LSB+:DT_W],
          side_a: side_a,
          side_b: side_b
      };
    end
  end

  // Count credits from acceptance until the record leaves the FIFO or is rejected
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + UPDATE_COUNT_W'(accept) - UPDATE_COUNT_W'(credit.reject)
          - UPDATE_COUNT_W'(credit.pop);
    end
  end

  // Report every take in its own cycle, so a swap at the same edge sees it
  assign count.accept = accept;
  assign count.accept_bank = cfg.active_bank;
  assign count.accept_time = s_axis_tdata[REC_TIME_LSB+:REC_TIME_W];
  assign count.discard = take && !cfg.enable;

  // Report the registered record for the identities
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_held
    assign count.in_held[bank] = OUTSTANDING_W'(record.valid && (record.record.bank == 1'(bank)));
  end

endmodule
