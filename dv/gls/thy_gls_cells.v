// ASAP7 flop cells for Verilator

// The table of the library's flop primitive runs as soon as the clock rises
// in Verilator, so a flop fed straight from another flop takes the new value.
// This model updates Q with a nonblocking assignment, which is the library's
// function without its timing checks.
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) Q <= D;

endmodule
