// Library reference unit

module thy_ref
  import thy_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
           thy_addr_if.dst                     addr,
           thy_pat_if.src                      pat,
    input  logic             [   AXI_ID_W-1:0] s_axi_awid,
    input  logic             [ AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic             [  AXI_LEN_W-1:0] s_axi_awlen,
    input  logic             [ AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic             [AXI_BURST_W-1:0] s_axi_awburst,
    input  logic                               s_axi_awvalid,
    output logic                               s_axi_awready,
    input  logic             [ AXI_DATA_W-1:0] s_axi_wdata,
    input  logic             [ AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                               s_axi_wlast,
    input  logic                               s_axi_wvalid,
    output logic                               s_axi_wready,
    output logic             [   AXI_ID_W-1:0] s_axi_bid,
    output logic             [ AXI_RESP_W-1:0] s_axi_bresp,
    output logic                               s_axi_bvalid,
    input  logic                               s_axi_bready,
    input  logic             [   AXI_ID_W-1:0] s_axi_arid,
    input  logic             [ AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic             [  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic             [ AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic             [AXI_BURST_W-1:0] s_axi_arburst,
    input  logic                               s_axi_arvalid,
    output logic                               s_axi_arready,
    output logic             [   AXI_ID_W-1:0] s_axi_rid,
    output logic             [ AXI_DATA_W-1:0] s_axi_rdata,
    output logic             [ AXI_RESP_W-1:0] s_axi_rresp,
    output logic                               s_axi_rlast,
    output logic                               s_axi_rvalid,
    input  logic                               s_axi_rready,
           thy_load_if.port                    load,
           thy_table_if.host                   tbl_chan_ingest,
           thy_table_if.host                   tbl_chan_time,
           thy_table_if.host                   tbl_corr,
           thy_table_if.host                   tbl_offset
);

  localparam int unsigned LIB_BANK_W = width_of(PAT_STRIDE / BANK_BYTES);
  localparam int unsigned RAM_AW = $clog2(LIB_DEPTH);

  // Search pipeline registers
  logic                                        core_rst_n;
  logic                                        search_valid_q;
  thy_tag_t                                    search_tag_q;
  logic                                        macro_valid_q;
  thy_tag_t                                    macro_tag_q;
  logic                                        tile_valid_q;
  thy_tag_t                                    tile_tag_q;
  logic                                        pat_valid_q;
  thy_tag_t                                    pat_tag_q;
  logic     [           PAT_W-1:0]             pat_q;

  // Load port access to the banks
  logic                                        lib_en;
  logic                                        lib_we;
  logic     [      LIB_BANK_W-1:0]             lib_bank;
  logic     [           IDX_W-1:0]             lib_index;
  logic     [          BANK_W-1:0]             lib_wdata;
  logic     [       LIB_BANKS-1:0][BANK_W-1:0] bank_rdata;
  /* verilator lint_off UNUSEDSIGNAL */  // Bits above PAT_W are the padding of the last bank.
  logic     [LIB_BANKS*BANK_W-1:0]             bank_flat;
  // verilator lint_on UNUSEDSIGNAL

  // Register the reset for the unit's own flops
  // Only this flop and the load port's handshake gating see rst_n, so the hold
  // delay that the block's input timing asks of rst_n stays on one short branch
  // instead of the whole reset tree. Outputs to the other units are held low
  // while it is low, because the unit's state resets one cycle after theirs.
  always_ff @(posedge clk) begin
    core_rst_n <= rst_n;
  end

  // Register the address
  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      search_valid_q <= 1'b0;
    end else begin
      search_valid_q <= addr.valid;
    end
  end

  always_ff @(posedge clk) begin
    search_tag_q <= addr.tag;
  end

  // Library banks
  for (genvar bank = 0; bank < LIB_BANKS; bank++) begin : g_bank
    logic              load_hit;
    logic              ram_en;
    logic              ram_we;
    logic [RAM_AW-1:0] ram_addr;

    assign load_hit = lib_en && (lib_bank == LIB_BANK_W'(bank));

    // Give the load port the RAM port while it is busy, because the engine is drained then
    assign ram_en   = load_hit || search_valid_q;
    assign ram_we   = load_hit && lib_we;
    assign ram_addr = lib_en ? RAM_AW'(lib_index) : RAM_AW'(search_tag_q.index);

    thy_ram_sp #(
        .WIDTH  (BANK_W),
        .DEPTH  (LIB_DEPTH),
        .OUT_REG(1'b1)
    ) u_bank (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(lib_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  assign bank_flat = bank_rdata;

  // Follow the read through the macro and tile registers
  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      macro_valid_q <= 1'b0;
      tile_valid_q  <= 1'b0;
      pat_valid_q   <= 1'b0;
    end else begin
      macro_valid_q <= search_valid_q;
      tile_valid_q  <= macro_valid_q;
      pat_valid_q   <= tile_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    macro_tag_q <= search_tag_q;
    tile_tag_q  <= macro_tag_q;
    pat_tag_q   <= tile_tag_q;
  end

  // Register the tile mux output
  always_ff @(posedge clk) begin
    if (tile_valid_q) begin
      pat_q <= bank_flat[PAT_W-1:0];
    end
  end

  assign pat.valid   = core_rst_n && pat_valid_q;
  assign pat.tag     = pat_tag_q;
  assign pat.pattern = pat_q;

  // Load port
  thy_ref_load u_load (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_rst_n     (core_rst_n),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .load           (load),
      .tbl_chan_ingest(tbl_chan_ingest),
      .tbl_chan_time  (tbl_chan_time),
      .tbl_corr       (tbl_corr),
      .tbl_offset     (tbl_offset),
      .lib_en         (lib_en),
      .lib_we         (lib_we),
      .lib_bank       (lib_bank),
      .lib_index      (lib_index),
      .lib_wdata      (lib_wdata),
      .lib_rdata      (bank_rdata)
  );

endmodule
