// AXI4-Stream source model

module thy_tb_axis_source
  import thy_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  longint               cycle,
    output logic                 tvalid,
    input  logic                 tready,
    output logic   [ AXIS_W-1:0] tdata,
    output logic   [TUSER_W-1:0] tuser,
    output logic                 tlast
);

  longint beats_taken;
  longint last_taken;

  logic tvalid_next;
  logic [AXIS_W-1:0] tdata_next;
  logic [TUSER_W-1:0] tuser_next;
  logic tlast_next;

  initial begin
    tvalid = 1'b0;
    tvalid_next = 1'b0;
    tdata = '0;
    tdata_next = '0;
    tuser = '0;
    tuser_next = '0;
    tlast = 1'b0;
    tlast_next = 1'b0;
    beats_taken = 0;
    last_taken = -1;
  end

  // Drive the outputs at the falling edge
  // The tasks set the next values with blocking assignments, because two
  // nonblocking assignments from one task can be committed out of order.
  always @(negedge clk) begin
    tvalid = tvalid_next;
    tdata  = tdata_next;
    tuser  = tuser_next;
    tlast  = tlast_next;
  end

  // Offer one beat from cycle start until it is taken
  // The task is entered just after a rising edge and returns just after the
  // edge that closes the handshake cycle. A reset drops tvalid one cycle
  // after rst_n is seen low and offers the beat again once it is seen high.
  task automatic send(input longint start, input logic [AXIS_W-1:0] data,
                      input logic [TUSER_W-1:0] user, input logic last, output longint taken);
    while (cycle + 1 < start) @(posedge clk);

    tdata_next  = data;
    tuser_next  = user;
    tlast_next  = last;
    tvalid_next = 1'b1;
    forever begin
      @(posedge clk);
      if (tvalid && tready) break;
      tvalid_next = rst_n;
    end

    taken = cycle;
    beats_taken++;
    last_taken  = cycle;
    tvalid_next = 1'b0;
  endtask

endmodule
