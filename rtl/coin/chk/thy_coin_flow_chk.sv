// Store to merge conservation checker

module thy_coin_flow_chk
  import thy_coin_pkg::*;
#(
    localparam int unsigned PTR_W = SLOT_W + 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                reload,
    input logic                                store_valid,
    input single_t                             store_single,
    input logic     [N_STREAMS-1:0][PTR_W-1:0] write_ptr,
    input logic                                payload_read,
    input logic     [ STREAM_W-1:0]            payload_stream,
    input logic     [   SLOT_W-1:0]            payload_slot,
    input payload_t                            payload_data,
    input logic                                merged_valid,
    input single_t                             merged_single,
    input logic                                prompt_ready,
    input logic                                delay_ready,
    input logic                                store_busy,
    input logic                                merge_busy
);

  localparam int unsigned PENDING = 8;
  localparam int unsigned PENDING_W = $clog2(PENDING);
  localparam int unsigned LEVEL_W = $clog2(PENDING + 1);

  // True when a is before b on the wrapping time line
  function automatic logic earlier(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  logic take;

  assign take = merged_valid && prompt_ready && delay_ready;

  // Mark the slots that hold a stored single
  logic [N_STREAMS-1:0][STREAM_DEPTH-1:0] marked_q;
  logic [   SLOT_W-1:0]                   write_slot;
  logic                                   write_known;
  logic                                   write_marked;
  logic                                   read_known;
  logic                                   read_marked;

  always_comb begin
    write_known  = 32'(store_single.stream) < N_STREAMS;
    read_known   = 32'(payload_stream) < N_STREAMS;
    write_slot   = '0;
    write_marked = 1'b0;
    read_marked  = 1'b0;
    for (int s = 0; s < int'(N_STREAMS); s++) begin
      if (store_single.stream == STREAM_W'(s)) begin
        write_slot   = write_ptr[s][SLOT_W-1:0];
        write_marked = marked_q[s][write_ptr[s][SLOT_W-1:0]];
      end
      if (payload_stream == STREAM_W'(s)) begin
        read_marked = marked_q[s][payload_slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_q <= '0;
    end else begin
      if (payload_read && read_known) begin
        marked_q[payload_stream][payload_slot] <= 1'b0;
      end
      if (store_valid && write_known) begin
        marked_q[store_single.stream][write_slot] <= 1'b1;
      end
    end
  end

  // Keep a copy of every stored time and payload
  logic     [TIME_W-1:0] shadow_time   [N_STREAMS][STREAM_DEPTH];
  payload_t              shadow_payload[N_STREAMS][STREAM_DEPTH];

  always_ff @(posedge clk) begin
    if (store_valid && write_known) begin
      shadow_time[store_single.stream][write_slot]    <= store_single.time_ext;
      shadow_payload[store_single.stream][write_slot] <= store_single.payload;
    end
  end

  // Queue the singles read from the store until the merge hands them on
  single_t  [  PENDING-1:0] pending_q;
  logic     [PENDING_W-1:0] pending_head_q;
  logic     [PENDING_W-1:0] pending_tail_q;
  logic     [  LEVEL_W-1:0] pending_level_q;
  single_t                  read_single;
  logic                     read_q;
  payload_t                 read_payload_q;

  always_comb begin
    read_single.stream   = payload_stream;
    read_single.time_ext = '0;
    read_single.payload  = '0;
    if (read_known) begin
      read_single.time_ext = shadow_time[payload_stream][payload_slot];
      read_single.payload  = shadow_payload[payload_stream][payload_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_head_q  <= '0;
      pending_tail_q  <= '0;
      pending_level_q <= '0;
      read_q          <= 1'b0;
    end else begin
      if (payload_read) begin
        pending_tail_q <= pending_tail_q + 1'b1;
      end
      if (take && (pending_level_q != '0)) begin
        pending_head_q <= pending_head_q + 1'b1;
      end
      pending_level_q <= pending_level_q + LEVEL_W'(payload_read)
          - LEVEL_W'(take && (pending_level_q != '0));
      read_q <= payload_read;
    end
  end

  always_ff @(posedge clk) begin
    if (payload_read) begin
      pending_q[pending_tail_q] <= read_single;
      read_payload_q <= read_single.payload;
    end
  end

  // Remember the last single handed on, forgotten at a reload
  logic                last_valid_q;
  logic [  TIME_W-1:0] last_time_q;
  logic [STREAM_W-1:0] last_stream_q;
  logic                in_order;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else if (take) begin
      last_valid_q <= 1'b1;
    end else if (reload) begin
      last_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      last_time_q   <= merged_single.time_ext;
      last_stream_q <= merged_single.stream;
    end
  end

  assign in_order = !earlier(
      merged_single.time_ext, last_time_q
  ) && ((merged_single.time_ext != last_time_q) || (merged_single.stream >= last_stream_q));

  // Count the singles traced for the summary
  logic [COUNT_W-1:0] traced_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      traced_q <= '0;
    end else if (take && (pending_level_q != '0)) begin
      traced_q <= traced_q + 1'b1;
    end
  end

  final begin
    $display("thy_coin_flow_chk: %0d singles traced from the store to the merged output", traced_q);
  end

  // Store writes and payload reads
  a_write_stream :
  assert property (@(posedge clk) disable iff (!rst_n) store_valid |-> write_known)
  else $error("store write for stream %0d, beyond the last stream", store_single.stream);

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) store_valid |-> !write_marked)
  else
    $error(
        "store write over the unread single in stream %0d slot %0d", store_single.stream, write_slot
    );

  a_read_stream :
  assert property (@(posedge clk) disable iff (!rst_n) payload_read |-> read_known)
  else $error("payload read for stream %0d, beyond the last stream", payload_stream);

  a_read_marked :
  assert property (@(posedge clk) disable iff (!rst_n) payload_read |-> read_marked)
  else
    $error(
        "payload read of stream %0d slot %0d, which holds no unread single",
        payload_stream,
        payload_slot
    );

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> payload_data == read_payload_q)
  else $error("payload read returned %h, stored was %h", payload_data, read_payload_q);

  a_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !store_busy |-> marked_q == '0)
  else $error("store not busy while a stored single is unread");

  // Merged output
  a_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      payload_read && !take |-> pending_level_q < LEVEL_W'(PENDING))
  else $error("more than %0d singles between the payload read and the output", PENDING);

  a_pending_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_level_q != '0) |-> merge_busy)
  else $error("merge not busy while a single read from the store waits");

  a_merged_read :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> pending_level_q != '0)
  else $error("merged single %h never read from the store", merged_single);

  a_merged_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && (pending_level_q != '0) |-> merged_single == pending_q[pending_head_q])
  else
    $error(
        "merged single %h differs from the stored single %h",
        merged_single,
        pending_q[pending_head_q]
    );

  a_merged_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) take && last_valid_q && !reload |-> in_order)
  else
    $error(
        "merged single at %0d stream %0d follows %0d stream %0d",
        merged_single.time_ext,
        merged_single.stream,
        last_time_q,
        last_stream_q
    );

  c_traced :
  cover property (@(posedge clk) disable iff (!rst_n)
      take && (pending_level_q != '0) && last_valid_q && !reload);

endmodule

bind thy_coin_top thy_coin_flow_chk u_flow_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .reload        (cfg.reload),
    .store_valid   (store.valid),
    .store_single  (store.single),
    .write_ptr     (u_store.write_ptr_q),
    .payload_read  (payload.read),
    .payload_stream(payload.stream),
    .payload_slot  (payload.slot),
    .payload_data  (payload.data),
    .merged_valid  (merged.valid),
    .merged_single (merged.single),
    .prompt_ready  (merged.prompt_ready),
    .delay_ready   (merged.delay_ready),
    .store_busy    (count.store_busy),
    .merge_busy    (count.merge_busy)
);
