// Two-port RAM wrapper, one read and one write port with a bit write mask

module thy_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic [        WIDTH-1:0] wmask,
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

    // Write port, masked bits keep their value
    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= (mem[waddr] & ~wmask) | (wdata & wmask);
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
    logic [COLS*TILE_W-1:0]                  wide_wmask;
    logic [      SEL_W-1:0]                  wsel;
    logic [      SEL_W-1:0]                  rsel;
    logic [      SEL_W-1:0]                  rsel_q;
    logic [    TILE_AW-1:0]                  waddr_tile;
    logic [    TILE_AW-1:0]                  raddr_tile;

    assign wide_wdata = (COLS * TILE_W)'(wdata);
    assign wide_wmask = (COLS * TILE_W)'(wmask);
    if (ROWS > 1) begin : g_sel
      assign wsel = SEL_W'(waddr >> TILE_AW);
      assign rsel = SEL_W'(raddr >> TILE_AW);
      assign waddr_tile = waddr[TILE_AW-1:0];
      assign raddr_tile = raddr[TILE_AW-1:0];
    end else begin : g_nosel
      // A shallow array uses the low rows of one tile row
      assign wsel = '0;
      assign rsel = '0;
      assign waddr_tile = TILE_AW'(waddr);
      assign raddr_tile = TILE_AW'(raddr);
    end

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_rf (
            .wclk     (clk),
            .wen_in   (we && (wsel == SEL_W'(row))),
            .waddr_in (waddr_tile),
            .wdata_in (wide_wdata[col*TILE_W+:TILE_W]),
            .wmask_in (wide_wmask[col*TILE_W+:TILE_W]),
            .rclk     (clk),
            .ren_in   (re && (rsel == SEL_W'(row))),
            .raddr_in (raddr_tile),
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
