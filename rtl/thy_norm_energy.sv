// Frame energy sum and verdict

module thy_norm_energy
  import thy_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          thy_beat_if.dst    beat,
          thy_verdict_if.src verdict
);

  logic [LANES-1:0][CHARGE_W-1:0] lane_charge;
  logic beat_valid;
  logic beat_first;
  logic beat_last;
  logic [SLOT_W-1:0] beat_slot;
  logic [ESUM_W-1:0] beat_sum;
  logic [ENERGY_FIELD_W-1:0] window_low;
  logic [ENERGY_FIELD_W-1:0] window_high;
  logic [ESUM_W-1:0] running_sum;
  logic [ESUM_W-1:0] frame_sum;
  logic [ENERGY_FIELD_W-1:0] frame_energy;

  // Drop lanes past the last channel
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (LANES * int'(beat.beat) + lane < N_CH) begin
        lane_charge[lane] = beat.charge[lane];
      end else begin
        lane_charge[lane] = '0;
      end
    end
  end

  // Register the beat and add its lanes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= beat.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat.valid) begin
      beat_first <= beat.first;
      beat_last <= beat.last;
      beat_slot <= beat.slot;
      beat_sum <= (ESUM_W'(lane_charge[0]) + ESUM_W'(lane_charge[1]))
                + (ESUM_W'(lane_charge[2]) + ESUM_W'(lane_charge[3]));
    end
  end

  // Hold the window of the frame being summed
  always_ff @(posedge clk) begin
    if (beat.valid && beat.first) begin
      window_low  <= beat.cfg.e_low;
      window_high <= beat.cfg.e_high;
    end
  end

  // Accumulate the frame
  assign frame_sum = (beat_first ? '0 : running_sum) + beat_sum;
  assign frame_energy = ENERGY_FIELD_W'(frame_sum);

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      running_sum <= frame_sum;
    end
  end

  // Judge the finished frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict.valid <= 1'b0;
    end else begin
      verdict.valid <= beat_valid && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_last) begin
      verdict.accept <= (frame_sum != '0) && (frame_energy >= window_low)
                      && (frame_energy <= window_high);
      verdict.slot <= beat_slot;
      verdict.energy <= frame_sum;
    end
  end

endmodule
