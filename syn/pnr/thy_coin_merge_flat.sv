// Coincidence merge tree with flat ports

module thy_coin_merge_flat
  import thy_coin_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic     [N_STREAMS-1:0]              leaf_valid,
    input  key_t     [N_STREAMS-1:0]              leaf_key,
    input  logic     [N_STREAMS-1:0][TIME_W-1:0] leaf_bound,
    output logic     [N_STREAMS-1:0]              leaf_pop,
    output logic                                  payload_read,
    output logic     [ STREAM_W-1:0]              payload_stream,
    output logic     [   SLOT_W-1:0]              payload_slot,
    input  payload_t                              payload_data,
    output logic                                  merged_valid,
    output single_t                               merged_single,
    output logic     [   TIME_W-1:0]              merged_bound,
    input  logic                                  merged_prompt_ready,
    input  logic                                  merged_delay_ready,
    output logic                                  count_merged,
    output logic                                  count_merge_busy
);

  thy_coin_leaf_if leaf ();
  thy_coin_payload_if payload ();
  thy_coin_merged_if merged ();
  thy_coin_count_if count ();

  // Leaf buffers, payload and readiness in
  assign leaf.valid          = leaf_valid;
  assign leaf.key            = leaf_key;
  assign leaf.bound          = leaf_bound;
  assign payload.data        = payload_data;
  assign merged.prompt_ready = merged_prompt_ready;
  assign merged.delay_ready  = merged_delay_ready;

  thy_coin_merge u_merge (
      .clk    (clk),
      .rst_n  (rst_n),
      .leaf   (leaf),
      .payload(payload),
      .merged (merged),
      .count  (count)
  );

  // Pops, payload reads and merged singles out
  assign leaf_pop         = leaf.pop;
  assign payload_read     = payload.read;
  assign payload_stream   = payload.stream;
  assign payload_slot     = payload.slot;
  assign merged_valid     = merged.valid;
  assign merged_single    = merged.single;
  assign merged_bound     = merged.bound;
  assign count_merged     = count.merged;
  assign count_merge_busy = count.merge_busy;

endmodule
