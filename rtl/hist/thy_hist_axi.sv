// Histogrammer AXI4 master

module thy_hist_axi
  import thy_hist_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
           thy_hist_mem_if.port_side                 mem,
           thy_hist_clear_if.port_side               clear,
           thy_hist_count_if.port_side               count,
    output logic                       [   ID_W-1:0] m_axi_awid,
    output logic                       [ ADDR_W-1:0] m_axi_awaddr,
    output logic                       [  LEN_W-1:0] m_axi_awlen,
    output logic                       [ SIZE_W-1:0] m_axi_awsize,
    output logic                       [BURST_W-1:0] m_axi_awburst,
    output logic                                     m_axi_awvalid,
    input  logic                                     m_axi_awready,
    output logic                       [ DATA_W-1:0] m_axi_wdata,
    output logic                       [ STRB_W-1:0] m_axi_wstrb,
    output logic                                     m_axi_wlast,
    output logic                                     m_axi_wvalid,
    input  logic                                     m_axi_wready,
    input  logic                       [   ID_W-1:0] m_axi_bid,
    input  logic                       [ RESP_W-1:0] m_axi_bresp,
    input  logic                                     m_axi_bvalid,
    output logic                                     m_axi_bready,
    output logic                       [   ID_W-1:0] m_axi_arid,
    output logic                       [ ADDR_W-1:0] m_axi_araddr,
    output logic                       [  LEN_W-1:0] m_axi_arlen,
    output logic                       [ SIZE_W-1:0] m_axi_arsize,
    output logic                       [BURST_W-1:0] m_axi_arburst,
    output logic                                     m_axi_arvalid,
    input  logic                                     m_axi_arready,
    input  logic                       [   ID_W-1:0] m_axi_rid,
    input  logic                       [ DATA_W-1:0] m_axi_rdata,
    input  logic                       [ RESP_W-1:0] m_axi_rresp,
    input  logic                                     m_axi_rvalid,
    output logic                                     m_axi_rready
);

  // Queue depths. The read queue has room for a read of every entry, so the
  // table never waits for it. W drains the write queue at a beat per cycle,
  // so 16 slots are enough for the table's rate.
  localparam int unsigned READ_DEPTH = PENDING + 1;
  localparam int unsigned READ_COUNT_W = $clog2(READ_DEPTH + 1);
  localparam int unsigned WRITE_DEPTH = (PENDING < 16) ? PENDING + 1 : 16;
  localparam int unsigned WRITE_PTR_W = $clog2(WRITE_DEPTH);
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned BEAT_W = $clog2(CLEAR_BEATS);
  localparam int unsigned SHARE_W = $clog2(CLEAR_SHARE + 1);
  localparam int unsigned CLEAR_COUNT_W = $clog2(CLEAR_OUTSTANDING + 1);
  localparam logic [LEN_W-1:0] TABLE_LEN = '0;
  localparam logic [LEN_W-1:0] CLEAR_LEN = LEN_W'(CLEAR_BEATS - 1);

  typedef struct packed {
    logic [ENTRY_W-1:0] id;
    logic [WORD_W-1:0]  word;
  } request_t;

  // Word address of a table request
  function automatic logic [ADDR_W-1:0] word_addr(input logic [WORD_W-1:0] word);
    return {word, {WORD_SHIFT{1'b0}}};
  endfunction

  // True for an ID that names a table entry
  function automatic logic table_id(input logic [ID_W-1:0] id);
    return int'(id) < int'(PENDING);
  endfunction

  // Out of reset from the second cycle
  logic running_q;

  always_ff @(posedge clk) begin
    running_q <= rst_n;
  end

  // Read queue
  request_t                    read_head;
  logic                        read_empty;
  logic                        read_full;
  logic     [READ_COUNT_W-1:0] read_level;
  logic                        read_free;

  logic                        ar_valid_q;
  logic     [     ENTRY_W-1:0] ar_id_q;
  logic     [      WORD_W-1:0] ar_word_q;

  assign read_free = !ar_valid_q || m_axi_arready;

  thy_hist_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(READ_DEPTH)
  ) u_read_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (mem.read_valid),
      .wdata({mem.read_id, mem.read_word}),
      .pop  (read_free),
      .rdata(read_head),
      .empty(read_empty),
      .full (read_full),
      .count(read_level)
  );

  // Keep room for a push decided on the previous cycle's ready
  assign mem.read_ready = running_q && (read_level <= READ_COUNT_W'(READ_DEPTH - 2));

  // AR register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (read_free) begin
      ar_valid_q <= !read_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (read_free && !read_empty) begin
      ar_id_q   <= read_head.id;
      ar_word_q <= read_head.word;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = ID_W'(ar_id_q);
  assign m_axi_araddr = word_addr(ar_word_q);
  assign m_axi_arlen = TABLE_LEN;
  assign m_axi_arsize = SIZE_WORD;
  assign m_axi_arburst = BURST_INCR;

  // Table write queue. An entry leaves the AW side when granted and is
  // freed when its beat is loaded on W.
  request_t                     write_request_q [WRITE_DEPTH];
  logic     [       DATA_W-1:0] write_data_q    [WRITE_DEPTH];
  logic     [  WRITE_PTR_W-1:0] write_tail_q;
  logic     [  WRITE_PTR_W-1:0] aw_head_q;
  logic     [  WRITE_PTR_W-1:0] w_head_q;
  logic     [WRITE_COUNT_W-1:0] write_held_q;
  logic     [WRITE_COUNT_W-1:0] write_waiting_q;
  logic                         write_push;
  logic                         table_waiting;

  // Advance a write queue pointer with wrap
  function automatic logic [WRITE_PTR_W-1:0] write_next(input logic [WRITE_PTR_W-1:0] pointer);
    return (pointer == WRITE_PTR_W'(WRITE_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign write_push = mem.write_valid && (write_held_q != WRITE_COUNT_W'(WRITE_DEPTH));
  assign table_waiting = (write_waiting_q != '0);
  assign mem.write_ready = running_q && (write_held_q <= WRITE_COUNT_W'(WRITE_DEPTH - 2));

  always_ff @(posedge clk) begin
    if (write_push) begin
      write_request_q[write_tail_q] <= '{id: mem.write_id, word: mem.write_word};
      write_data_q[write_tail_q]    <= mem.write_data;
    end
  end

  // Write arbiter
  logic               aw_free;
  logic               order_room;
  logic               clear_turn;
  logic               grant_table;
  logic               grant_clear;
  logic [SHARE_W-1:0] share_q;

  logic               aw_valid_q;
  logic [   ID_W-1:0] aw_id_q;
  logic [ ADDR_W-1:0] aw_addr_q;
  logic [  LEN_W-1:0] aw_len_q;

  assign aw_free = !aw_valid_q || m_axi_awready;
  assign clear_turn = clear.burst_valid && (!table_waiting || share_q == SHARE_W'(CLEAR_SHARE));
  assign grant_clear = aw_free && order_room && clear_turn;
  assign grant_table = aw_free && order_room && table_waiting && !clear_turn;
  assign clear.burst_ready = grant_clear;

  // Count table writes that pass a waiting clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      share_q <= '0;
    end else if (grant_clear) begin
      share_q <= '0;
    end else if (grant_table && clear.burst_valid) begin
      share_q <= share_q + 1'b1;
    end
  end

  // AW register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= grant_clear || grant_table;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_clear) begin
      aw_id_q   <= CLEAR_ID;
      aw_addr_q <= clear.burst_addr;
      aw_len_q  <= CLEAR_LEN;
    end else if (grant_table) begin
      aw_id_q   <= ID_W'(write_request_q[aw_head_q].id);
      aw_addr_q <= word_addr(write_request_q[aw_head_q].word);
      aw_len_q  <= TABLE_LEN;
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid = aw_id_q;
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = aw_len_q;
  assign m_axi_awsize = SIZE_WORD;
  assign m_axi_awburst = BURST_INCR;

  // Order of AW grants for W, one bit per grant that is set for a clear
  logic                     order_clear;
  logic                     order_empty;
  logic                     order_full;
  logic                     order_pop;
  logic [ORDER_COUNT_W-1:0] order_level;

  assign order_room = !order_full;

  thy_hist_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk  (clk),
      .rst_n(rst_n),
      .push (grant_clear || grant_table),
      .wdata(grant_clear),
      .pop  (order_pop),
      .rdata(order_clear),
      .empty(order_empty),
      .full (order_full),
      .count(order_level)
  );

  // W register
  logic              w_free;
  logic              w_load;
  logic              w_table;
  logic [BEAT_W-1:0] beat_q;
  logic              w_valid_q;
  logic              w_last_q;
  logic [DATA_W-1:0] w_data_q;

  assign w_free = !w_valid_q || m_axi_wready;
  assign w_load = w_free && !order_empty;
  assign w_table = w_load && !order_clear;
  assign order_pop = w_load && (!order_clear || beat_q == BEAT_W'(CLEAR_BEATS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      beat_q    <= '0;
    end else begin
      if (w_free) begin
        w_valid_q <= !order_empty;
      end
      if (w_load && order_clear) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_last_q <= order_pop;
      w_data_q <= order_clear ? '0 : write_data_q[w_head_q];
    end
  end

  assign m_axi_wvalid = w_valid_q;
  assign m_axi_wdata  = w_data_q;
  assign m_axi_wstrb  = '1;
  assign m_axi_wlast  = w_last_q;

  // Write queue pointers and levels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_tail_q    <= '0;
      aw_head_q       <= '0;
      w_head_q        <= '0;
      write_held_q    <= '0;
      write_waiting_q <= '0;
    end else begin
      if (write_push) begin
        write_tail_q <= write_next(write_tail_q);
      end
      if (grant_table) begin
        aw_head_q <= write_next(aw_head_q);
      end
      if (w_table) begin
        w_head_q <= write_next(w_head_q);
      end
      write_held_q <= write_held_q + WRITE_COUNT_W'(write_push) - WRITE_COUNT_W'(w_table);
      write_waiting_q <= write_waiting_q + WRITE_COUNT_W'(write_push) - WRITE_COUNT_W'(grant_table);
    end
  end

  // Outstanding transactions by ID
  logic [      PENDING-1:0] read_out_q;
  logic [      PENDING-1:0] write_out_q;
  logic [CLEAR_COUNT_W-1:0] clear_out_q;
  logic                     r_known;
  logic                     b_table;
  logic                     b_clear;
  logic                     b_take;
  logic                     b_stray;
  logic                     r_take;
  logic                     r_stray;
  logic                     ar_done;
  logic                     aw_done;

  assign r_known = table_id(m_axi_rid) && read_out_q[ENTRY_W'(m_axi_rid)];
  assign b_table = table_id(m_axi_bid) && write_out_q[ENTRY_W'(m_axi_bid)];
  assign b_clear = (m_axi_bid == CLEAR_ID) && (clear_out_q != '0);
  assign ar_done = m_axi_arvalid && m_axi_arready;
  assign aw_done = m_axi_awvalid && m_axi_awready;

  // Take responses with ready from flops only, because AXI allows no path
  // from an input to an output. An unknown R therefore waits while the
  // table's data RAM is busy, like any other R.
  assign b_take = m_axi_bvalid && running_q;
  assign b_stray = b_take && !b_table && !b_clear;
  assign m_axi_bready = running_q;
  assign m_axi_rready = running_q && mem.rready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign r_stray = r_take && !r_known;

  assign mem.rvalid = m_axi_rvalid && running_q && r_known;
  assign mem.rid = ENTRY_W'(m_axi_rid);
  assign mem.rdata = m_axi_rdata;
  assign mem.rerror = (m_axi_rresp != RESP_OKAY);
  assign mem.bvalid = b_take && b_table;
  assign mem.bid = ENTRY_W'(m_axi_bid);
  assign mem.berror = (m_axi_bresp != RESP_OKAY);
  assign clear.bvalid = b_take && b_clear;
  assign clear.berror = (m_axi_bresp != RESP_OKAY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_out_q  <= '0;
      write_out_q <= '0;
      clear_out_q <= '0;
    end else begin
      for (int id = 0; id < int'(PENDING); id++) begin
        if (ar_done && int'(m_axi_arid) == id) begin
          read_out_q[id] <= 1'b1;
        end else if (r_take && r_known && int'(m_axi_rid) == id) begin
          read_out_q[id] <= 1'b0;
        end
        if (aw_done && int'(m_axi_awid) == id) begin
          write_out_q[id] <= 1'b1;
        end else if (mem.bvalid && int'(m_axi_bid) == id) begin
          write_out_q[id] <= 1'b0;
        end
      end
      clear_out_q <= clear_out_q + CLEAR_COUNT_W'(aw_done && m_axi_awid == CLEAR_ID)
          - CLEAR_COUNT_W'(clear.bvalid);
    end
  end

  // Report dropped responses one per cycle. A dropped B and a dropped R in
  // one cycle leave one report for the next cycle.
  localparam int unsigned STRAY_W = 8;
  logic [STRAY_W-1:0] stray_q;
  logic [STRAY_W-1:0] stray_sum;
  logic               protocol_error_q;

  assign stray_sum = stray_q + STRAY_W'(b_stray) + STRAY_W'(r_stray);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stray_q <= '0;
      protocol_error_q <= 1'b0;
    end else begin
      stray_q <= stray_sum - STRAY_W'(stray_sum != '0);
      protocol_error_q <= (stray_sum != '0);
    end
  end

  assign count.protocol_error = protocol_error_q;

endmodule
