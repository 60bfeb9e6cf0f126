// Coincidence store, stream regions and leaf key buffers

module thy_coin_store
  import thy_coin_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          thy_coin_cfg_if.dst     cfg,
          thy_coin_store_if.dst   store,
          thy_coin_leaf_if.src    leaf,
          thy_coin_payload_if.dst payload,
          thy_coin_count_if.store count
);

  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam int unsigned LEAF_FILL_W = $clog2(LEAF_DEPTH + 1);

  // True when a is before b on the wrapping time line
  function automatic logic earlier(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  logic                                             reload_q;
  logic                                             forget;
  logic [N_STREAMS-1:0]                             write;
  logic [N_STREAMS-1:0]                             free;
  logic [N_STREAMS-1:0][     PTR_W-1:0]             write_ptr_q;
  logic [N_STREAMS-1:0][     PTR_W-1:0]             read_ptr_q;
  logic [N_STREAMS-1:0][    FILL_W-1:0]             held_q;
  logic [N_STREAMS-1:0]                             unread;
  logic [N_STREAMS-1:0]                             held_any;

  logic [N_STREAMS-1:0]                             room;
  logic [N_STREAMS-1:0]                             fetch_request;
  logic [N_STREAMS-1:0]                             fetch_grant;
  logic                                             fetch_any;
  logic [ STREAM_W-1:0]                             fetch_index;
  logic [   SLOT_W-1:0]                             fetch_slot;
  logic                                             fetch_valid_q;
  logic [ STREAM_W-1:0]                             fetch_stream_q;
  logic [   SLOT_W-1:0]                             fetch_slot_q;
  logic [N_STREAMS-1:0]                             in_flight;
  logic [N_STREAMS-1:0]                             push;
  logic [   TIME_W-1:0]                             fetched_time;

  logic [N_STREAMS-1:0][LEAF_DEPTH-1:0]             occupied_q;
  logic [N_STREAMS-1:0][LEAF_DEPTH-1:0][TIME_W-1:0] leaf_time_q;
  logic [N_STREAMS-1:0][LEAF_DEPTH-1:0][SLOT_W-1:0] leaf_slot_q;
  logic [N_STREAMS-1:0][    TIME_W-1:0]             floor_q;
  logic [N_STREAMS-1:0][    TIME_W-1:0]             bound_q;

  // Forget the floors on reload and again in the cycle after, because
  // floor_time can still be on the old time base in the reload cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reload_q <= 1'b0;
    end else begin
      reload_q <= cfg.reload;
    end
  end

  assign forget = cfg.reload || reload_q;

  // Count held singles and unread keys per region
  for (genvar s = 0; s < N_STREAMS; s++) begin : g_region
    assign write[s] = store.valid && (store.single.stream == STREAM_W'(s));
    assign free[s] = payload.read && (payload.stream == STREAM_W'(s));
    assign unread[s] = (write_ptr_q[s] != read_ptr_q[s]);
    assign held_any[s] = (held_q[s] != '0);
    assign store.full[s] = (held_q[s] == FILL_W'(STREAM_DEPTH));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr_q[s] <= '0;
        read_ptr_q[s] <= '0;
        held_q[s] <= '0;
      end else begin
        if (write[s]) begin
          write_ptr_q[s] <= write_ptr_q[s] + 1'b1;
        end
        if (fetch_grant[s]) begin
          read_ptr_q[s] <= read_ptr_q[s] + 1'b1;
        end
        held_q[s] <= held_q[s] + FILL_W'(write[s]) - FILL_W'(free[s]);
      end
    end
  end

  assign count.store_busy = |held_any;

  // Key and payload RAMs, a region per stream
  logic [STORE_ADDR_W-1:0] write_addr;
  logic [STORE_ADDR_W-1:0] fetch_addr;
  logic [STORE_ADDR_W-1:0] payload_addr;

  assign write_addr   = {store.single.stream, write_ptr_q[store.single.stream][SLOT_W-1:0]};
  assign fetch_addr   = {fetch_index, fetch_slot};
  assign payload_addr = {payload.stream, payload.slot};

  thy_coin_ram_1r1w #(
      .WIDTH(TIME_W),
      .DEPTH(STORE_DEPTH)
  ) u_key_ram (
      .clk       (clk),
      .write     (store.valid),
      .write_addr(write_addr),
      .write_data(store.single.time_ext),
      .read      (fetch_any),
      .read_addr (fetch_addr),
      .read_data (fetched_time)
  );

  thy_coin_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(STORE_DEPTH)
  ) u_payload_ram (
      .clk       (clk),
      .write     (store.valid),
      .write_addr(write_addr),
      .write_data(store.single.payload),
      .read      (payload.read),
      .read_addr (payload_addr),
      .read_data (payload.data)
  );

  // Fetch one key per cycle for a stream with room in its leaf buffer,
  // counting a read in flight as taken room
  for (genvar s = 0; s < N_STREAMS; s++) begin : g_fetch
    logic [LEAF_FILL_W-1:0] leaf_taken;

    assign in_flight[s] = fetch_valid_q && (fetch_stream_q == STREAM_W'(s));
    assign leaf_taken = LEAF_FILL_W'($countones(occupied_q[s])) + LEAF_FILL_W'(in_flight[s]);
    assign room[s] = (leaf_taken < LEAF_FILL_W'(LEAF_DEPTH));
    assign fetch_request[s] = unread[s] && room[s];
    assign push[s] = in_flight[s];
  end

  thy_coin_arb #(
      .WIDTH(N_STREAMS)
  ) u_fetch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fetch_request),
      .grant      (fetch_grant),
      .grant_valid(fetch_any),
      .grant_index(fetch_index)
  );

  assign fetch_slot = read_ptr_q[fetch_index][SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= fetch_any;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_any) begin
      fetch_stream_q <= fetch_index;
      fetch_slot_q   <= fetch_slot;
    end
  end

  // Hold leaf keys head first and register the bounds
  for (genvar s = 0; s < N_STREAMS; s++) begin : g_leaf
    logic [LEAF_DEPTH-1:0]             occupied_kept;
    logic [LEAF_DEPTH-1:0]             append;
    logic [LEAF_DEPTH-1:0]             occupied_next;
    logic [LEAF_DEPTH-1:0][TIME_W-1:0] time_next;
    logic [LEAF_DEPTH-1:0][SLOT_W-1:0] slot_next;
    logic [    TIME_W-1:0]             floor_next;
    logic                              path_empty;

    // Shift out the popped head, then append the fetched key
    always_comb begin
      occupied_kept = leaf.pop[s] ? (occupied_q[s] >> 1) : occupied_q[s];
      append = push[s] ? (~occupied_kept & ((occupied_kept << 1) | LEAF_DEPTH'(1))) : '0;
      occupied_next = occupied_kept | append;
      for (int entry = 0; entry < int'(LEAF_DEPTH); entry++) begin
        if (leaf.pop[s] && (entry + 1 < int'(LEAF_DEPTH))) begin
          time_next[entry] = leaf_time_q[s][entry+1];
          slot_next[entry] = leaf_slot_q[s][entry+1];
        end else begin
          time_next[entry] = leaf_time_q[s][entry];
          slot_next[entry] = leaf_slot_q[s][entry];
        end
        if (append[entry]) begin
          time_next[entry] = fetched_time;
          slot_next[entry] = fetch_slot_q;
        end
      end
    end

    // Keep the floor at or below every key of the stream outside the leaf
    // buffer. With nothing stored or in flight it follows floor_time, or takes
    // the time of a key written now, since the order check keeps later keys at
    // or above it.
    assign path_empty = !unread[s] && !in_flight[s];

    always_comb begin
      if (forget) begin
        floor_next = cfg.floor_time;
      end else if (push[s]) begin
        floor_next = fetched_time;
      end else if (path_empty && write[s]) begin
        floor_next = store.single.time_ext;
      end else if (path_empty && earlier(floor_q[s], cfg.floor_time)) begin
        floor_next = cfg.floor_time;
      end else begin
        floor_next = floor_q[s];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        occupied_q[s] <= '0;
        floor_q[s] <= '0;
        bound_q[s] <= '0;
      end else begin
        occupied_q[s] <= occupied_next;
        floor_q[s] <= floor_next;
        bound_q[s] <= occupied_next[0] ? time_next[0] : floor_next;
      end
    end

    always_ff @(posedge clk) begin
      leaf_time_q[s] <= time_next;
      leaf_slot_q[s] <= slot_next;
    end

    assign leaf.valid[s] = occupied_q[s][0];
    assign leaf.key[s].time_ext = leaf_time_q[s][0];
    assign leaf.key[s].stream = STREAM_W'(s);
    assign leaf.key[s].slot = leaf_slot_q[s][0];
    assign leaf.bound[s] = bound_q[s];
  end

endmodule
