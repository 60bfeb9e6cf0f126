// Coincidence store with flat ports

module thy_coin_store_flat
  import thy_coin_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic     [   TIME_W-1:0]              cfg_floor_time,
    input  logic                                  cfg_reload,
    input  logic                                  store_valid,
    input  single_t                               store_single,
    output logic     [N_STREAMS-1:0]              store_full,
    output logic     [N_STREAMS-1:0]              leaf_valid,
    output key_t     [N_STREAMS-1:0]              leaf_key,
    output logic     [N_STREAMS-1:0][TIME_W-1:0] leaf_bound,
    input  logic     [N_STREAMS-1:0]              leaf_pop,
    input  logic                                  payload_read,
    input  logic     [ STREAM_W-1:0]              payload_stream,
    input  logic     [   SLOT_W-1:0]              payload_slot,
    output payload_t                              payload_data,
    output logic                                  count_store_busy
);

  thy_coin_cfg_if cfg ();
  thy_coin_store_if store ();
  thy_coin_leaf_if leaf ();
  thy_coin_payload_if payload ();
  thy_coin_count_if count ();

  // Configuration, singles, pops and payload reads in
  assign cfg.floor_time = cfg_floor_time;
  assign cfg.reload     = cfg_reload;
  assign store.valid    = store_valid;
  assign store.single   = store_single;
  assign leaf.pop       = leaf_pop;
  assign payload.read   = payload_read;
  assign payload.stream = payload_stream;
  assign payload.slot   = payload_slot;

  thy_coin_store u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .store  (store),
      .leaf   (leaf),
      .payload(payload),
      .count  (count)
  );

  // Region space, leaf buffers and payload out
  assign store_full       = store.full;
  assign leaf_valid       = leaf.valid;
  assign leaf_key         = leaf.key;
  assign leaf_bound       = leaf.bound;
  assign payload_data     = payload.data;
  assign count_store_busy = count.store_busy;

endmodule
