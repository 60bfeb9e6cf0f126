// Distance unit checker

module thy_dist_chk
  import thy_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     query_valid,
    input logic     query_load,
    input logic     pat_valid,
    input thy_tag_t pat_tag,
    input logic     cand_valid,
    input thy_tag_t cand_tag
);

  logic [3:0] age;
  logic       staged;

  // Count cycles since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (age != '1) begin
      age <= age + 4'd1;
    end
  end

  // Track a staged query not yet taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged <= 1'b0;
    end else if (query_valid) begin
      staged <= 1'b1;
    end else if (query_load) begin
      staged <= 1'b0;
    end
  end

  // Candidate latency and tag
  a_cand_follows_pat :
  assert property (@(posedge clk) disable iff (!rst_n)
    pat_valid |-> ##LAT_DIST (cand_valid && (cand_tag == $past(
      pat_tag, LAT_DIST
  ))));

  a_cand_has_pat :
  assert property (@(posedge clk) disable iff (!rst_n)
    (age >= 4'(LAT_DIST)) && cand_valid |-> $past(
      pat_valid, LAT_DIST
  ));

  // Load with the first pattern of an event only
  a_load_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    query_load == (pat_valid && pat_tag.first_event));

  // Staging must not be overwritten before it is taken
  a_staging_taken :
  assert property (@(posedge clk) disable iff (!rst_n) query_valid && staged |-> query_load);

endmodule

bind thy_dist thy_dist_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .query_valid(query.valid),
    .query_load (query.load),
    .pat_valid  (pat.valid),
    .pat_tag    (pat.tag),
    .cand_valid (cand.valid),
    .cand_tag   (cand.tag)
);
