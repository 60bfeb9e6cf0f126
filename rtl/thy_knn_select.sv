// Streaming k-smallest selector

module thy_knn_select
  import thy_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic                          in_restart,
    input  logic [DIST_W-1:0]             in_distance,
    input  logic [ IDX_W-1:0]             in_index,
    input  logic [GRID_W-1:0]             in_gx,
    input  logic [GRID_W-1:0]             in_gy,
    input  logic [ DOI_W-1:0]             in_doi,
    output logic [ K_MAX-1:0]             entry_valid,
    output logic [ K_MAX-1:0][DIST_W-1:0] entry_distance,
    output logic [ K_MAX-1:0][ IDX_W-1:0] entry_index,
    output logic [ K_MAX-1:0][GRID_W-1:0] entry_gx,
    output logic [ K_MAX-1:0][GRID_W-1:0] entry_gy,
    output logic [ K_MAX-1:0][ DOI_W-1:0] entry_doi
);

  // The key sits in the upper bits, so one compare orders two entries
  typedef struct packed {
    logic [DIST_W-1:0] distance;
    logic [IDX_W-1:0]  index;
    logic [GRID_W-1:0] gx;
    logic [GRID_W-1:0] gy;
    logic [DOI_W-1:0]  doi;
  } entry_t;

  entry_t             incoming;
  entry_t [K_MAX-1:0] entries;
  entry_t [K_MAX-1:0] entries_d;
  logic   [K_MAX-1:0] valid_q;
  logic   [K_MAX-1:0] valid_d;
  logic   [K_MAX-1:0] ahead;
  logic   [KEY_W-1:0] incoming_key;

  assign incoming = '{
          distance: in_distance,
          index: in_index,
          gx: in_gx,
          gy: in_gy,
          doi: in_doi
      };
  assign incoming_key = {in_distance, in_index};

  // Compare against every entry at once
  for (genvar slot = 0; slot < K_MAX; slot++) begin : g_compare
    assign ahead[slot] = !valid_q[slot] ||
        (incoming_key < {entries[slot].distance, entries[slot].index});
  end

  // Insert and shift the tail down by one
  always_comb begin
    entries_d[0] = entries[0];
    valid_d[0]   = valid_q[0];
    if (in_restart || ahead[0]) begin
      entries_d[0] = incoming;
      valid_d[0]   = 1'b1;
    end
  end

  for (genvar slot = 1; slot < K_MAX; slot++) begin : g_insert
    always_comb begin
      entries_d[slot] = entries[slot];
      valid_d[slot]   = valid_q[slot] && !in_restart;
      if (!in_restart && ahead[slot]) begin
        if (ahead[slot-1]) begin
          entries_d[slot] = entries[slot-1];
          valid_d[slot]   = valid_q[slot-1];
        end else begin
          entries_d[slot] = incoming;
          valid_d[slot]   = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (in_valid) begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      entries <= entries_d;
    end
  end

  // Unpack for the decision and the result
  for (genvar slot = 0; slot < K_MAX; slot++) begin : g_unpack
    assign entry_distance[slot] = entries[slot].distance;
    assign entry_index[slot] = entries[slot].index;
    assign entry_gx[slot] = entries[slot].gx;
    assign entry_gy[slot] = entries[slot].gy;
    assign entry_doi[slot] = entries[slot].doi;
  end

  assign entry_valid = valid_q;

endmodule
