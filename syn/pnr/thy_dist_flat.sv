// Distance lanes with flat ports

module thy_dist_flat
  import thy_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            query_valid,
    input  logic     [  N_CH-1:0][U8_W-1:0] query_query,
    input  logic     [  N_CH-1:0]           query_mask,
    output logic                            query_load,
    input  logic                            pat_valid,
    input  thy_tag_t                        pat_tag,
    input  logic     [ PAT_W-1:0]           pat_pattern,
    output logic                            cand_valid,
    output thy_tag_t                        cand_tag,
    output logic     [DIST_W-1:0]           cand_distance
);

  thy_query_if norm_query ();
  thy_pat_if pat ();
  thy_cand_if cand ();

  // Query and patterns in
  assign norm_query.valid = query_valid;
  assign norm_query.query = query_query;
  assign norm_query.mask  = query_mask;
  assign pat.valid        = pat_valid;
  assign pat.tag          = pat_tag;
  assign pat.pattern      = pat_pattern;

  thy_dist u_dist (
      .clk  (clk),
      .rst_n(rst_n),
      .query(norm_query),
      .pat  (pat),
      .cand (cand)
  );

  // Staging strobe and candidates out
  assign query_load    = norm_query.load;
  assign cand_valid    = cand.valid;
  assign cand_tag      = cand.tag;
  assign cand_distance = cand.distance;

endmodule
