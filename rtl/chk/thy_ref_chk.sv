// Reference unit checker

module thy_ref_chk
  import thy_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       addr_valid,
    input thy_tag_t                   addr_tag,
    input logic                       pat_valid,
    input thy_tag_t                   pat_tag,
    input logic     [   AXI_ID_W-1:0] s_axi_awid,
    input logic     [ AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic     [  AXI_LEN_W-1:0] s_axi_awlen,
    input logic     [ AXI_SIZE_W-1:0] s_axi_awsize,
    input logic     [AXI_BURST_W-1:0] s_axi_awburst,
    input logic                       s_axi_awvalid,
    input logic                       s_axi_awready,
    input logic     [ AXI_DATA_W-1:0] s_axi_wdata,
    input logic     [ AXI_STRB_W-1:0] s_axi_wstrb,
    input logic                       s_axi_wlast,
    input logic                       s_axi_wvalid,
    input logic                       s_axi_wready,
    input logic     [   AXI_ID_W-1:0] s_axi_bid,
    input logic     [ AXI_RESP_W-1:0] s_axi_bresp,
    input logic                       s_axi_bvalid,
    input logic                       s_axi_bready,
    input logic     [   AXI_ID_W-1:0] s_axi_arid,
    input logic     [ AXI_ADDR_W-1:0] s_axi_araddr,
    input logic     [  AXI_LEN_W-1:0] s_axi_arlen,
    input logic     [ AXI_SIZE_W-1:0] s_axi_arsize,
    input logic     [AXI_BURST_W-1:0] s_axi_arburst,
    input logic                       s_axi_arvalid,
    input logic                       s_axi_arready,
    input logic     [   AXI_ID_W-1:0] s_axi_rid,
    input logic     [ AXI_DATA_W-1:0] s_axi_rdata,
    input logic     [ AXI_RESP_W-1:0] s_axi_rresp,
    input logic                       s_axi_rlast,
    input logic                       s_axi_rvalid,
    input logic                       s_axi_rready,
    input logic                       load_ready,
    input logic                       port_busy,
    input logic                       lib_en,
    input logic                       search_valid
);

  localparam logic [AXI_RESP_W-1:0] RESP_SLVERR = AXI_RESP_W'(2);

  logic                aw_take;
  logic                w_take;
  logic                b_take;
  logic                ar_take;
  logic                r_take;
  logic [         2:0] age;
  logic                open;
  logic                open_write;
  logic                open_ready;
  logic [         7:0] open_len;
  logic [AXI_ID_W-1:0] open_id;
  logic [         8:0] beats;
  logic                held;
  logic                held_ready;
  logic [         7:0] held_len;
  logic [AXI_ID_W-1:0] held_id;

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign w_take  = s_axi_wvalid && s_axi_wready;
  assign b_take  = s_axi_bvalid && s_axi_bready;
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign r_take  = s_axi_rvalid && s_axi_rready;

  // Count cycles since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (age != '1) begin
      age <= age + 3'd1;
    end
  end

  // Track the open burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open       <= 1'b0;
      open_write <= 1'b0;
      open_ready <= 1'b0;
      open_len   <= '0;
      open_id    <= '0;
      beats      <= '0;
    end else if (aw_take || ar_take) begin
      open       <= 1'b1;
      open_write <= aw_take;
      open_ready <= load_ready;
      open_len   <= aw_take ? s_axi_awlen : s_axi_arlen;
      open_id    <= aw_take ? s_axi_awid : s_axi_arid;
      beats      <= '0;
    end else if (b_take && held) begin
      open_write <= 1'b0;
      open_ready <= held_ready;
      open_len   <= held_len;
      open_id    <= held_id;
      beats      <= '0;
    end else begin
      if (w_take || r_take) begin
        beats <= beats + 9'd1;
      end
      if (b_take || (r_take && s_axi_rlast)) begin
        open <= 1'b0;
      end
    end
  end

  // Track a read taken together with a write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held       <= 1'b0;
      held_ready <= 1'b0;
      held_len   <= '0;
      held_id    <= '0;
    end else if (aw_take && ar_take) begin
      held       <= 1'b1;
      held_ready <= load_ready;
      held_len   <= s_axi_arlen;
      held_id    <= s_axi_arid;
    end else if (b_take) begin
      held <= 1'b0;
    end
  end

  // Pattern latency
  a_pat_follows_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_valid |-> ##LAT_REF (pat_valid && (pat_tag == $past(
      addr_tag, LAT_REF
  ))));

  a_pat_has_addr :
  assert property (@(posedge clk) disable iff (!rst_n) (age >= 3'(LAT_REF)) && pat_valid |-> $past(
      addr_valid, LAT_REF
  ));

  // Closed port in reset and the cycle after
  a_reset_quiet :
  assert property (@(posedge clk)
    (!rst_n || (age == '0)) |-> !s_axi_awready && !s_axi_arready && !s_axi_wready
        && !s_axi_bvalid && !s_axi_rvalid);

  // Manager side holds valid and payload
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid
        && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid
        && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid
        && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

  // Subordinate side holds valid and payload
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid
        && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  // One burst at a time, a read taken with a write runs after it
  a_one_burst :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> !aw_take && !ar_take);

  a_ready_together :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awready == s_axi_arready);

  a_held_behind_write :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> open && open_write);

  // Beat counts and response order
  a_w_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_wready |-> open && open_write && (beats <= 9'(open_len)));

  a_b_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid |-> open && open_write && (beats == 9'(open_len) + 9'd1)
        && (s_axi_bid == open_id));

  a_r_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid |-> open && !open_write && (beats <= 9'(open_len)) && (s_axi_rid == open_id)
        && (s_axi_rlast == (beats == 9'(open_len))));

  // Refused outside load mode
  a_b_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !open_ready |-> s_axi_bresp == RESP_SLVERR);

  a_r_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !open_ready |-> (s_axi_rresp == RESP_SLVERR) && (s_axi_rdata == '0));

  // Load gate request
  a_busy_on :
  assert property (@(posedge clk) disable iff (!rst_n)
    (open && open_ready) || (held && held_ready) |-> port_busy);

  a_busy_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(open && open_ready) && !(held && held_ready) |-> !port_busy);

  // Library port left to the search outside load mode
  a_lib_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(lib_en && search_valid));

endmodule

bind thy_ref thy_ref_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .addr_valid   (addr.valid),
    .addr_tag     (addr.tag),
    .pat_valid    (pat.valid),
    .pat_tag      (pat.tag),
    .s_axi_awid   (s_axi_awid),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_awlen  (s_axi_awlen),
    .s_axi_awsize (s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wdata  (s_axi_wdata),
    .s_axi_wstrb  (s_axi_wstrb),
    .s_axi_wlast  (s_axi_wlast),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_bid    (s_axi_bid),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_arid   (s_axi_arid),
    .s_axi_araddr (s_axi_araddr),
    .s_axi_arlen  (s_axi_arlen),
    .s_axi_arsize (s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid    (s_axi_rid),
    .s_axi_rdata  (s_axi_rdata),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rlast  (s_axi_rlast),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .load_ready   (load.load_ready),
    .port_busy    (load.port_busy),
    .lib_en       (lib_en),
    .search_valid (search_valid_q)
);
