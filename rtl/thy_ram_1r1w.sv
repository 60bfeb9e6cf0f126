// Two-port RAM wrapper, one read and one write port

module thy_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned BITS = WIDTH * DEPTH;
  localparam int unsigned TILE_W = 64;
  localparam int unsigned TILE_D = 128;
  localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam int unsigned TILE_AW = $clog2(TILE_D);
  localparam int unsigned SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (BITS <= 4096) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_q;

    // Write port
    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    // Read port
    always_ff @(posedge clk) begin
      if (re) begin
        read_q <= mem[raddr];
      end
    end

    assign rdata = read_q;

  end else begin : g_macro
    logic [       ROWS-1:0][COLS*TILE_W-1:0] row_out;
    logic [COLS*TILE_W-1:0]                  wide_wdata;
    logic [      SEL_W-1:0]                  wsel;
    logic [      SEL_W-1:0]                  rsel;
    logic [      SEL_W-1:0]                  rsel_q;

    assign wide_wdata = (COLS * TILE_W)'(wdata);
    if (ROWS > 1) begin : g_sel
      assign wsel = SEL_W'(waddr >> TILE_AW);
      assign rsel = SEL_W'(raddr >> TILE_AW);
    end else begin : g_nosel
      assign wsel = '0;
      assign rsel = '0;
    end

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_rf (
            .wclk     (clk),
            .wen_in   (we && (wsel == SEL_W'(row))),
            .waddr_in (waddr[TILE_AW-1:0]),
            .wdata_in (wide_wdata[col*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (re && (rsel == SEL_W'(row))),
            .raddr_in (raddr[TILE_AW-1:0]),
            .rdata_out(row_out[row][col*TILE_W+:TILE_W])
        );
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rsel_q <= rsel;
      end
    end

    assign rdata = WIDTH'(row_out[rsel_q]);
  end

endmodule
