// Store region slot lifetime proof

module thy_coin_store_prop
  import thy_coin_pkg::*;
#(
    parameter int unsigned REGION = 0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     write_request,
    input logic     [ STREAM_W-1:0] write_stream,
    input logic     [   TIME_W-1:0] write_time,
    input payload_t                 write_payload,
    input logic                     reload,
    input logic     [   TIME_W-1:0] floor_time,
    input logic     [N_STREAMS-1:0] pop_request,
    input logic                     read_request,
    input logic     [ STREAM_W-1:0] read_stream
);

  localparam int unsigned COUNT_W = $clog2(STREAM_DEPTH + 1);
  localparam logic [STREAM_W-1:0] REGION_FIELD = STREAM_W'(REGION);

  thy_coin_cfg_if cfg ();
  thy_coin_store_if store ();
  thy_coin_leaf_if leaf ();
  thy_coin_payload_if payload ();
  thy_coin_count_if count ();

  thy_coin_store u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .store  (store),
      .leaf   (leaf),
      .payload(payload),
      .count  (count)
  );

  // Drive the unused configuration
  assign cfg.enable = 1'b1;
  assign cfg.window = RESET_WINDOW;
  assign cfg.delay = RESET_DELAY;
  assign cfg.policy = POLICY_ALL_PAIRS;
  assign cfg.late_limit = RESET_LATE_LIMIT;
  assign cfg.lead = RESET_LEAD;
  assign cfg.e_low = '0;
  assign cfg.e_high = RESET_E_HIGH;
  assign cfg.now = floor_time;
  assign cfg.floor_time = floor_time;
  assign cfg.reload = reload;

  // Write only into a region with room
  assign store.valid = write_request && !store.full[write_stream];
  assign store.single.time_ext = write_time;
  assign store.single.stream = write_stream;
  assign store.single.payload = write_payload;

  // Pop leaf heads into the tree and free their slots in stream order, as the merge root does
  logic [N_STREAMS-1:0]             read_stream_hit;
  logic [N_STREAMS-1:0][SLOT_W-1:0] next_slot;
  logic [N_STREAMS-1:0][SLOT_W-1:0] free_slot;

  for (genvar s = 0; s < N_STREAMS; s++) begin : g_stream
    logic [COUNT_W-1:0] inside_q;

    assign leaf.pop[s] = pop_request[s] && leaf.valid[s];
    assign read_stream_hit[s] = read_request && (read_stream == STREAM_W'(s)) && (inside_q != '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_slot[s] <= '0;
        free_slot[s] <= '0;
        inside_q <= '0;
      end else begin
        if (leaf.pop[s]) begin
          next_slot[s] <= next_slot[s] + 1'b1;
        end
        if (read_stream_hit[s]) begin
          free_slot[s] <= free_slot[s] + 1'b1;
        end
        inside_q <= inside_q + COUNT_W'(leaf.pop[s]) - COUNT_W'(read_stream_hit[s]);
      end
    end
  end

  assign payload.read   = |read_stream_hit;
  assign payload.stream = read_stream;
  assign payload.slot   = free_slot[read_stream];

  // Track every slot of the region from its write to its payload read
  logic                    write_here;
  logic                    fetch_here;
  logic                    free_here;
  logic                    pop_here;
  logic [      SLOT_W-1:0] write_slot;
  logic [      SLOT_W-1:0] fetch_slot;
  logic [STREAM_DEPTH-1:0] written;
  logic [STREAM_DEPTH-1:0] fetched;

  assign write_here = store.valid && (u_dut.write_addr[STORE_ADDR_W-1:SLOT_W] == REGION_FIELD);
  assign write_slot = u_dut.write_addr[SLOT_W-1:0];
  assign fetch_here = u_dut.fetch_any && (u_dut.fetch_addr[STORE_ADDR_W-1:SLOT_W] == REGION_FIELD);
  assign fetch_slot = u_dut.fetch_addr[SLOT_W-1:0];
  assign free_here  = payload.read && (payload.stream == REGION_FIELD);
  assign pop_here   = leaf.pop[REGION];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
      fetched <= '0;
    end else begin
      for (int slot = 0; slot < STREAM_DEPTH; slot++) begin
        if (write_here && write_slot == SLOT_W'(slot)) begin
          written[slot] <= 1'b1;
          fetched[slot] <= 1'b0;
        end else if (free_here && payload.slot == SLOT_W'(slot)) begin
          written[slot] <= 1'b0;
          fetched[slot] <= 1'b0;
        end
        if (fetch_here && fetch_slot == SLOT_W'(slot)) begin
          fetched[slot] <= 1'b1;
        end
      end
    end
  end

  // Relate the region pointers to the slots in the leaf, in flight and in the tree
  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam int unsigned LEAF_COUNT_W = $clog2(LEAF_DEPTH + 1);

  logic [       PTR_W-1:0] unread;
  logic [LEAF_COUNT_W-1:0] leaf_count;
  logic                    flight;
  logic [     COUNT_W-1:0] held;
  logic [     COUNT_W-1:0] taken;
  logic [      SLOT_W-1:0] oldest;
  logic [STREAM_DEPTH-1:0] written_model;
  logic [STREAM_DEPTH-1:0] fetched_model;
  logic                    pointers_agree;
  logic                    leaf_agrees;

  assign held = u_dut.held_q[REGION];
  assign unread = u_dut.write_ptr_q[REGION] - u_dut.read_ptr_q[REGION];
  assign leaf_count = LEAF_COUNT_W'($countones(u_dut.occupied_q[REGION]));
  assign flight = u_dut.fetch_valid_q && (u_dut.fetch_stream_q == STREAM_W'(REGION));
  assign taken = COUNT_W'(g_stream[REGION].inside_q) + COUNT_W'(leaf_count) + COUNT_W'(flight);
  assign oldest = SLOT_W'(u_dut.write_ptr_q[REGION]) - SLOT_W'(held);

  // Slots from the oldest held one, wrapping inside the region
  function automatic logic [COUNT_W-1:0] distance(input logic [SLOT_W-1:0] slot,
                                                  input logic [SLOT_W-1:0] first);
    logic [SLOT_W-1:0] offset;
    offset = slot - first;
    return COUNT_W'(offset);
  endfunction

  always_comb begin
    for (int slot = 0; slot < STREAM_DEPTH; slot++) begin
      written_model[slot] = distance(SLOT_W'(slot), oldest) < held;
      fetched_model[slot] = distance(SLOT_W'(slot), oldest) < held - COUNT_W'(unread);
    end
  end

  assign pointers_agree = (held <= COUNT_W'(STREAM_DEPTH)) && (COUNT_W'(unread) <= held) &&
      (g_stream[REGION].inside_q <= COUNT_W'(STREAM_DEPTH)) &&
      (held - COUNT_W'(unread) == taken) && (free_slot[REGION] == oldest) &&
      (next_slot[REGION] == oldest + SLOT_W'(g_stream[REGION].inside_q)) &&
      (SLOT_W'(u_dut.read_ptr_q[REGION]) == next_slot[REGION] + SLOT_W'(leaf_count) +
       SLOT_W'(flight));
  assign leaf_agrees = (!u_dut.occupied_q[REGION][1] || u_dut.occupied_q[REGION][0]) &&
      (!u_dut.occupied_q[REGION][0] || u_dut.leaf_slot_q[REGION][0] == next_slot[REGION]) &&
      (!u_dut.occupied_q[REGION][1] || u_dut.leaf_slot_q[REGION][1] == next_slot[REGION] + 1'b1) &&
      (!flight || u_dut.fetch_slot_q == next_slot[REGION] + SLOT_W'(leaf_count)) &&
      (COUNT_W'(leaf_count) + COUNT_W'(flight) <= COUNT_W'(LEAF_DEPTH));

`ifdef FORMAL

  logic reset_seen = 1'b0;

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    if (!reset_seen) begin
      assume (!rst_n);
    end
  end

  // Slot lifetime
  always_comb begin
    if (reset_seen && rst_n) begin
      p_write_free : assert (!write_here || !written[write_slot]);
      p_fetch_written : assert (!fetch_here || (written[fetch_slot] && !fetched[fetch_slot]));
      p_read_written : assert (!free_here || (written[payload.slot] && fetched[payload.slot]));
      p_pop_slot : assert (!pop_here || (leaf.key[REGION].slot == next_slot[REGION]));
      p_pointers : assert (pointers_agree);
      p_leaf : assert (leaf_agrees);
      p_written : assert (written == written_model);
      p_fetched : assert (fetched == fetched_model);
    end
  end

`else

  // Slot lifetime
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) write_here |-> !written[write_slot]);

  a_fetch_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_here |-> written[fetch_slot] && !fetched[fetch_slot]);

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_here |-> written[payload.slot] && fetched[payload.slot]);

  a_pop_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_here |-> leaf.key[REGION].slot == next_slot[REGION]);

  // Region bookkeeping
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) pointers_agree);

  a_leaf :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_agrees);

  a_written :
  assert property (@(posedge clk) disable iff (!rst_n) written == written_model);

  a_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) fetched == fetched_model);

  // Reach the interesting cases
  c_region_full :
  cover property (@(posedge clk) disable iff (!rst_n) free_here && (&written));

  c_write_behind_read :
  cover property (@(posedge clk) disable iff (!rst_n) write_here && free_here);

`endif

endmodule
