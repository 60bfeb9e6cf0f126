// Ingest channel table and calibration pipeline

module thy_ingest_cal
  import thy_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      show,
    input  logic                                      show_first,
    input  logic                                      show_last,
    input  logic       [    BEAT_W-1:0]               show_beat,
    input  logic       [    SLOT_W-1:0]               show_slot,
    input  logic       [    AXIS_W-1:0]               tdata,
    input  logic       [     LANES-1:0]               tuser_hit,
    input  thy_evcfg_t                                live_cfg,
    output logic                                      beat_valid,
    output logic                                      beat_first,
    output logic                                      beat_last,
    output logic       [    BEAT_W-1:0]               beat_index,
    output logic       [    SLOT_W-1:0]               beat_slot,
    output logic       [     LANES-1:0][CHARGE_W-1:0] beat_charge,
    output logic       [     LANES-1:0]               beat_sat,
    output logic       [     LANES-1:0][ STAMP_W-1:0] beat_stamp,
    output logic       [     LANES-1:0]               beat_hit,
    output thy_evcfg_t                                beat_cfg,
    output logic       [      N_CH-1:0]               channel_mask,
    input  logic                                      table_req,
    input  logic                                      table_we,
    input  logic       [ TBL_IDX_W-1:0]               table_index,
    input  logic       [TBL_DATA_W-1:0]               table_wdata,
    output logic       [TBL_DATA_W-1:0]               table_rdata
);

  localparam int unsigned LANE_IDX_W = BEAT_W + LANE_SEL_W;
  localparam int unsigned DIFF_W = CHARGE_W;
  localparam int unsigned PROD_W = DIFF_W + GAIN_W;
  localparam int unsigned GAIN_FRAC_W = 15;
  localparam int unsigned ROUND_W = PROD_W - GAIN_FRAC_W;
  localparam logic [CHARGE_W-1:0] CHARGE_MAX = '1;

  // Table word fields
  localparam int unsigned PED_LSB = 0;
  localparam int unsigned GAIN_LSB = 16;
  localparam int unsigned MASK_BIT = 32;

  logic [PED_W-1:0] pedestal[N_CH];
  logic [GAIN_W-1:0] gain[N_CH];
  logic [N_CH-1:0] mask;

  logic table_read_q;
  logic [CH_W-1:0] table_index_q;
  logic [TBL_DATA_W-1:0] table_word;

  // Lookup for the incoming beat
  logic [LANES-1:0][PED_W-1:0] look_pedestal;
  logic [LANES-1:0][GAIN_W-1:0] look_gain;
  logic [LANES-1:0] look_mask;

  // Stage 1, input register
  logic s1_valid;
  logic s1_first;
  logic s1_last;
  logic [BEAT_W-1:0] s1_beat;
  logic [SLOT_W-1:0] s1_slot;
  logic [LANES-1:0][CHARGE_W-1:0] s1_charge;
  logic [LANES-1:0][STAMP_W-1:0] s1_stamp;
  logic [LANES-1:0] s1_hit;
  logic [LANES-1:0][PED_W-1:0] s1_pedestal;
  logic [LANES-1:0][GAIN_W-1:0] s1_gain;
  logic [LANES-1:0] s1_mask;
  thy_evcfg_t s1_cfg;

  // Stage 2, pedestal and gain
  logic [LANES-1:0][DIFF_W-1:0] s1_diff;
  logic s2_valid;
  logic s2_first;
  logic s2_last;
  logic [BEAT_W-1:0] s2_beat;
  logic [SLOT_W-1:0] s2_slot;
  logic [LANES-1:0][PROD_W-1:0] s2_product;
  logic [LANES-1:0] s2_full_scale;
  logic [LANES-1:0][STAMP_W-1:0] s2_stamp;
  logic [LANES-1:0] s2_hit;
  logic [LANES-1:0] s2_mask;
  thy_evcfg_t s2_cfg;

  // Stage 3, rounding and saturation
  logic [LANES-1:0][ROUND_W-1:0] s2_rounded;
  logic s3_valid;
  logic s3_first;
  logic s3_last;
  logic [BEAT_W-1:0] s3_beat;
  logic [SLOT_W-1:0] s3_slot;
  logic [LANES-1:0][CHARGE_W-1:0] s3_charge;
  logic [LANES-1:0] s3_sat;
  logic [LANES-1:0][STAMP_W-1:0] s3_stamp;
  logic [LANES-1:0] s3_hit;
  thy_evcfg_t s3_cfg;

  // Write table entries
  always_ff @(posedge clk) begin
    if (table_req && table_we && (table_index < TBL_IDX_W'(N_CH))) begin
      pedestal[CH_W'(table_index)] <= table_wdata[PED_LSB+:PED_W];
      gain[CH_W'(table_index)]     <= table_wdata[GAIN_LSB+:GAIN_W];
      mask[CH_W'(table_index)]     <= table_wdata[MASK_BIT];
    end
  end

  // Read table entries two cycles after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_read_q <= 1'b0;
    end else begin
      table_read_q <= table_req && !table_we && (table_index < TBL_IDX_W'(N_CH));
    end
  end

  always_ff @(posedge clk) begin
    if (table_req) begin
      table_index_q <= CH_W'(table_index);
    end
  end

  always_comb begin
    table_word = '0;
    if (table_read_q) begin
      table_word[PED_LSB+:PED_W]   = pedestal[table_index_q];
      table_word[GAIN_LSB+:GAIN_W] = gain[table_index_q];
      table_word[MASK_BIT]         = mask[table_index_q];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_rdata <= '0;
    end else begin
      table_rdata <= table_word;
    end
  end

  assign channel_mask = mask;

  // Select the table row of the incoming beat
  for (genvar lane = 0; lane < LANES; lane++) begin : g_look
    logic [LANE_IDX_W-1:0] channel;
    assign channel = {show_beat, LANE_SEL_W'(lane)};

    always_comb begin
      look_pedestal[lane] = '0;
      look_gain[lane] = '0;
      look_mask[lane] = 1'b1;
      if (int'(channel) < int'(N_CH)) begin
        look_pedestal[lane] = pedestal[CH_W'(channel)];
        look_gain[lane] = gain[CH_W'(channel)];
        look_mask[lane] = mask[CH_W'(channel)];
      end
    end
  end

  // Stage 1 registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_first <= 1'b0;
      s1_last  <= 1'b0;
    end else begin
      s1_valid <= show;
      s1_first <= show && show_first;
      s1_last  <= show && show_last;
    end
  end

  always_ff @(posedge clk) begin
    if (show) begin
      s1_beat <= show_beat;
      s1_slot <= show_slot;
      s1_pedestal <= look_pedestal;
      s1_gain <= look_gain;
      s1_mask <= look_mask;
      s1_hit <= tuser_hit;
      for (int lane = 0; lane < LANES; lane++) begin
        s1_charge[lane] <= tdata[AXIS_LANE_W*lane+:CHARGE_W];
        s1_stamp[lane]  <= tdata[AXIS_LANE_W*lane+CHARGE_W+:STAMP_W];
      end
    end
    if (show && show_first) begin
      s1_cfg <= live_cfg;
    end
  end

  // Subtract pedestal, clamp at zero
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [DIFF_W:0] signed_diff;
      signed_diff   = {1'b0, s1_charge[lane]} - {1'b0, s1_pedestal[lane]};
      s1_diff[lane] = signed_diff[DIFF_W] ? '0 : signed_diff[DIFF_W-1:0];
    end
  end

  // Stage 2 registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_first <= 1'b0;
      s2_last  <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_first <= s1_first;
      s2_last  <= s1_last;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_beat  <= s1_beat;
      s2_slot  <= s1_slot;
      s2_stamp <= s1_stamp;
      s2_mask  <= s1_mask;
      s2_hit   <= s1_hit & ~s1_mask;
      s2_cfg   <= s1_cfg;
      for (int lane = 0; lane < LANES; lane++) begin
        s2_product[lane]    <= PROD_W'(s1_diff[lane]) * PROD_W'(s1_gain[lane]);
        s2_full_scale[lane] <= (s1_charge[lane] == CHARGE_MAX);
      end
    end
  end

  // Round the Q1.15 product
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      s2_rounded[lane] = s2_product[lane][PROD_W-1:GAIN_FRAC_W]
          + ROUND_W'(s2_product[lane][GAIN_FRAC_W-1]);
    end
  end

  // Stage 3 registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_first <= 1'b0;
      s3_last  <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_first <= s2_first;
      s3_last  <= s2_last;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_beat  <= s2_beat;
      s3_slot  <= s2_slot;
      s3_stamp <= s2_stamp;
      s3_hit   <= s2_hit;
      s3_cfg   <= s2_cfg;
      for (int lane = 0; lane < LANES; lane++) begin
        if (s2_mask[lane]) begin
          s3_charge[lane] <= '0;
          s3_sat[lane]    <= 1'b0;
        end else if (s2_rounded[lane] > ROUND_W'(CHARGE_MAX)) begin
          s3_charge[lane] <= CHARGE_MAX;
          s3_sat[lane]    <= 1'b1;
        end else begin
          s3_charge[lane] <= CHARGE_W'(s2_rounded[lane]);
          s3_sat[lane]    <= s2_full_scale[lane];
        end
      end
    end
  end

  assign beat_valid = s3_valid;
  assign beat_first = s3_first;
  assign beat_last = s3_last;
  assign beat_index = s3_beat;
  assign beat_slot = s3_slot;
  assign beat_charge = s3_charge;
  assign beat_sat = s3_sat;
  assign beat_stamp = s3_stamp;
  assign beat_hit = s3_hit;
  assign beat_cfg = s3_cfg;

endmodule
