// Knn unit checker

module thy_knn_chk
  import thy_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          cand_valid,
    input logic                          cand_first_event,
    input logic                          cand_last_pass,
    input logic                          cand_pass,
    input logic [ IDX_W-1:0]             cand_index,
    input logic [DIST_W-1:0]             cand_distance,
    input logic [ K_MAX-1:0]             entry_valid,
    input logic [ K_MAX-1:0][DIST_W-1:0] entry_distance,
    input logic [ K_MAX-1:0][ IDX_W-1:0] entry_index,
    input logic                          decision_valid,
    input logic                          decision_recenter,
    input logic                          result_valid
);

  localparam int unsigned SEEN_W = $clog2(K_MAX + 2);

  typedef logic [KEY_W-1:0] key_t;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  key_t [K_MAX-1:0] entry_key;
  key_t             cand_key;

  assign cand_key = {cand_distance, cand_index};
  for (genvar slot = 0; slot < K_MAX; slot++) begin : g_key
    assign entry_key[slot] = {entry_distance[slot], entry_index[slot]};
  end

  // Track the smallest key dropped in the event
  key_t              min_dropped;
  logic [SEEN_W-1:0] seen;
  logic              kept;
  key_t              kept_key;
  key_t              dropped;
  logic              full;

  assign full = entry_valid[K_MAX-1];
  assign dropped = (cand_key > entry_key[K_MAX-1]) ? cand_key : entry_key[K_MAX-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      min_dropped <= '1;
      seen <= '0;
      kept <= 1'b0;
    end else begin
      kept <= 1'b0;
      if (cand_valid && cand_first_event) begin
        min_dropped <= '1;
        seen <= SEEN_W'(1);
        kept <= 1'b1;
      end else if (cand_valid) begin
        if (full && dropped < min_dropped) begin
          min_dropped <= dropped;
        end
        if (seen <= SEEN_W'(K_MAX)) begin
          seen <= seen + 1'b1;
        end
        kept <= !full || (cand_key < entry_key[K_MAX-1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid) begin
      kept_key <= cand_key;
    end
  end

  // Entry invariants
  logic sorted;
  logic smallest;
  logic present;
  int   held;

  always_comb begin
    sorted = 1'b1;
    smallest = 1'b1;
    present = 1'b0;
    held = 0;
    for (int slot = 0; slot < K_MAX; slot++) begin
      if (entry_valid[slot]) begin
        held++;
        if (entry_key[slot] > min_dropped) begin
          smallest = 1'b0;
        end
        if (entry_key[slot] == kept_key) begin
          present = 1'b1;
        end
      end
      if (slot > 0 && entry_valid[slot]) begin
        if (!entry_valid[slot-1] || entry_key[slot-1] > entry_key[slot]) begin
          sorted = 1'b0;
        end
      end
    end
  end

  a_sorted :
  assert property (sorted)
  else $error("selector entries out of order");

  a_k_smallest :
  assert property (smallest)
  else $error("selector holds a key above one it dropped");

  a_count :
  assert property (held == ((int'(seen) > K_MAX) ? K_MAX : int'(seen)))
  else $error("selector holds %0d entries after %0d candidates", held, seen);

  a_inserted :
  assert property (kept |-> present)
  else $error("candidate key %0h missing after insertion", kept_key);

  // Latency
  a_decision_latency :
  assert property (cand_valid && cand_last_pass |-> ##LAT_DECIDE decision_valid)
  else $error("no decision two cycles after the last candidate of a pass");

  a_decision_cause :
  assert property (decision_valid |-> $past(cand_valid && cand_last_pass, LAT_DECIDE))
  else $error("decision without a last candidate");

  a_repass_final :
  assert property (decision_valid && decision_recenter |-> !$past(cand_pass, LAT_DECIDE))
  else $error("re-centered pass decided to re-center again");

  a_result_latency :
  assert property (decision_valid && !decision_recenter |-> ##LAT_RESULT result_valid)
  else $error("no result two cycles after a final decision");

  a_result_cause :
  assert property (result_valid |-> $past(decision_valid && !decision_recenter, LAT_RESULT))
  else $error("result without a final decision");

endmodule

bind thy_knn thy_knn_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cand_valid       (cand.valid),
    .cand_first_event (cand.tag.first_event),
    .cand_last_pass   (cand.tag.last_pass),
    .cand_pass        (cand.tag.pass),
    .cand_index       (cand.tag.index),
    .cand_distance    (cand.distance),
    .entry_valid      (entry_valid),
    .entry_distance   (entry_distance),
    .entry_index      (entry_index),
    .decision_valid   (decision.valid),
    .decision_recenter(decision.recenter),
    .result_valid     (result.valid)
);
