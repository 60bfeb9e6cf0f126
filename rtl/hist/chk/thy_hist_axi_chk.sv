// Histogrammer AXI4 master checker

module thy_hist_axi_chk
  import thy_hist_pkg::*;
#(
    parameter  int unsigned READ_DEPTH    = PENDING + 1,
    parameter  int unsigned WRITE_DEPTH   = 16,
    parameter  int unsigned ORDER_DEPTH   = 8,
    localparam int unsigned READ_COUNT_W  = $clog2(READ_DEPTH + 1),
    localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1),
    localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1),
    localparam int unsigned CLEAR_COUNT_W = $clog2(CLEAR_OUTSTANDING + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [         ID_W-1:0] m_axi_awid,
    input logic [       ADDR_W-1:0] m_axi_awaddr,
    input logic [        LEN_W-1:0] m_axi_awlen,
    input logic [       SIZE_W-1:0] m_axi_awsize,
    input logic [      BURST_W-1:0] m_axi_awburst,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input logic [       DATA_W-1:0] m_axi_wdata,
    input logic [       STRB_W-1:0] m_axi_wstrb,
    input logic                     m_axi_wlast,
    input logic                     m_axi_wvalid,
    input logic                     m_axi_wready,
    input logic [         ID_W-1:0] m_axi_bid,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_bready,
    input logic [         ID_W-1:0] m_axi_arid,
    input logic [       ADDR_W-1:0] m_axi_araddr,
    input logic [        LEN_W-1:0] m_axi_arlen,
    input logic [       SIZE_W-1:0] m_axi_arsize,
    input logic [      BURST_W-1:0] m_axi_arburst,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [         ID_W-1:0] m_axi_rid,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,
    input logic                     read_valid,
    input logic                     read_ready,
    input logic                     write_valid,
    input logic                     write_ready,
    input logic                     rvalid,
    input logic                     rready,
    input logic                     bvalid,
    input logic                     clear_valid,
    input logic [       ADDR_W-1:0] clear_addr,
    input logic                     clear_ready,
    input logic                     clear_bvalid,
    input logic                     protocol_error,
    input logic                     running,
    input logic [ READ_COUNT_W-1:0] read_level,
    input logic                     read_full,
    input logic [WRITE_COUNT_W-1:0] write_held,
    input logic [WRITE_COUNT_W-1:0] write_waiting,
    input logic [ORDER_COUNT_W-1:0] order_level,
    input logic                     aw_free,
    input logic                     order_room,
    input logic                     grant_table,
    input logic                     grant_clear,
    input logic [      PENDING-1:0] read_out,
    input logic [      PENDING-1:0] write_out,
    input logic [CLEAR_COUNT_W-1:0] clear_out
);

  localparam int unsigned SEQ_DEPTH = 32;
  localparam int unsigned SEQ_W = $clog2(SEQ_DEPTH);
  localparam int unsigned PAGE_BYTES = 1 << PAGE_SHIFT;
  localparam int unsigned PENDING_COUNT_W = $clog2(2 * PENDING + 2);
  localparam int unsigned PASSED_W = $clog2(CLEAR_SHARE + 2);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Follow reset
  logic running_q;

  always_ff @(posedge clk) begin
    running_q <= rst_n;
  end

  // Handshakes
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_take;
  logic r_take;

  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take  = m_axi_wvalid && m_axi_wready;
  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign b_take  = m_axi_bvalid && m_axi_bready;
  assign r_take  = m_axi_rvalid && m_axi_rready;

  // Track outstanding transactions from the port alone
  logic [    PENDING-1:0] reads_q;
  logic [    PENDING-1:0] writes_q;
  logic [CLEAR_COUNT_W:0] clears_q;
  logic                   r_known;
  logic                   b_table;
  logic                   b_clear;
  logic                   b_stray;
  logic                   r_stray;
  logic [            7:0] strays_q;
  logic [            7:0] strays_sum;
  logic                   report_q;

  assign r_known = (int'(m_axi_rid) < int'(PENDING)) && reads_q[ENTRY_W'(m_axi_rid)];
  assign b_table = (int'(m_axi_bid) < int'(PENDING)) && writes_q[ENTRY_W'(m_axi_bid)];
  assign b_clear = (m_axi_bid == CLEAR_ID) && (clears_q != '0);
  assign b_stray = b_take && !b_table && !b_clear;
  assign r_stray = r_take && !r_known;
  assign strays_sum = strays_q + 8'(b_stray) + 8'(r_stray);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_q  <= '0;
      writes_q <= '0;
      clears_q <= '0;
      strays_q <= '0;
      report_q <= 1'b0;
    end else begin
      strays_q <= strays_sum - 8'(strays_sum != '0);
      report_q <= (strays_sum != '0);
      if (r_take && r_known) begin
        reads_q[ENTRY_W'(m_axi_rid)] <= 1'b0;
      end
      if (ar_take) begin
        reads_q[ENTRY_W'(m_axi_arid)] <= 1'b1;
      end
      if (b_take && b_table) begin
        writes_q[ENTRY_W'(m_axi_bid)] <= 1'b0;
      end
      if (aw_take && m_axi_awid != CLEAR_ID) begin
        writes_q[ENTRY_W'(m_axi_awid)] <= 1'b1;
      end
      clears_q <= clears_q + (CLEAR_COUNT_W + 1)'(aw_take && m_axi_awid == CLEAR_ID)
          - (CLEAR_COUNT_W + 1)'(b_take && b_clear);
    end
  end

  // Follow the AW order and the beats of each write
  logic [   LEN_W-1:0] seq_len_q  [SEQ_DEPTH];
  logic                seq_clear_q[SEQ_DEPTH];
  logic [        31:0] aw_seq_q;
  logic [        31:0] w_seq_q;
  logic [   LEN_W-1:0] beat_q;
  logic [   SEQ_W-1:0] w_slot;
  int                  lag;
  logic [   LEN_W-1:0] w_len;
  logic                w_clear;
  logic [PASSED_W-1:0] passed_q;

  assign lag = int'(aw_seq_q - w_seq_q);
  assign w_slot = w_seq_q[SEQ_W-1:0];
  assign w_len = (lag > 0) ? seq_len_q[w_slot] : m_axi_awlen;
  assign w_clear = (lag > 0) ? seq_clear_q[w_slot] : (m_axi_awid == CLEAR_ID);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_seq_q <= '0;
      w_seq_q  <= '0;
      beat_q   <= '0;
    end else begin
      if (aw_take) begin
        seq_len_q[aw_seq_q[SEQ_W-1:0]]   <= m_axi_awlen;
        seq_clear_q[aw_seq_q[SEQ_W-1:0]] <= (m_axi_awid == CLEAR_ID);
        aw_seq_q                         <= aw_seq_q + 1'b1;
      end
      if (w_take) begin
        beat_q <= m_axi_wlast ? '0 : beat_q + 1'b1;
        if (m_axi_wlast) begin
          w_seq_q <= w_seq_q + 1'b1;
        end
      end
    end
  end

  // Count table grants that pass a waiting clear
  always_ff @(posedge clk) begin
    if (!rst_n || grant_clear) begin
      passed_q <= '0;
    end else if (grant_table && clear_valid) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  // Add up the table's transactions, queued or outstanding
  logic [PENDING_COUNT_W-1:0] reads_held;
  logic [PENDING_COUNT_W-1:0] writes_held;

  always_comb begin
    reads_held = PENDING_COUNT_W'(read_level) + PENDING_COUNT_W'(m_axi_arvalid);
    writes_held = PENDING_COUNT_W'(write_waiting)
        + PENDING_COUNT_W'(m_axi_awvalid && m_axi_awid != CLEAR_ID);
    for (int id = 0; id < int'(PENDING); id++) begin
      reads_held  = reads_held + PENDING_COUNT_W'(reads_q[id]);
      writes_held = writes_held + PENDING_COUNT_W'(writes_q[id]);
    end
  end

  // Reset
  a_reset_valid :
  assert property (!running_q |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid)
  else $error("AXI valid in the first cycle after reset");

  a_reset_ready :
  assert property (!running_q |-> !m_axi_bready && !m_axi_rready && !read_ready && !write_ready)
  else $error("ready in the first cycle after reset");

  a_running :
  assert property (running == running_q)
  else $error("running flag out of step with reset");

  a_bready :
  assert property (running_q |-> m_axi_bready)
  else $error("bready low out of reset");

  // Payloads held until taken
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else $error("AW withdrawn or changed before it was taken");

  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("W withdrawn or changed before it was taken");

  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else $error("AR withdrawn or changed before it was taken");

  // Transaction shapes
  a_aw_shape :
  assert property (m_axi_awvalid |-> m_axi_awsize == SIZE_WORD && m_axi_awburst == BURST_INCR
      && m_axi_awaddr[WORD_SHIFT-1:0] == '0
      && (m_axi_awid == CLEAR_ID ? m_axi_awlen == LEN_W'(CLEAR_BEATS - 1) :
      m_axi_awlen == '0 && int'(m_axi_awid) < int'(PENDING)))
  else
    $error("AW id %0d len %0d addr %h has the wrong shape", m_axi_awid, m_axi_awlen, m_axi_awaddr);

  a_aw_page :
  assert property (m_axi_awvalid |-> int'(m_axi_awaddr[PAGE_SHIFT-1:0])
      + (int'(m_axi_awlen) + 1) * int'(WORD_BYTES) <= int'(PAGE_BYTES))
  else $error("AW at %h len %0d crosses 4 KB", m_axi_awaddr, m_axi_awlen);

  a_ar_shape :
  assert property (m_axi_arvalid |-> m_axi_arsize == SIZE_WORD && m_axi_arburst == BURST_INCR
      && m_axi_arlen == '0 && m_axi_araddr[WORD_SHIFT-1:0] == '0
      && int'(m_axi_arid) < int'(PENDING))
  else $error("AR id %0d addr %h has the wrong shape", m_axi_arid, m_axi_araddr);

  a_w_strobe :
  assert property (m_axi_wvalid |-> m_axi_wstrb == '1)
  else $error("W strobes not all set");

  // W beats in AW order
  a_w_after_aw :
  assert property (m_axi_wvalid |-> lag > 0 || (lag == 0 && m_axi_awvalid))
  else $error("W beat offered before its AW");

  a_w_lag :
  assert property (lag < int'(SEQ_DEPTH))
  else $error("W trails AW by %0d writes", lag);

  a_w_last :
  assert property (w_take |-> m_axi_wlast == (beat_q == w_len))
  else $error("wlast %0d on beat %0d of a write of %0d beats", m_axi_wlast, beat_q, w_len + 1);

  a_w_clear_zero :
  assert property (w_take && w_clear |-> m_axi_wdata == '0)
  else $error("clear beat %0d carries data", beat_q);

  // Table transactions
  a_ar_free_id :
  assert property (ar_take |-> !reads_q[ENTRY_W'(m_axi_arid)] && !writes_q[ENTRY_W'(m_axi_arid)])
  else $error("read of entry %0d while it has a transaction outstanding", m_axi_arid);

  a_aw_free_id :
  assert property (aw_take && m_axi_awid != CLEAR_ID |->
      !reads_q[ENTRY_W'(m_axi_awid)] && !writes_q[ENTRY_W'(m_axi_awid)])
  else $error("write of entry %0d while it has a transaction outstanding", m_axi_awid);

  a_reads_held :
  assert property (reads_held <= PENDING_COUNT_W'(PENDING))
  else $error("%0d reads queued or outstanding", reads_held);

  a_writes_held :
  assert property (writes_held <= PENDING_COUNT_W'(PENDING))
  else $error("%0d writes queued or outstanding", writes_held);

  a_clears_held :
  assert property (clears_q <= (CLEAR_COUNT_W + 1)'(CLEAR_OUTSTANDING))
  else $error("%0d clear bursts outstanding", clears_q);

  a_outstanding :
  assert property (read_out == reads_q && write_out == writes_q
      && clear_out == CLEAR_COUNT_W'(clears_q))
  else $error("outstanding flags differ from the port's transactions");

  // Queues
  a_read_room :
  assert property (read_valid |-> !read_full)
  else $error("table read pushed into a full queue");

  a_read_ready :
  assert property (read_valid |-> read_ready || $past(read_ready))
  else $error("table read pushed without ready");

  a_write_room :
  assert property (write_valid |-> write_held < WRITE_COUNT_W'(WRITE_DEPTH))
  else $error("table write pushed into a full queue");

  a_write_ready :
  assert property (write_valid |-> write_ready || $past(write_ready))
  else $error("table write pushed without ready");

  a_order_level :
  assert property (order_level <= ORDER_COUNT_W'(ORDER_DEPTH))
  else $error("W order FIFO past its depth");

  // Write arbiter
  a_grant_one :
  assert property (!(grant_table && grant_clear))
  else $error("table and clear granted together");

  a_grant_clear :
  assert property (clear_valid && write_waiting == '0 && aw_free && order_room |-> grant_clear)
  else $error("clear kept waiting with no table write queued");

  a_grant_table :
  assert property (write_waiting != '0 && aw_free && order_room
      && (!clear_valid || passed_q < PASSED_W'(CLEAR_SHARE)) |-> grant_table)
  else $error("queued table write not granted");

  a_share :
  assert property (grant_table && clear_valid |-> passed_q < PASSED_W'(CLEAR_SHARE))
  else $error("table write granted past the clear's share");

  a_clear_ready :
  assert property (clear_ready == grant_clear)
  else $error("clear ready differs from its grant");

  a_grant_aw :
  assert property (grant_clear |=> m_axi_awvalid && m_axi_awid == CLEAR_ID && m_axi_awaddr == $past(
      clear_addr
  ))
  else $error("clear grant not placed on AW");

  // Responses
  a_r_route :
  assert property (rvalid == (m_axi_rvalid && running_q && r_known))
  else $error("R of id %0d routed %0d, outstanding %0d", m_axi_rid, rvalid, r_known);

  a_r_ready :
  assert property (m_axi_rready == (running_q && rready))
  else $error("rready differs from the table's");

  a_b_route :
  assert property (bvalid == (b_take && b_table) && clear_bvalid == (b_take && b_clear))
  else $error("B of id %0d misrouted", m_axi_bid);

  a_protocol_error :
  assert property (protocol_error == report_q)
  else $error("protocol error %0d, dropped responses give %0d", protocol_error, report_q);

endmodule

bind thy_hist_axi thy_hist_axi_chk #(
    .READ_DEPTH (READ_DEPTH),
    .WRITE_DEPTH(WRITE_DEPTH),
    .ORDER_DEPTH(ORDER_DEPTH)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .read_valid    (mem.read_valid),
    .read_ready    (mem.read_ready),
    .write_valid   (mem.write_valid),
    .write_ready   (mem.write_ready),
    .rvalid        (mem.rvalid),
    .rready        (mem.rready),
    .bvalid        (mem.bvalid),
    .clear_valid   (clear.burst_valid),
    .clear_addr    (clear.burst_addr),
    .clear_ready   (clear.burst_ready),
    .clear_bvalid  (clear.bvalid),
    .protocol_error(count.protocol_error),
    .running       (running_q),
    .read_level    (read_level),
    .read_full     (read_full),
    .write_held    (write_held_q),
    .write_waiting (write_waiting_q),
    .order_level   (order_level),
    .aw_free       (aw_free),
    .order_room    (order_room),
    .grant_table   (grant_table),
    .grant_clear   (grant_clear),
    .read_out      (read_out_q),
    .write_out     (write_out_q),
    .clear_out     (clear_out_q)
);
