// APB4 master model

module thy_tb_apb_master
  import thy_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  longint                  cycle,
    output logic                    psel,
    output logic                    penable,
    output logic                    pwrite,
    output logic   [APB_ADDR_W-1:0] paddr,
    output logic   [          31:0] pwdata,
    output logic   [           3:0] pstrb,
    output logic   [           2:0] pprot,
    input  logic   [          31:0] prdata,
    input  logic                    pready,
    input  logic                    pslverr
);

  logic psel_next;
  logic penable_next;
  logic pwrite_next;
  logic [APB_ADDR_W-1:0] paddr_next;
  logic [31:0] pwdata_next;
  logic [3:0] pstrb_next;
  logic [2:0] pprot_next;

  initial begin
    psel = 1'b0;
    psel_next = 1'b0;
    penable = 1'b0;
    penable_next = 1'b0;
    pwrite = 1'b0;
    pwrite_next = 1'b0;
    paddr = '0;
    paddr_next = '0;
    pwdata = '0;
    pwdata_next = '0;
    pstrb = '0;
    pstrb_next = '0;
    pprot = '0;
    pprot_next = '0;
  end

  // Drive the outputs at the falling edge
  // The tasks set the next values with blocking assignments, because two
  // nonblocking assignments from one task can be committed out of order.
  always @(negedge clk) begin
    psel = psel_next;
    penable = penable_next;
    pwrite = pwrite_next;
    paddr = paddr_next;
    pwdata = pwdata_next;
    pstrb = pstrb_next;
    pprot = pprot_next;
  end

  // Run one transfer with its setup phase no earlier than cycle start
  // A reset seen in either phase abandons the transfer, and it starts again
  // from the setup phase once rst_n is seen high.
  task automatic transfer(input longint start, input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [31:0] wdata, output logic [31:0] rdata, output bit slverr,
                          output longint done);
    bit complete;

    while (cycle + 1 < start) @(posedge clk);

    complete = 1'b0;
    while (!complete) begin
      psel_next    = 1'b1;
      penable_next = 1'b0;
      pwrite_next  = write;
      paddr_next   = addr;
      pwdata_next  = write ? wdata : '0;
      pstrb_next   = write ? 4'hF : 4'h0;
      pprot_next   = 3'b000;
      @(posedge clk);

      if (rst_n) begin
        penable_next = 1'b1;
        do @(posedge clk); while (rst_n && !pready);
        complete = rst_n;
      end

      if (!complete) begin
        psel_next    = 1'b0;
        penable_next = 1'b0;
        do @(posedge clk); while (!rst_n);
      end
    end

    rdata = prdata;
    slverr = pslverr;
    done = cycle;
    psel_next = 1'b0;
    penable_next = 1'b0;
  endtask

endmodule
