// Selector with flat ports

module thy_knn_flat
  import thy_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      cand_valid,
    input  thy_tag_t                  cand_tag,
    input  logic     [    DIST_W-1:0] cand_distance,
    output logic                      decision_valid,
    output logic                      decision_recenter,
    output logic     [    GRID_W-1:0] decision_origin_x,
    output logic     [    GRID_W-1:0] decision_origin_y,
    output logic     [     IDX_W-1:0] decision_nearest,
    output logic                      result_valid,
    output logic     [     POS_W-1:0] result_pos_x,
    output logic     [     POS_W-1:0] result_pos_y,
    output logic     [DOI_MEAN_W-1:0] result_doi,
    output logic     [    DIST_W-1:0] result_quality,
    output logic     [     IDX_W-1:0] result_nearest,
    output logic                      result_recentered
);

  thy_cand_if cand ();
  thy_decision_if decision ();
  thy_result_if result ();

  // Candidates in
  assign cand.valid    = cand_valid;
  assign cand.tag      = cand_tag;
  assign cand.distance = cand_distance;

  thy_knn u_knn (
      .clk     (clk),
      .rst_n   (rst_n),
      .cand    (cand),
      .decision(decision),
      .result  (result)
  );

  // Decision out
  assign decision_valid    = decision.valid;
  assign decision_recenter = decision.recenter;
  assign decision_origin_x = decision.origin_x;
  assign decision_origin_y = decision.origin_y;
  assign decision_nearest  = decision.nearest;

  // Result out, without the monitor tap
  assign result_valid      = result.valid;
  assign result_pos_x      = result.pos_x;
  assign result_pos_y      = result.pos_y;
  assign result_doi        = result.doi;
  assign result_quality    = result.quality;
  assign result_nearest    = result.nearest;
  assign result_recentered = result.recentered;

endmodule
