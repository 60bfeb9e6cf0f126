// Histogrammer CORDIC micro-rotation

module thy_hist_cordic
  import thy_hist_pkg::*;
#(
    parameter int unsigned STAGE = 0
) (
    input  logic                       clk,
    input  logic                       advance,
    input  logic signed [CORDIC_W-1:0] x_in,
    input  logic signed [CORDIC_W-1:0] y_in,
    input  logic signed [   PHI_W-1:0] z_in,
    input  logic signed [CORDIC_W-1:0] u_in,
    input  logic signed [CORDIC_W-1:0] v_in,
    output logic signed [CORDIC_W-1:0] x_out,
    output logic signed [CORDIC_W-1:0] y_out,
    output logic signed [   PHI_W-1:0] z_out,
    output logic signed [CORDIC_W-1:0] u_out,
    output logic signed [CORDIC_W-1:0] v_out
);

  localparam logic signed [PHI_W-1:0] ANGLE = ATAN_TABLE[STAGE];

  // Turn towards the x axis, carrying point 1 along. The angle wraps in the first stages near pi
  // and settles back in range, so its sum is taken modulo 2**PHI_W.
  always_ff @(posedge clk) begin
    if (advance) begin
      if (!y_in[CORDIC_W-1]) begin
        x_out <= x_in + (y_in >>> STAGE);
        y_out <= y_in - (x_in >>> STAGE);
        z_out <= z_in + ANGLE;
        u_out <= u_in + (v_in >>> STAGE);
        v_out <= v_in - (u_in >>> STAGE);
      end else begin
        x_out <= x_in - (y_in >>> STAGE);
        y_out <= y_in + (x_in >>> STAGE);
        z_out <= z_in - ANGLE;
        u_out <= u_in - (v_in >>> STAGE);
        v_out <= v_in + (u_in >>> STAGE);
      end
    end
  end

endmodule
