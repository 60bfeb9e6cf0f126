// Window, prepared slot and launch

module thy_coarse
  import thy_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          thy_prep_if.dst     prep,
          thy_launch_if.src   launch,
          thy_addr_if.src     addr,
          thy_decision_if.dst decision,
          thy_table_if.owner  tbl
);

  localparam int unsigned CORR_W = 2 * CELL_W;
  localparam int unsigned CORR_AW = $clog2(CORR_CELLS);
  localparam int unsigned ROW_LSB = 8;

  // Share the correction table between prep and the table bus
  logic               ram_en;
  logic               ram_we;
  logic [CORR_AW-1:0] ram_addr;
  logic [ CORR_W-1:0] ram_wdata;
  logic [ CORR_W-1:0] ram_rdata;
  logic               table_read_q;

  assign ram_en = prep.valid || tbl.req;
  assign ram_we = tbl.req && tbl.we;
  assign ram_addr = tbl.req ? tbl.index[CORR_AW-1:0] : {prep.cell_y, prep.cell_x};
  assign ram_wdata = {tbl.wdata[ROW_LSB+:CELL_W], tbl.wdata[CELL_W-1:0]};

  thy_ram_sp #(
      .WIDTH(CORR_W),
      .DEPTH(CORR_CELLS)
  ) u_table (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Return a table read two cycles after its request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_read_q <= 1'b0;
      tbl.rdata <= '0;
    end else begin
      table_read_q <= tbl.req && !tbl.we;
      tbl.rdata <= '0;
      if (table_read_q) begin
        tbl.rdata[CELL_W-1:0] <= ram_rdata[CELL_W-1:0];
        tbl.rdata[ROW_LSB+:CELL_W] <= ram_rdata[CELL_W+:CELL_W];
      end
    end
  end

  // Hold the event fields while the table is read
  logic                fetch_valid;
  logic [  ESUM_W-1:0] fetch_energy;
  logic [SATCNT_W-1:0] fetch_sat_count;
  logic [ KCODE_W-1:0] fetch_kcode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
    end else begin
      fetch_valid <= prep.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (prep.valid) begin
      fetch_energy <= prep.energy;
      fetch_sat_count <= prep.sat_count;
      fetch_kcode <= prep.kcode;
    end
  end

  // Clamp the grid point and place the window on one axis
  function automatic logic [GRID_W-1:0] window_origin(input logic [CELL_W-1:0] stored);
    logic [CELL_W-1:0] point;
    point = (stored >= CELL_W'(GRID)) ? CELL_W'(GRID - 1) : stored;
    if (point < CELL_W'(WIN_HALF)) begin
      return '0;
    end
    if (point > CELL_W'(GRID - WIN + WIN_HALF)) begin
      return GRID_W'(GRID - WIN);
    end
    return GRID_W'(point - CELL_W'(WIN_HALF));
  endfunction

  // Hold the prepared event until launch
  logic                slot_valid;
  logic [  GRID_W-1:0] slot_origin_x;
  logic [  GRID_W-1:0] slot_origin_y;
  logic [  ESUM_W-1:0] slot_energy;
  logic [SATCNT_W-1:0] slot_sat_count;
  logic [ KCODE_W-1:0] slot_kcode;
  logic                engine_idle;
  logic                final_decision;
  logic                start;

  assign final_decision = decision.valid && !decision.recenter;
  assign start = slot_valid && (engine_idle || final_decision) && launch.credit_avail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
    end else if (fetch_valid) begin
      slot_valid <= 1'b1;
    end else if (start) begin
      slot_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      slot_origin_x <= window_origin(ram_rdata[CELL_W-1:0]);
      slot_origin_y <= window_origin(ram_rdata[CELL_W+:CELL_W]);
      slot_energy <= fetch_energy;
      slot_sat_count <= fetch_sat_count;
      slot_kcode <= fetch_kcode;
    end
  end

  // Mark the engine busy from launch to the final decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_idle <= 1'b1;
    end else if (start) begin
      engine_idle <= 1'b0;
    end else if (final_decision) begin
      engine_idle <= 1'b1;
    end
  end

  // Send the launch strobe and descriptor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch.valid <= 1'b0;
    end else begin
      launch.valid <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      launch.energy <= slot_energy;
      launch.sat_count <= slot_sat_count;
    end
  end

  // Issue the addresses
  thy_coarse_sched u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_x    (slot_origin_x),
      .start_y    (slot_origin_y),
      .start_kcode(slot_kcode),
      .recenter   (decision.valid && decision.recenter),
      .recenter_x (decision.origin_x),
      .recenter_y (decision.origin_y),
      .addr       (addr)
  );

endmodule
