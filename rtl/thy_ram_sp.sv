// Single-port RAM wrapper

module thy_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter bit OUT_REG = 1'b0
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned BITS = WIDTH * DEPTH;
  localparam bit USE_MACRO = BITS > 4096;

  // Pick the macro tile by width
  localparam int unsigned TILE_W = (WIDTH > 39) ? 256 : 39;
  localparam int unsigned TILE_D = (WIDTH > 39) ? 256 : 2048;
  localparam int unsigned TILES = (DEPTH + TILE_D - 1) / TILE_D;
  localparam int unsigned TILE_AW = $clog2(TILE_D);
  localparam int unsigned SEL_W = (TILES > 1) ? $clog2(TILES) : 1;

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_q;

    // Write and read
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end
        read_q <= mem[addr];
      end
    end

    if (OUT_REG) begin : g_out_reg
      logic [WIDTH-1:0] out_q;
      always_ff @(posedge clk) out_q <= read_q;
      assign rdata = out_q;
    end else begin : g_out_direct
      assign rdata = read_q;
    end

  end else begin : g_macro
    logic [ TILES-1:0][TILE_W-1:0] tile_out;
    logic [TILE_W-1:0]             tile_wdata;
    logic [ SEL_W-1:0]             tile_sel;
    logic [ SEL_W-1:0]             sel_q;
    logic [ SEL_W-1:0]             sel_out;
    logic [ TILES-1:0][TILE_W-1:0] mux_in;

    assign tile_wdata = TILE_W'(wdata);
    if (TILES > 1) begin : g_sel
      assign tile_sel = SEL_W'(addr >> TILE_AW);
    end else begin : g_nosel
      assign tile_sel = '0;
    end

    // Tiles
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      logic tile_en;
      assign tile_en = en && (tile_sel == SEL_W'(tile));
      if (TILE_W == 256) begin : g_256
        fakeram7_256x256 u_ram (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (we),
            .addr_in(addr[TILE_AW-1:0]),
            .wd_in  (tile_wdata),
            .rd_out (tile_out[tile])
        );
      end else begin : g_39
        fakeram7_2048x39 u_ram (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (we),
            .addr_in(addr[TILE_AW-1:0]),
            .wd_in  (tile_wdata),
            .rd_out (tile_out[tile])
        );
      end
    end

    // Track the tile of the last read
    always_ff @(posedge clk) begin
      if (en) begin
        sel_q <= tile_sel;
      end
    end

    if (OUT_REG) begin : g_out_reg
      logic [TILES-1:0][TILE_W-1:0] tile_q;
      logic [SEL_W-1:0]             sel_q2;
      always_ff @(posedge clk) begin
        tile_q <= tile_out;
        sel_q2 <= sel_q;
      end
      assign mux_in  = tile_q;
      assign sel_out = sel_q2;
    end else begin : g_out_direct
      assign mux_in  = tile_out;
      assign sel_out = sel_q;
    end

    assign rdata = WIDTH'(mux_in[sel_out]);
  end

endmodule
