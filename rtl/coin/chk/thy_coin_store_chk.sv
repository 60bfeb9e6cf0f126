// Coincidence store checker

module thy_coin_store_chk
  import thy_coin_pkg::*;
#(
    localparam int unsigned PTR_W = SLOT_W + 1
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             forget,
    input logic                                             store_valid,
    input logic [ STREAM_W-1:0]                             store_stream,
    input logic [   TIME_W-1:0]                             store_time,
    input logic [N_STREAMS-1:0]                             full,
    input logic                                             payload_read,
    input logic [ STREAM_W-1:0]                             payload_stream,
    input logic [   SLOT_W-1:0]                             payload_slot,
    input logic [N_STREAMS-1:0][     PTR_W-1:0]             write_ptr,
    input logic [N_STREAMS-1:0][     PTR_W-1:0]             read_ptr,
    input logic [N_STREAMS-1:0][    FILL_W-1:0]             held,
    input logic [N_STREAMS-1:0]                             fetch_request,
    input logic [N_STREAMS-1:0]                             fetch_grant,
    input logic [N_STREAMS-1:0]                             push,
    input logic [   TIME_W-1:0]                             fetched_time,
    input logic [N_STREAMS-1:0][LEAF_DEPTH-1:0]             occupied,
    input logic [N_STREAMS-1:0][LEAF_DEPTH-1:0][TIME_W-1:0] leaf_time,
    input logic [N_STREAMS-1:0]                             leaf_valid,
    input key_t [N_STREAMS-1:0]                             leaf_key,
    input logic [N_STREAMS-1:0][    TIME_W-1:0]             stream_floor,
    input logic [N_STREAMS-1:0][    TIME_W-1:0]             bound,
    input logic [N_STREAMS-1:0]                             pop,
    input logic                                             store_busy
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // True when a is before b on the wrapping time line
  function automatic logic earlier(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  // Remember the last bound and the last key that entered each leaf
  logic [N_STREAMS-1:0][TIME_W-1:0] bound_prev_q;
  logic                             forget_prev_q;
  logic [N_STREAMS-1:0][TIME_W-1:0] pushed_time_q;
  logic [N_STREAMS-1:0]             pushed_q;

  always_ff @(posedge clk) begin
    bound_prev_q  <= bound;
    forget_prev_q <= forget || !rst_n;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_q <= '0;
    end else begin
      for (int s = 0; s < int'(N_STREAMS); s++) begin
        if (forget) begin
          pushed_q[s] <= 1'b0;
        end else if (push[s]) begin
          pushed_q[s] <= 1'b1;
          pushed_time_q[s] <= fetched_time;
        end
      end
    end
  end

  // Gather the per-stream rules
  logic [N_STREAMS-1:0] held_over;
  logic [N_STREAMS-1:0] unread_over;
  logic [N_STREAMS-1:0] full_wrong;
  logic [N_STREAMS-1:0] leaf_overflow;
  logic [N_STREAMS-1:0] leaf_unsorted;
  logic [N_STREAMS-1:0] leaf_gap;
  logic [N_STREAMS-1:0] push_unsorted;
  logic [N_STREAMS-1:0] push_below_bound;
  logic [N_STREAMS-1:0] bound_fell;
  logic [N_STREAMS-1:0] bound_above_head;
  logic [N_STREAMS-1:0] key_stream_wrong;
  logic [N_STREAMS-1:0] fetch_wrong;
  logic [SLOT_W-1:0] oldest_slot;

  always_comb begin
    for (int s = 0; s < int'(N_STREAMS); s++) begin
      held_over[s] = (held[s] > FILL_W'(STREAM_DEPTH));
      unread_over[s] = (PTR_W'(write_ptr[s] - read_ptr[s]) > PTR_W'(held[s]));
      full_wrong[s] = full[s] != (held[s] == FILL_W'(STREAM_DEPTH));
      leaf_overflow[s] = push[s] && occupied[s][LEAF_DEPTH-1] && !pop[s];
      leaf_unsorted[s] = 1'b0;
      leaf_gap[s] = 1'b0;
      for (int entry = 0; entry + 1 < int'(LEAF_DEPTH); entry++) begin
        if (occupied[s][entry+1] && earlier(leaf_time[s][entry+1], leaf_time[s][entry])) begin
          leaf_unsorted[s] = 1'b1;
        end
        if (occupied[s][entry+1] && !occupied[s][entry]) begin
          leaf_gap[s] = 1'b1;
        end
      end
      push_unsorted[s] = push[s] && pushed_q[s] && earlier(fetched_time, pushed_time_q[s]);
      push_below_bound[s] = push[s] &&
          (earlier(fetched_time, bound[s]) || earlier(fetched_time, stream_floor[s]));
      bound_fell[s] = !forget_prev_q && earlier(bound[s], bound_prev_q[s]);
      bound_above_head[s] = leaf_valid[s] && earlier(leaf_key[s].time_ext, bound[s]);
      key_stream_wrong[s] = leaf_valid[s] && (leaf_key[s].stream != STREAM_W'(s));
      fetch_wrong[s] = fetch_grant[s] && !fetch_request[s];
    end
    oldest_slot = SLOT_W'(write_ptr[payload_stream] - PTR_W'(held[payload_stream]));
  end

  // Regions
  a_held_max :
  assert property (held_over == '0)
  else $error("region holds more than %0d singles", STREAM_DEPTH);

  a_unread_held :
  assert property (unread_over == '0)
  else $error("more unread keys than held singles");

  a_full :
  assert property (full_wrong == '0)
  else $error("full flag differs from the region count");

  a_write_room :
  assert property (store_valid |-> !full[store_stream])
  else $error("write into the full region of stream %0d", store_stream);

  a_write_above_bound :
  assert property (store_valid |-> !earlier(store_time, bound[store_stream]))
  else $error("stream %0d stores a key below its bound", store_stream);

  a_write_above_floor :
  assert property (store_valid |-> !earlier(store_time, stream_floor[store_stream]))
  else $error("stream %0d stores a key below its floor", store_stream);

  a_read_held :
  assert property (payload_read |-> held[payload_stream] != '0)
  else $error("payload read of the empty region of stream %0d", payload_stream);

  a_read_oldest :
  assert property (payload_read |-> payload_slot == oldest_slot)
  else $error("payload read of slot %0d, oldest held is %0d", payload_slot, oldest_slot);

  a_busy :
  assert property (store_busy == (held != '0))
  else $error("store busy flag differs from the region counts");

  // Key fetch
  a_fetch_onehot :
  assert property ($onehot0(fetch_grant))
  else $error("more than one key read in a cycle");

  a_fetch_request :
  assert property (fetch_wrong == '0)
  else $error("key read for a stream without an unread key or leaf room");

  // Leaf buffers and bounds
  a_leaf_overflow :
  assert property (leaf_overflow == '0)
  else $error("key pushed into a full leaf buffer");

  a_leaf_gap :
  assert property (leaf_gap == '0)
  else $error("leaf buffer holds a key behind an empty entry");

  a_pop_valid :
  assert property ((pop & ~leaf_valid) == '0)
  else $error("pop of an empty leaf buffer");

  a_leaf_sorted :
  assert property (leaf_unsorted == '0)
  else $error("leaf buffer keys out of time order");

  a_push_sorted :
  assert property (push_unsorted == '0)
  else $error("key enters a leaf below the one before it");

  a_push_bound :
  assert property (push_below_bound == '0)
  else $error("key enters a leaf below its stream bound or floor");

  a_bound_rises :
  assert property (bound_fell == '0)
  else $error("stream bound fell without a reload");

  a_bound_head :
  assert property (bound_above_head == '0)
  else $error("stream bound above its leaf head");

  a_key_stream :
  assert property (key_stream_wrong == '0)
  else $error("leaf key carries another stream number");

endmodule

bind thy_coin_store thy_coin_store_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .forget        (forget),
    .store_valid   (store.valid),
    .store_stream  (store.single.stream),
    .store_time    (store.single.time_ext),
    .full          (store.full),
    .payload_read  (payload.read),
    .payload_stream(payload.stream),
    .payload_slot  (payload.slot),
    .write_ptr     (write_ptr_q),
    .read_ptr      (read_ptr_q),
    .held          (held_q),
    .fetch_request (fetch_request),
    .fetch_grant   (fetch_grant),
    .push          (push),
    .fetched_time  (fetched_time),
    .occupied      (occupied_q),
    .leaf_time     (leaf_time_q),
    .leaf_valid    (leaf.valid),
    .leaf_key      (leaf.key),
    .stream_floor  (floor_q),
    .bound         (leaf.bound),
    .pop           (leaf.pop),
    .store_busy    (count.store_busy)
);
