// k-nearest selector and pass decision

module thy_knn
  import thy_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          thy_cand_if.dst     cand,
          thy_decision_if.src decision,
          thy_result_if.src   result
);

  localparam int unsigned COORD_W = GRID_W + 2;

  typedef logic signed [COORD_W-1:0] coord_t;

  localparam coord_t WIN_LAST = coord_t'(WIN - 1);
  localparam coord_t HALF_C = coord_t'(WIN_HALF);
  localparam coord_t ORIGIN_MAX = coord_t'(GRID - WIN);

  // Keep the k smallest keys
  logic [K_MAX-1:0]             entry_valid;
  logic [K_MAX-1:0][DIST_W-1:0] entry_distance;
  logic [K_MAX-1:0][ IDX_W-1:0] entry_index;
  logic [K_MAX-1:0][GRID_W-1:0] entry_gx;
  logic [K_MAX-1:0][GRID_W-1:0] entry_gy;
  logic [K_MAX-1:0][ DOI_W-1:0] entry_doi;

  thy_knn_select u_select (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (cand.valid),
      .in_restart    (cand.tag.first_event),
      .in_distance   (cand.distance),
      .in_index      (cand.tag.index),
      .in_gx         (cand.tag.gx),
      .in_gy         (cand.tag.gy),
      .in_doi        (cand.tag.doi),
      .entry_valid   (entry_valid),
      .entry_distance(entry_distance),
      .entry_index   (entry_index),
      .entry_gx      (entry_gx),
      .entry_gy      (entry_gy),
      .entry_doi     (entry_doi)
  );

  // Take k from the first candidate of the event
  logic [KCODE_W-1:0] event_kcode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_kcode <= '0;
    end else if (cand.valid && cand.tag.first_event) begin
      event_kcode <= cand.tag.kcode;
    end
  end

  // Note the window and pass of the last candidate of a pass
  logic              pass_end;
  logic              end_pass;
  logic [GRID_W-1:0] end_origin_x;
  logic [GRID_W-1:0] end_origin_y;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_end <= 1'b0;
    end else begin
      pass_end <= cand.valid && cand.tag.last_pass;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pass <= 1'b0;
    end else if (cand.valid && cand.tag.last_pass) begin
      end_pass <= cand.tag.pass;
    end
  end

  always_ff @(posedge clk) begin
    if (cand.valid && cand.tag.last_pass) begin
      end_origin_x <= cand.tag.origin_x;
      end_origin_y <= cand.tag.origin_y;
    end
  end

  // Place a window around one axis of the nearest point
  function automatic coord_t centered(input logic [GRID_W-1:0] point);
    coord_t origin;
    origin = coord_t'({2'b00, point}) - HALF_C;
    if (origin < 0) begin
      return '0;
    end
    if (origin > ORIGIN_MAX) begin
      return ORIGIN_MAX;
    end
    return origin;
  endfunction

  // Test the nearest entry against the rim
  coord_t old_x;
  coord_t old_y;
  coord_t near_x;
  coord_t near_y;
  coord_t new_x;
  coord_t new_y;
  logic   on_rim;
  logic   moved;

  assign old_x = coord_t'({2'b00, end_origin_x});
  assign old_y = coord_t'({2'b00, end_origin_y});
  assign near_x = coord_t'({2'b00, entry_gx[0]});
  assign near_y = coord_t'({2'b00, entry_gy[0]});
  assign new_x = centered(entry_gx[0]);
  assign new_y = centered(entry_gy[0]);
  assign on_rim = (near_x == old_x) || (near_x == old_x + WIN_LAST) ||
      (near_y == old_y) || (near_y == old_y + WIN_LAST);
  assign moved = (new_x != old_x) || (new_y != old_y);

  // Decide two cycles after the last candidate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decision.valid <= 1'b0;
      decision.recenter <= 1'b0;
    end else begin
      decision.valid <= pass_end;
      decision.recenter <= pass_end && !end_pass && on_rim && moved;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_end) begin
      decision.origin_x <= GRID_W'(new_x);
      decision.origin_y <= GRID_W'(new_y);
      decision.nearest  <= entry_index[0];
    end
  end

  // Compute the result two cycles after a final decision
  thy_knn_result u_result (
      .clk           (clk),
      .rst_n         (rst_n),
      .pass_end      (pass_end),
      .final_decision(decision.valid && !decision.recenter),
      .recentered    (end_pass),
      .kcode         (event_kcode),
      .entry_valid   (entry_valid),
      .entry_distance(entry_distance),
      .entry_index   (entry_index),
      .entry_gx      (entry_gx),
      .entry_gy      (entry_gy),
      .entry_doi     (entry_doi),
      .result        (result)
  );

endmodule
