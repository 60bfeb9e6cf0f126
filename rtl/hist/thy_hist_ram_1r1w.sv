// Histogrammer RAM, one write and one read port

module thy_hist_ram_1r1w #(
    parameter  int unsigned WIDTH  = 40,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam int unsigned WIDE_W = TILE_COLS * TILE_WIDTH;

  if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_q;

    // Write port
    always_ff @(posedge clk) begin
      if (write) begin
        mem[write_addr] <= write_data;
      end
    end

    // Registered read
    always_ff @(posedge clk) begin
      if (read) begin
        read_q <= mem[read_addr];
      end
    end

    assign read_data = read_q;

  end else begin : g_tiles
    logic [     WIDE_W-1:0]             wide_write_data;
    logic [  TILE_ROWS-1:0][WIDE_W-1:0] row_data;
    logic [      ROW_W-1:0]             write_row;
    logic [      ROW_W-1:0]             read_row;
    logic [      ROW_W-1:0]             read_row_q;
    logic [TILE_ADDR_W-1:0]             write_tile_addr;
    logic [TILE_ADDR_W-1:0]             read_tile_addr;

    assign wide_write_data = WIDE_W'(write_data);

    // Split addresses into tile row and tile address
    if (TILE_ROWS > 1) begin : g_rows
      assign write_row = ROW_W'(write_addr >> TILE_ADDR_W);
      assign read_row = ROW_W'(read_addr >> TILE_ADDR_W);
      assign write_tile_addr = write_addr[TILE_ADDR_W-1:0];
      assign read_tile_addr = read_addr[TILE_ADDR_W-1:0];
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row = '0;
      assign write_tile_addr = TILE_ADDR_W'(write_addr);
      assign read_tile_addr = TILE_ADDR_W'(read_addr);
    end

    // Place the tiles
    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        fakeregfile_128x64 u_tile (
            .wclk     (clk),
            .wen_in   (write && (write_row == ROW_W'(row))),
            .waddr_in (write_tile_addr),
            .wdata_in (wide_write_data[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}}),
            .rclk     (clk),
            .ren_in   (read && (read_row == ROW_W'(row))),
            .raddr_in (read_tile_addr),
            .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Select the row that was read
    always_ff @(posedge clk) begin
      if (read) begin
        read_row_q <= read_row;
      end
    end

    assign read_data = WIDTH'(row_data[read_row_q]);
  end

endmodule
