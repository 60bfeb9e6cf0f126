// Coincidence input ports, arbiter and checks

module thy_coin_in
  import thy_coin_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                 [          N_STREAMS-1:0] s_axis_tvalid,
    output logic                 [          N_STREAMS-1:0] s_axis_tready,
    input  logic                 [AXIS_IN_W*N_STREAMS-1:0] s_axis_tdata,
           thy_coin_cfg_if.dst                             cfg,
           thy_coin_store_if.src                           store,
           thy_coin_count_if.in                            count
);

  localparam int unsigned HIGH_W = TIME_W - STAMP_W;
  localparam int unsigned FILL_PORT_W = $clog2(PORT_DEPTH + 1);
  localparam int unsigned SLOT_PORT_W = $clog2(PORT_DEPTH);
  localparam int unsigned HIGH_TAG_W = 2;

  // Buffered single, judged at its take. The extended time keeps only the two
  // low bits of its high part.
  typedef struct packed {
    logic [HIGH_TAG_W-1:0] high_tag;
    logic [STAMP_W-1:0]    stamp;
    logic                  time_valid;
    logic                  late;
    logic                  early;
    payload_t              payload;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // True when a is before b on the wrapping time line
  function automatic logic earlier(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  logic                                      ready_q;
  logic                                      port_ready;
  logic                                      reload_q;
  logic                                      forget;
  logic     [N_STREAMS-1:0]                  take;
  logic     [N_STREAMS-1:0]                  enter;
  logic     [N_STREAMS-1:0]                  full_port;
  logic     [N_STREAMS-1:0]                  nonempty;
  logic     [N_STREAMS-1:0]                  grant;
  logic                                      grant_any;
  logic     [ STREAM_W-1:0]                  grant_index;
  logic     [N_STREAMS-1:0][FILL_PORT_W-1:0] fill_q;
  logic     [N_STREAMS-1:0][SLOT_PORT_W-1:0] head_q;
  entry_t   [N_STREAMS-1:0][ PORT_DEPTH-1:0] buffer_q;
  logic     [N_STREAMS-1:0][     TIME_W-1:0] last_q;

  logic     [ STREAM_W-1:0]                  sweep_q;
  logic                                      sweep_raise;

  logic     [N_STREAMS-1:0][    ENTRY_W-1:0] head_entry;
  logic     [  ENTRY_W-1:0]                  granted_entry;
  logic                                      grant_valid_q;
  logic     [ STREAM_W-1:0]                  grant_stream_q;
  entry_t                                    grant_entry_q;

  entry_t                                    granted;
  logic     [   HIGH_W-1:0]                  granted_high;
  logic     [   TIME_W-1:0]                  granted_time;
  logic     [   TIME_W-1:0]                  granted_last;
  logic                                      forward;
  logic                                      before_ahead;
  logic                                      before_last;
  logic                                      order_fail;
  logic                                      energy_fail;
  verdict_e                                  judged;

  logic                                      pick_valid_q;
  logic     [ STREAM_W-1:0]                  pick_stream_q;
  logic     [   TIME_W-1:0]                  pick_time_q;
  payload_t                                  pick_payload_q;
  verdict_e                                  pick_verdict_q;
  logic                                      pick_accepted;
  logic                                      region_full;

  // Hold every port off in reset and in the cycle after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Gate with the reset itself, because ready_q is unknown before the first edge
  assign port_ready = ready_q && rst_n;
  assign s_axis_tready = {N_STREAMS{port_ready}};

  // Forget the last accepted times on reload and again in the cycle after,
  // because floor_time can still be on the old time base in the reload cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reload_q <= 1'b0;
    end else begin
      reload_q <= cfg.reload;
    end
  end

  assign forget = cfg.reload || reload_q;

  // Sort takes into drops and entries
  for (genvar s = 0; s < N_STREAMS; s++) begin : g_take
    assign take[s] = s_axis_tvalid[s] && port_ready;
    assign full_port[s] = (fill_q[s] == FILL_PORT_W'(PORT_DEPTH));
    assign nonempty[s] = (fill_q[s] != '0);
    assign enter[s] = take[s] && cfg.enable && !full_port[s];
  end

  assign count.take = take;
  assign count.drop_disabled = take & ~{N_STREAMS{cfg.enable}};
  assign count.drop_buffer = take & {N_STREAMS{cfg.enable}} & full_port;

  // Extend the stamps. The high part of an extended time differs from that
  // of now by at most one, so each port picks one of three shared values
  // instead of running its own 40-bit subtract.
  logic [HIGH_W-1:0] now_high;
  logic [HIGH_W-1:0] now_high_up;
  logic [HIGH_W-1:0] now_high_down;
  logic [HIGH_W-1:0] now_high_back;
  logic [ STAMP_W:0] late_limit;
  logic [ STAMP_W:0] lead_limit;

  assign now_high = cfg.now[TIME_W-1:STAMP_W];
  assign now_high_up = now_high + 1'b1;
  assign now_high_down = now_high - 1'b1;
  assign now_high_back = now_high - HIGH_W'(2);
  assign late_limit = {1'b0, cfg.late_limit};
  assign lead_limit = -{1'b0, cfg.lead};

  entry_t [N_STREAMS-1:0] arriving;

  for (genvar s = 0; s < N_STREAMS; s++) begin : g_extend
    logic [ AXIS_IN_W-1:0] beat;
    logic [   STAMP_W-1:0] stamp;
    logic [     STAMP_W:0] lag_wide;
    logic [     STAMP_W:0] lag;
    logic                  borrow;
    logic [           1:0] high_select;
    logic [HIGH_TAG_W-1:0] high_tag;

    assign beat = s_axis_tdata[s*AXIS_IN_W+:AXIS_IN_W];
    assign stamp = beat[IN_TIME_LSB+:STAMP_W];
    assign lag_wide = {1'b0, cfg.now[STAMP_W-1:0]} - {1'b0, stamp};
    assign borrow = lag_wide[STAMP_W];
    assign lag = {lag_wide[STAMP_W-1], lag_wide[STAMP_W-1:0]};

    assign high_select = {lag[STAMP_W], borrow};

    always_comb begin
      case (high_select)
        2'b01:   high_tag = now_high_down[HIGH_TAG_W-1:0];
        2'b10:   high_tag = now_high_up[HIGH_TAG_W-1:0];
        default: high_tag = now_high[HIGH_TAG_W-1:0];
      endcase
    end

    assign arriving[s].high_tag = high_tag;
    assign arriving[s].stamp = stamp;
    assign arriving[s].time_valid = beat[IN_TIME_VALID];
    assign arriving[s].late = $signed(lag) > $signed(late_limit);
    assign arriving[s].early = $signed(lag) < $signed(lead_limit);
    assign arriving[s].payload.energy = beat[IN_ENERGY_LSB+:ENERGY_W];
    assign arriving[s].payload.doi = beat[IN_DOI_LSB+:DOI_W];
    assign arriving[s].payload.pos_y = beat[IN_POS_Y_LSB+:POS_W];
    assign arriving[s].payload.pos_x = beat[IN_POS_X_LSB+:POS_W];
  end

  // Keep two singles per port
  for (genvar s = 0; s < N_STREAMS; s++) begin : g_buffer
    logic [SLOT_PORT_W-1:0] tail;

    assign tail = head_q[s] + SLOT_PORT_W'(fill_q[s]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fill_q[s] <= '0;
        head_q[s] <= '0;
      end else begin
        fill_q[s] <= fill_q[s] + FILL_PORT_W'(enter[s]) - FILL_PORT_W'(grant[s]);
        if (grant[s]) begin
          head_q[s] <= head_q[s] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (enter[s]) begin
        buffer_q[s][tail] <= arriving[s];
      end
    end
  end

  // Grant one buffered single per cycle
  thy_coin_arb #(
      .WIDTH(N_STREAMS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (nonempty),
      .grant      (grant),
      .grant_valid(grant_any),
      .grant_index(grant_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
    end else begin
      grant_valid_q <= grant_any;
    end
  end

  // Select the head entry of the granted port
  for (genvar s = 0; s < N_STREAMS; s++) begin : g_head
    assign head_entry[s] = buffer_q[s][head_q[s]];
  end

  always_comb begin
    granted_entry = '0;
    for (int s = 0; s < int'(N_STREAMS); s++) begin
      granted_entry = granted_entry | (head_entry[s] & {ENTRY_W{grant[s]}});
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any) begin
      grant_stream_q <= grant_index;
      grant_entry_q  <= entry_t'(granted_entry);
    end
  end

  assign granted = grant_entry_q;

  // Restore the high part from its two kept bits. Now moves by far less than
  // 2**STAMP_W in the P_WAIT cycles before this check, so the high part lies
  // between now_high - 2 and now_high + 1.
  always_comb begin
    case (now_high[HIGH_TAG_W-1:0] - granted.high_tag)
      2'd0:    granted_high = now_high;
      2'd1:    granted_high = now_high_down;
      2'd2:    granted_high = now_high_back;
      default: granted_high = now_high_up;
    endcase
  end

  assign granted_time = {granted_high, granted.stamp};

  // Check order against the last accepted time, forwarded from the single
  // ahead when it is of the same stream
  assign forward = pick_accepted && (pick_stream_q == grant_stream_q);
  assign granted_last = last_q[grant_stream_q];
  assign before_ahead = earlier(granted_time, pick_time_q);
  assign before_last = earlier(granted_time, granted_last);
  assign order_fail = forward ? before_ahead : before_last;
  assign energy_fail = (granted.payload.energy < cfg.e_low) ||
      (granted.payload.energy > cfg.e_high);

  always_comb begin
    if (!granted.time_valid) begin
      judged = VERDICT_NO_TIME;
    end else if (granted.late) begin
      judged = VERDICT_LATE;
    end else if (granted.early) begin
      judged = VERDICT_EARLY;
    end else if (order_fail) begin
      judged = VERDICT_ORDER;
    end else if (energy_fail) begin
      judged = VERDICT_ENERGY;
    end else begin
      judged = VERDICT_STORED;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= grant_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid_q) begin
      pick_stream_q <= grant_stream_q;
      pick_time_q <= granted_time;
      pick_payload_q <= granted.payload;
      pick_verdict_q <= judged;
    end
  end

  // Store the single unless its region is full
  assign pick_accepted = pick_valid_q && (pick_verdict_q == VERDICT_STORED);
  assign region_full = store.full[pick_stream_q];

  assign store.valid = pick_accepted && !region_full;
  assign store.single.time_ext = pick_time_q;
  assign store.single.stream = pick_stream_q;
  assign store.single.payload = pick_payload_q;

  assign count.verdict_valid = pick_valid_q;
  assign count.verdict = (pick_accepted && region_full) ? VERDICT_REGION : pick_verdict_q;
  assign count.verdict_stream = pick_stream_q;

  // Raise the last accepted times to floor_time one stream per cycle. The
  // raise only keeps the order compare from wrapping on an idle stream, and
  // it changes no verdict, because a single that is not late lies above
  // floor_time.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_q <= '0;
    end else if (sweep_q == STREAM_W'(N_STREAMS - 1)) begin
      sweep_q <= '0;
    end else begin
      sweep_q <= sweep_q + 1'b1;
    end
  end

  assign sweep_raise = earlier(last_q[sweep_q], cfg.floor_time);

  // Track the last accepted time of every stream
  for (genvar s = 0; s < N_STREAMS; s++) begin : g_last
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_q[s] <= '0;
      end else if (forget) begin
        last_q[s] <= cfg.floor_time;
      end else if (pick_accepted && (pick_stream_q == STREAM_W'(s))) begin
        last_q[s] <= pick_time_q;
      end else if (sweep_raise && (sweep_q == STREAM_W'(s))) begin
        last_q[s] <= cfg.floor_time;
      end
    end
  end

  // Report busy while a single is buffered or in the pipeline
  assign count.in_busy = (|nonempty) || grant_valid_q || pick_valid_q;

endmodule
