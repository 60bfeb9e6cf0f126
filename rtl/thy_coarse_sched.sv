// Search address schedule

module thy_coarse_sched
  import thy_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start,
    input logic           [ GRID_W-1:0] start_x,
    input logic           [ GRID_W-1:0] start_y,
    input logic           [KCODE_W-1:0] start_kcode,
    input logic                         recenter,
    input logic           [ GRID_W-1:0] recenter_x,
    input logic           [ GRID_W-1:0] recenter_y,
          thy_addr_if.src               addr
);

  localparam int unsigned COORD_W = GRID_W + 2;
  localparam int unsigned SPAN_W = $clog2(WIN + 1);

  typedef logic signed [COORD_W-1:0] coord_t;
  typedef logic [IDX_W-1:0] index_t;
  typedef logic [SPAN_W-1:0] span_t;
  typedef index_t [GRID-1:0] grid_table_t;
  typedef index_t [WIN:0] span_table_t;

  localparam coord_t WIN_C = coord_t'(WIN);
  localparam coord_t WIN_LAST = coord_t'(WIN - 1);
  localparam coord_t ONE = coord_t'(1);
  localparam logic [DOI_W-1:0] DOI_LAST = DOI_W'(DOI_BINS - 1);

  // Build the constant index tables
  function automatic grid_table_t row_base_table();
    grid_table_t table_out;
    for (int row = 0; row < GRID; row++) begin
      table_out[row] = index_t'(row * GRID * DOI_BINS);
    end
    return table_out;
  endfunction

  function automatic grid_table_t column_base_table();
    grid_table_t table_out;
    for (int column = 0; column < GRID; column++) begin
      table_out[column] = index_t'(column * DOI_BINS);
    end
    return table_out;
  endfunction

  // Step the index from the last point of a row to the first point of the
  // next row, where span counts the columns from that point to the row end
  function automatic span_table_t jump_table();
    span_table_t table_out;
    for (int span = 0; span <= WIN; span++) begin
      table_out[span] = index_t'(GRID * DOI_BINS + 1 - span * DOI_BINS);
    end
    return table_out;
  endfunction

  localparam grid_table_t ROW_BASE = row_base_table();
  localparam grid_table_t COLUMN_BASE = column_base_table();
  localparam span_table_t JUMP = jump_table();

  function automatic index_t point_index(input logic [GRID_W-1:0] column,
                                         input logic [GRID_W-1:0] row);
    return ROW_BASE[row] + COLUMN_BASE[column];
  endfunction

  function automatic coord_t widen(input logic [GRID_W-1:0] value);
    return coord_t'({2'b00, value});
  endfunction

  // Hold the current address and pass
  logic                  valid_q;
  thy_tag_t              tag_q;
  logic     [GRID_W-1:0] first_x_q;
  logic     [GRID_W-1:0] first_y_q;
  logic     [GRID_W-1:0] row_last_q;
  logic     [GRID_W-1:0] col_first_q;
  logic     [GRID_W-1:0] col_last_q;
  index_t                jump_q;
  logic                  next_valid_q;
  logic     [GRID_W-1:0] next_row_last_q;
  logic     [GRID_W-1:0] next_col_first_q;
  logic     [GRID_W-1:0] next_col_last_q;
  index_t                next_jump_q;
  index_t                switch_jump_q;

  logic                  valid_d;
  thy_tag_t              tag_d;
  logic     [GRID_W-1:0] row_last_d;
  logic     [GRID_W-1:0] col_first_d;
  logic     [GRID_W-1:0] col_last_d;
  index_t                jump_d;
  logic                  next_valid_d;
  logic     [GRID_W-1:0] next_row_last_d;
  logic     [GRID_W-1:0] next_col_first_d;
  logic     [GRID_W-1:0] next_col_last_d;
  index_t                next_jump_d;
  index_t                switch_jump_d;

  // Measure the move of the window
  coord_t                old_x;
  coord_t                old_y;
  coord_t                new_x;
  coord_t                new_y;
  coord_t                shift_x;
  coord_t                shift_y;
  coord_t                part_first;
  coord_t                part_last;
  coord_t                full_first;
  coord_t                full_last;
  span_t                 part_span;
  logic     [GRID_W-1:0] first_row;
  logic                  has_part;

  assign old_x = widen(first_x_q);
  assign old_y = widen(first_y_q);
  assign new_x = widen(recenter_x);
  assign new_y = widen(recenter_y);
  assign shift_x = new_x - old_x;
  assign shift_y = new_y - old_y;
  assign has_part = (shift_x != '0);
  assign full_first = new_x;
  assign full_last = new_x + WIN_LAST;

  // Pick the columns of the new window that the old one missed
  always_comb begin
    if (shift_x > 0) begin
      part_first = old_x + WIN_C;
      part_last  = new_x + WIN_LAST;
      part_span  = span_t'(shift_x);
    end else begin
      part_first = new_x;
      part_last  = old_x - ONE;
      part_span  = span_t'(-shift_x);
    end
  end

  // Compute the next address
  always_comb begin
    logic row_end;
    logic pass_end;

    valid_d = valid_q;
    tag_d = tag_q;
    row_last_d = row_last_q;
    col_first_d = col_first_q;
    col_last_d = col_last_q;
    jump_d = jump_q;
    next_valid_d = next_valid_q;
    next_row_last_d = next_row_last_q;
    next_col_first_d = next_col_first_q;
    next_col_last_d = next_col_last_q;
    next_jump_d = next_jump_q;
    switch_jump_d = switch_jump_q;
    first_row = recenter_y;

    row_end = (tag_q.doi == DOI_LAST) && (tag_q.gx == col_last_q);
    pass_end = row_end && (tag_q.gy == row_last_q) && !next_valid_q;

    if (start) begin
      // Open the first pass over the whole window
      valid_d = 1'b1;
      tag_d.index = point_index(start_x, start_y);
      tag_d.gx = start_x;
      tag_d.gy = start_y;
      tag_d.doi = '0;
      tag_d.origin_x = start_x;
      tag_d.origin_y = start_y;
      tag_d.first_event = 1'b1;
      tag_d.first_pass = 1'b1;
      tag_d.pass = 1'b0;
      tag_d.kcode = start_kcode;
      row_last_d = GRID_W'(widen(start_y) + WIN_LAST);
      col_first_d = start_x;
      col_last_d = GRID_W'(widen(start_x) + WIN_LAST);
      jump_d = JUMP[WIN];
      next_valid_d = 1'b0;
    end else if (recenter) begin
      // Split the new window into at most two row bands, the band beside
      // the old window (missed columns only) and the band past it (full rows)
      valid_d = 1'b1;
      tag_d.first_event = 1'b0;
      tag_d.first_pass = 1'b1;
      tag_d.pass = 1'b1;
      tag_d.origin_x = recenter_x;
      tag_d.origin_y = recenter_y;
      tag_d.doi = '0;
      if (shift_y < 0) begin
        row_last_d = GRID_W'(old_y - ONE);
        col_first_d = GRID_W'(full_first);
        col_last_d = GRID_W'(full_last);
        jump_d = JUMP[WIN];
        next_valid_d = has_part;
        next_row_last_d = GRID_W'(new_y + WIN_LAST);
        next_col_first_d = GRID_W'(part_first);
        next_col_last_d = GRID_W'(part_last);
        next_jump_d = JUMP[part_span];
        switch_jump_d = JUMP[span_t'(full_last+ONE-part_first)];
      end else if (shift_y > 0 && has_part) begin
        row_last_d = GRID_W'(old_y + WIN_LAST);
        col_first_d = GRID_W'(part_first);
        col_last_d = GRID_W'(part_last);
        jump_d = JUMP[part_span];
        next_valid_d = 1'b1;
        next_row_last_d = GRID_W'(new_y + WIN_LAST);
        next_col_first_d = GRID_W'(full_first);
        next_col_last_d = GRID_W'(full_last);
        next_jump_d = JUMP[WIN];
        switch_jump_d = JUMP[span_t'(part_last+ONE-full_first)];
      end else if (shift_y > 0) begin
        first_row = GRID_W'(old_y + WIN_C);
        row_last_d = GRID_W'(new_y + WIN_LAST);
        col_first_d = GRID_W'(full_first);
        col_last_d = GRID_W'(full_last);
        jump_d = JUMP[WIN];
        next_valid_d = 1'b0;
      end else begin
        row_last_d = GRID_W'(new_y + WIN_LAST);
        col_first_d = GRID_W'(part_first);
        col_last_d = GRID_W'(part_last);
        jump_d = JUMP[part_span];
        next_valid_d = 1'b0;
      end
      tag_d.gx = col_first_d;
      tag_d.gy = first_row;
      tag_d.index = point_index(col_first_d, first_row);
    end else if (valid_q) begin
      tag_d.first_event = 1'b0;
      tag_d.first_pass  = 1'b0;
      if (!row_end) begin
        // Step the DOI bin, then the column
        tag_d.index = tag_q.index + 1'b1;
        if (tag_q.doi == DOI_LAST) begin
          tag_d.doi = '0;
          tag_d.gx  = tag_q.gx + 1'b1;
        end else begin
          tag_d.doi = tag_q.doi + 1'b1;
        end
      end else if (tag_q.gy != row_last_q) begin
        // Wrap to the next row of the band
        tag_d.index = tag_q.index + jump_q;
        tag_d.doi = '0;
        tag_d.gx = col_first_q;
        tag_d.gy = tag_q.gy + 1'b1;
      end else if (next_valid_q) begin
        // Move to the second band
        tag_d.index = tag_q.index + switch_jump_q;
        tag_d.doi = '0;
        tag_d.gx = next_col_first_q;
        tag_d.gy = tag_q.gy + 1'b1;
        row_last_d = next_row_last_q;
        col_first_d = next_col_first_q;
        col_last_d = next_col_last_q;
        jump_d = next_jump_q;
        next_valid_d = 1'b0;
      end
      if (pass_end) begin
        valid_d = 1'b0;
      end
    end

    tag_d.last_pass = (tag_d.doi == DOI_LAST) && (tag_d.gx == col_last_d) &&
        (tag_d.gy == row_last_d) && !next_valid_d;
  end

  // Update the state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      tag_q <= '0;
      row_last_q <= '0;
      col_first_q <= '0;
      col_last_q <= '0;
      jump_q <= '0;
      next_row_last_q <= '0;
      next_col_first_q <= '0;
      next_col_last_q <= '0;
      next_jump_q <= '0;
      switch_jump_q <= '0;
      first_x_q <= '0;
      first_y_q <= '0;
    end else begin
      valid_q <= valid_d;
      next_valid_q <= next_valid_d;
      tag_q <= tag_d;
      row_last_q <= row_last_d;
      col_first_q <= col_first_d;
      col_last_q <= col_last_d;
      jump_q <= jump_d;
      next_row_last_q <= next_row_last_d;
      next_col_first_q <= next_col_first_d;
      next_col_last_q <= next_col_last_d;
      next_jump_q <= next_jump_d;
      switch_jump_q <= switch_jump_d;
      if (start) begin
        first_x_q <= start_x;
        first_y_q <= start_y;
      end
    end
  end

  assign addr.valid = valid_q;
  assign addr.tag   = tag_q;

endmodule
