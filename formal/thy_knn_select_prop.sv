// Selector keeps the smallest keys

module thy_knn_select_prop
  import thy_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_restart,
    input logic [DIST_W-1:0] in_distance,
    input logic [ IDX_W-1:0] in_index,
    input logic [ KEY_W-1:0] pick
);

  typedef struct packed {
    logic [GRID_W-1:0] gx;
    logic [GRID_W-1:0] gy;
    logic [DOI_W-1:0]  doi;
  } payload_t;

  // Tie the grid fields to the key, so a torn entry shows up
  function automatic payload_t payload_of(input logic [KEY_W-1:0] key);
    payload_t payload;
    payload.gx  = GRID_W'(key);
    payload.gy  = GRID_W'(key >> GRID_W);
    payload.doi = DOI_W'(key >> IDX_W);
    return payload;
  endfunction

  logic     [KEY_W-1:0]             in_key;
  payload_t                         in_payload;
  logic     [K_MAX-1:0]             entry_valid;
  logic     [K_MAX-1:0][DIST_W-1:0] entry_distance;
  logic     [K_MAX-1:0][ IDX_W-1:0] entry_index;
  logic     [K_MAX-1:0][GRID_W-1:0] entry_gx;
  logic     [K_MAX-1:0][GRID_W-1:0] entry_gy;
  logic     [K_MAX-1:0][ DOI_W-1:0] entry_doi;
  logic     [K_MAX-1:0][ KEY_W-1:0] entry_key;

  assign in_key = {in_distance, in_index};
  assign in_payload = payload_of(in_key);

  thy_knn_select u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_restart    (in_restart),
      .in_distance   (in_distance),
      .in_index      (in_index),
      .in_gx         (in_payload.gx),
      .in_gy         (in_payload.gy),
      .in_doi        (in_payload.doi),
      .entry_valid   (entry_valid),
      .entry_distance(entry_distance),
      .entry_index   (entry_index),
      .entry_gx      (entry_gx),
      .entry_gy      (entry_gy),
      .entry_doi     (entry_doi)
  );

  // Pick the tracked key at reset
  logic [KEY_W-1:0] tracked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= pick;
    end
  end

  // Note whether the tracked key came in since the event started
  logic seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else if (in_valid && in_restart) begin
      seen <= (in_key == tracked);
    end else if (in_valid && in_key == tracked) begin
      seen <= 1'b1;
    end
  end

  // Check every entry against its neighbour and its key
  logic [K_MAX-1:0] held_at;
  logic [K_MAX-1:0] payload_ok;
  logic [K_MAX-2:0] sorted_ok;
  logic             held;
  logic             prefix_ok;
  logic             crowded_out;

  for (genvar slot = 0; slot < K_MAX; slot++) begin : g_entry
    assign entry_key[slot] = {entry_distance[slot], entry_index[slot]};
    assign held_at[slot] = entry_valid[slot] && entry_key[slot] == tracked;
    assign payload_ok[slot] = !entry_valid[slot] ||
        {entry_gx[slot], entry_gy[slot], entry_doi[slot]} == payload_of(
        entry_key[slot]
    );
  end

  for (genvar slot = 0; slot < K_MAX - 1; slot++) begin : g_pair
    assign sorted_ok[slot] = !entry_valid[slot+1] || entry_key[slot] <= entry_key[slot+1];
  end

  assign held = |held_at;
  assign prefix_ok = (entry_valid[K_MAX-1:1] & ~entry_valid[K_MAX-2:0]) == '0;
  assign crowded_out = entry_valid[K_MAX-1] && entry_key[K_MAX-1] < tracked;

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

  // Entry order
  always_comb begin
    if (reset_seen && rst_n) begin
      p_prefix : assert (prefix_ok);
      p_sorted : assert (&sorted_ok);
      p_payload : assert (&payload_ok);
    end
  end

  // Tracked key
  always_comb begin
    if (reset_seen && rst_n) begin
      p_kept : assert (!seen || held || crowded_out);
      p_genuine : assert (!held || seen);
    end
  end

`else

  // Entry order
  a_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) prefix_ok);

  a_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) &sorted_ok);

  a_payload :
  assert property (@(posedge clk) disable iff (!rst_n) &payload_ok);

  // Tracked key
  a_kept :
  assert property (@(posedge clk) disable iff (!rst_n) seen && !held |-> crowded_out);

  a_genuine :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> seen);

  // Reach the interesting cases
  c_crowded :
  cover property (@(posedge clk) disable iff (!rst_n) seen && crowded_out);

`endif

endmodule
