// Table load port

module thy_ref_load
  import thy_pkg::*;
#(
    parameter int unsigned LIB_BANK_W = width_of(PAT_STRIDE / BANK_BYTES)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           core_rst_n,
    input  logic             [   AXI_ID_W-1:0]             s_axi_awid,
    input  logic             [ AXI_ADDR_W-1:0]             s_axi_awaddr,
    input  logic             [  AXI_LEN_W-1:0]             s_axi_awlen,
    input  logic             [ AXI_SIZE_W-1:0]             s_axi_awsize,
    input  logic             [AXI_BURST_W-1:0]             s_axi_awburst,
    input  logic                                           s_axi_awvalid,
    output logic                                           s_axi_awready,
    input  logic             [ AXI_DATA_W-1:0]             s_axi_wdata,
    input  logic             [ AXI_STRB_W-1:0]             s_axi_wstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // The burst length follows awlen, so wlast is not checked.
    input  logic                                           s_axi_wlast,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                           s_axi_wvalid,
    output logic                                           s_axi_wready,
    output logic             [   AXI_ID_W-1:0]             s_axi_bid,
    output logic             [ AXI_RESP_W-1:0]             s_axi_bresp,
    output logic                                           s_axi_bvalid,
    input  logic                                           s_axi_bready,
    input  logic             [   AXI_ID_W-1:0]             s_axi_arid,
    input  logic             [ AXI_ADDR_W-1:0]             s_axi_araddr,
    input  logic             [  AXI_LEN_W-1:0]             s_axi_arlen,
    input  logic             [ AXI_SIZE_W-1:0]             s_axi_arsize,
    input  logic             [AXI_BURST_W-1:0]             s_axi_arburst,
    input  logic                                           s_axi_arvalid,
    output logic                                           s_axi_arready,
    output logic             [   AXI_ID_W-1:0]             s_axi_rid,
    output logic             [ AXI_DATA_W-1:0]             s_axi_rdata,
    output logic             [ AXI_RESP_W-1:0]             s_axi_rresp,
    output logic                                           s_axi_rlast,
    output logic                                           s_axi_rvalid,
    input  logic                                           s_axi_rready,
           thy_load_if.port                                load,
           thy_table_if.host                               tbl_chan_ingest,
           thy_table_if.host                               tbl_chan_time,
           thy_table_if.host                               tbl_corr,
           thy_table_if.host                               tbl_offset,
    output logic                                           lib_en,
    output logic                                           lib_we,
    output logic             [ LIB_BANK_W-1:0]             lib_bank,
    output logic             [      IDX_W-1:0]             lib_index,
    output logic             [     BANK_W-1:0]             lib_wdata,
    input  logic             [  LIB_BANKS-1:0][BANK_W-1:0] lib_rdata
);

  localparam int unsigned STRIDE_LOG = $clog2(PAT_STRIDE);
  localparam int unsigned BYTE_SEL_W = $clog2(AXI_STRB_W);
  localparam int unsigned LINE_LANE_W = $clog2(BANK_W / AXI_DATA_W);
  localparam int unsigned WORD_W = STRIDE_LOG - BYTE_SEL_W;
  localparam int unsigned BANK_SEL_W = WORD_W - LINE_LANE_W;
  localparam int unsigned END_W = AXI_ADDR_W + 1;
  localparam logic [AXI_BURST_W-1:0] BURST_INCR = AXI_BURST_W'(1);
  localparam logic [AXI_SIZE_W-1:0] SIZE_8 = AXI_SIZE_W'(3);
  localparam logic [AXI_RESP_W-1:0] RESP_OKAY = AXI_RESP_W'(0);
  localparam logic [AXI_RESP_W-1:0] RESP_SLVERR = AXI_RESP_W'(2);
  localparam logic [PAGE_W:0] PAGE_LAST = (PAGE_W + 1)'((1 << PAGE_W) - 1);

  // Region ends, one past the last entry
  localparam logic [END_W-1:0] LIB_END = END_W'(LIB_DEPTH * PAT_STRIDE);
  localparam logic [END_W-1:0] CORR_END = END_W'(REGION_CORR) + END_W'(8 * CORR_CELLS);
  localparam logic [END_W-1:0] OFFSET_END = END_W'(REGION_OFFSET) + END_W'(8 * LIB_DEPTH);
  localparam logic [END_W-1:0] CHAN_END = END_W'(REGION_CHAN) + END_W'(8 * N_CH);

  typedef enum logic [1:0] {
    AREA_LIB,
    AREA_CORR,
    AREA_OFFSET,
    AREA_CHAN
  } area_e;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DECODE,
    ST_WDATA,
    ST_READ,
    ST_WAIT,
    ST_CAPTURE,
    ST_WRITE,
    ST_BRESP,
    ST_RDATA
  } state_e;

  state_e                   state;
  logic                     aw_take;
  logic                     ar_take;
  logic                     write_q;
  logic                     ready_q;
  logic                     read_held_q;
  logic                     read_ready_q;
  logic   [   AXI_ID_W-1:0] read_id_q;
  logic   [ AXI_ADDR_W-1:0] read_addr_q;
  logic   [  AXI_LEN_W-1:0] read_len_q;
  logic   [AXI_BURST_W-1:0] read_burst_q;
  logic   [ AXI_SIZE_W-1:0] read_size_q;
  logic                     accept_q;
  area_e                    area_q;
  logic   [   AXI_ID_W-1:0] id_q;
  logic   [ AXI_ADDR_W-1:0] addr_q;
  logic   [  AXI_LEN_W-1:0] beats_left;
  logic   [AXI_BURST_W-1:0] burst_q;
  logic   [ AXI_SIZE_W-1:0] size_q;
  logic   [ AXI_DATA_W-1:0] wdata_q;
  logic   [ AXI_STRB_W-1:0] wstrb_q;
  logic   [     BANK_W-1:0] line_q;
  logic   [ AXI_DATA_W-1:0] rdata_q;
  logic                     last_beat;
  logic                     advance;

  // Decode of the held request
  logic   [      END_W-1:0] first_addr;
  logic   [      END_W-1:0] last_addr;
  logic                     page_cross;
  logic                     format_ok;
  logic                     request_ok;
  logic                     in_lib;
  logic                     in_corr;
  logic                     in_offset;
  logic                     in_chan;
  area_e                    area_next;

  // Current beat within a pattern
  logic   [     WORD_W-1:0] word;
  logic   [LINE_LANE_W-1:0] lane;
  logic   [ BANK_SEL_W-1:0] word_bank;
  logic   [ AXI_STRB_W-1:0] keep;
  logic   [     BANK_W-1:0] old_line;
  logic   [ AXI_DATA_W-1:0] old_lane;
  logic   [ TBL_DATA_W-1:0] table_rdata;
  logic                     access;

  // Offer both address channels whenever idle
  // The registered reset keeps the port closed for one cycle after rst_n rises.
  // A read taken with a write waits in its own registers and runs after the
  // write's response. The ready outputs must not depend on the other channel's
  // valid, because AXI allows no combinational path from input to output.
  assign s_axi_awready = rst_n && core_rst_n && (state == ST_IDLE) && !read_held_q;
  assign s_axi_arready = rst_n && core_rst_n && (state == ST_IDLE) && !read_held_q;
  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign ar_take = s_axi_arvalid && s_axi_arready;

  // Check the burst against the format and the address map
  assign first_addr = END_W'(addr_q);
  assign last_addr = first_addr + END_W'({beats_left, 3'b000});
  assign page_cross = ({1'b0, addr_q[PAGE_W-1:0]} + (PAGE_W + 1)'({beats_left, BYTE_SEL_W'(0)}))
      > PAGE_LAST;
  assign format_ok = (burst_q == BURST_INCR) && (size_q == SIZE_8) && (addr_q[BYTE_SEL_W-1:0] == '0)
      && !page_cross;
  assign in_lib = last_addr < LIB_END;
  assign in_corr = (first_addr >= END_W'(REGION_CORR)) && (last_addr < CORR_END);
  assign in_offset = (first_addr >= END_W'(REGION_OFFSET)) && (last_addr < OFFSET_END);
  assign in_chan = (first_addr >= END_W'(REGION_CHAN)) && (last_addr < CHAN_END);

  assign request_ok = ready_q && format_ok && (in_lib || in_corr || in_offset || in_chan);

  always_comb begin
    area_next = AREA_LIB;
    if (in_corr) begin
      area_next = AREA_CORR;
    end else if (in_offset) begin
      area_next = AREA_OFFSET;
    end else if (in_chan) begin
      area_next = AREA_CHAN;
    end
  end

  // Locate the beat inside its pattern
  assign word = addr_q[BYTE_SEL_W+:WORD_W];
  assign lane = word[LINE_LANE_W-1:0];
  assign word_bank = word[WORD_W-1:LINE_LANE_W];

  // Mask the padding bytes past the last channel
  for (genvar j = 0; j < AXI_STRB_W; j++) begin : g_keep
    assign keep[j] = 32'({word, BYTE_SEL_W'(j)}) < PAT_BYTES;
  end

  always_comb begin
    old_line = '0;
    for (int bank = 0; bank < LIB_BANKS; bank++) begin
      if (word_bank == BANK_SEL_W'(bank)) begin
        old_line = lib_rdata[bank];
      end
    end
  end

  assign old_lane = old_line[AXI_DATA_W*lane+:AXI_DATA_W];

  // Merge the two channel table owners
  always_comb begin
    unique case (area_q)
      AREA_CORR:   table_rdata = tbl_corr.rdata;
      AREA_OFFSET: table_rdata = tbl_offset.rdata;
      AREA_CHAN:   table_rdata = tbl_chan_ingest.rdata | tbl_chan_time.rdata;
      default:     table_rdata = '0;
    endcase
  end

  assign last_beat = (beats_left == '0);

  // Step to the next beat of the burst
  assign advance = !last_beat && (((state == ST_WDATA) && s_axi_wvalid && !accept_q)
      || (state == ST_WRITE) || ((state == ST_RDATA) && s_axi_rready));

  // Burst state machine
  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      state    <= ST_IDLE;
      write_q  <= 1'b0;
      ready_q  <= 1'b0;
      accept_q <= 1'b0;
      area_q   <= AREA_LIB;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (read_held_q) begin
            write_q <= 1'b0;
            ready_q <= read_ready_q;
            state   <= ST_DECODE;
          end else if (aw_take || ar_take) begin
            write_q <= aw_take;
            ready_q <= load.load_ready;
            state   <= ST_DECODE;
          end
        end

        ST_DECODE: begin
          accept_q <= request_ok;
          area_q   <= area_next;
          if (write_q) begin
            state <= ST_WDATA;
          end else if (request_ok) begin
            state <= ST_READ;
          end else begin
            state <= ST_RDATA;
          end
        end

        ST_WDATA: begin
          if (s_axi_wvalid) begin
            if (accept_q) begin
              state <= ST_READ;
            end else if (last_beat) begin
              state <= ST_BRESP;
            end
          end
        end

        ST_READ: state <= ST_WAIT;

        ST_WAIT: state <= ST_CAPTURE;

        ST_CAPTURE: state <= write_q ? ST_WRITE : ST_RDATA;

        ST_WRITE: state <= last_beat ? ST_BRESP : ST_WDATA;

        ST_BRESP: begin
          if (s_axi_bready) begin
            state <= ST_IDLE;
          end
        end

        ST_RDATA: begin
          if (s_axi_rready) begin
            if (last_beat) begin
              state <= ST_IDLE;
            end else if (accept_q) begin
              state <= ST_READ;
            end
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // Read held behind a write taken in the same cycle
  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      read_held_q  <= 1'b0;
      read_ready_q <= 1'b0;
      read_id_q    <= '0;
      read_addr_q  <= '0;
      read_len_q   <= '0;
      read_burst_q <= '0;
      read_size_q  <= '0;
    end else if (aw_take && ar_take) begin
      read_held_q  <= 1'b1;
      read_ready_q <= load.load_ready;
      read_id_q    <= s_axi_arid;
      read_addr_q  <= s_axi_araddr;
      read_len_q   <= s_axi_arlen;
      read_burst_q <= s_axi_arburst;
      read_size_q  <= s_axi_arsize;
    end else if (state == ST_IDLE) begin
      read_held_q <= 1'b0;
    end
  end

  // Request fields and beat count
  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      id_q       <= '0;
      addr_q     <= '0;
      beats_left <= '0;
      burst_q    <= '0;
      size_q     <= '0;
    end else if (read_held_q && (state == ST_IDLE)) begin
      id_q       <= read_id_q;
      addr_q     <= read_addr_q;
      beats_left <= read_len_q;
      burst_q    <= read_burst_q;
      size_q     <= read_size_q;
    end else if (aw_take) begin
      id_q       <= s_axi_awid;
      addr_q     <= s_axi_awaddr;
      beats_left <= s_axi_awlen;
      burst_q    <= s_axi_awburst;
      size_q     <= s_axi_awsize;
    end else if (ar_take) begin
      id_q       <= s_axi_arid;
      addr_q     <= s_axi_araddr;
      beats_left <= s_axi_arlen;
      burst_q    <= s_axi_arburst;
      size_q     <= s_axi_arsize;
    end else if (advance) begin
      addr_q     <= addr_q + AXI_ADDR_W'(8);
      beats_left <= beats_left - AXI_LEN_W'(1);
    end
  end

  // Capture a write beat
  always_ff @(posedge clk) begin
    if ((state == ST_WDATA) && s_axi_wvalid) begin
      wdata_q <= s_axi_wdata;
      wstrb_q <= s_axi_wstrb;
    end
  end

  // Merge the strobed bytes into the old word
  always_ff @(posedge clk) begin
    if (state == ST_CAPTURE) begin
      if (area_q == AREA_LIB) begin
        line_q <= old_line;
        for (int j = 0; j < AXI_STRB_W; j++) begin
          if (wstrb_q[j] && keep[j]) begin
            line_q[AXI_DATA_W*lane+8*j+:8] <= wdata_q[8*j+:8];
          end
        end
      end else begin
        line_q <= BANK_W'(table_rdata);
        for (int j = 0; j < AXI_STRB_W; j++) begin
          if (wstrb_q[j]) begin
            line_q[8*j+:8] <= wdata_q[8*j+:8];
          end
        end
      end
    end
  end

  // Capture read data, zero for a refused burst
  always_ff @(posedge clk) begin
    if (state == ST_DECODE) begin
      rdata_q <= '0;
    end else if (state == ST_CAPTURE) begin
      if (area_q == AREA_LIB) begin
        for (int j = 0; j < AXI_STRB_W; j++) begin
          rdata_q[8*j+:8] <= keep[j] ? old_lane[8*j+:8] : 8'h00;
        end
      end else begin
        rdata_q <= table_rdata;
      end
    end
  end

  // Responses
  // Gate the handshakes with rst_n so they drop in the first reset cycle, and
  // with the registered reset until the state has been reset
  assign s_axi_wready = rst_n && core_rst_n && (state == ST_WDATA);
  assign s_axi_bvalid = rst_n && core_rst_n && (state == ST_BRESP);
  assign s_axi_bid = id_q;
  assign s_axi_bresp = accept_q ? RESP_OKAY : RESP_SLVERR;
  assign s_axi_rvalid = rst_n && core_rst_n && (state == ST_RDATA);
  assign s_axi_rid = id_q;
  assign s_axi_rdata = rdata_q;
  assign s_axi_rresp = accept_q ? RESP_OKAY : RESP_SLVERR;
  assign s_axi_rlast = last_beat;

  // Hold the load gate from the cycle after a burst is taken until its last response
  assign load.port_busy = core_rst_n && (((state != ST_IDLE) && ready_q)
      || (read_held_q && read_ready_q));

  // Library access
  assign access = core_rst_n && ((state == ST_READ) || (state == ST_WRITE));
  assign lib_en = access && (area_q == AREA_LIB) && (32'(word_bank) < LIB_BANKS);
  assign lib_we = (state == ST_WRITE);
  assign lib_bank = LIB_BANK_W'(word_bank);
  assign lib_index = addr_q[STRIDE_LOG+:IDX_W];
  assign lib_wdata = line_q;

  // Table bus
  assign tbl_corr.req = access && (area_q == AREA_CORR);
  assign tbl_corr.we = (state == ST_WRITE);
  assign tbl_corr.index = addr_q[BYTE_SEL_W+:TBL_IDX_W];
  assign tbl_corr.wdata = line_q[TBL_DATA_W-1:0];

  assign tbl_offset.req = access && (area_q == AREA_OFFSET);
  assign tbl_offset.we = (state == ST_WRITE);
  assign tbl_offset.index = addr_q[BYTE_SEL_W+:TBL_IDX_W];
  assign tbl_offset.wdata = line_q[TBL_DATA_W-1:0];

  assign tbl_chan_ingest.req = access && (area_q == AREA_CHAN);
  assign tbl_chan_ingest.we = (state == ST_WRITE);
  assign tbl_chan_ingest.index = addr_q[BYTE_SEL_W+:TBL_IDX_W];
  assign tbl_chan_ingest.wdata = line_q[TBL_DATA_W-1:0];

  assign tbl_chan_time.req = access && (area_q == AREA_CHAN);
  assign tbl_chan_time.we = (state == ST_WRITE);
  assign tbl_chan_time.index = addr_q[BYTE_SEL_W+:TBL_IDX_W];
  assign tbl_chan_time.wdata = line_q[TBL_DATA_W-1:0];

endmodule
