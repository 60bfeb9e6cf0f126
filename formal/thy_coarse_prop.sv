// Address schedule and engine release proof

module thy_coarse_prop
  import thy_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                prep_request,
    input logic [  CELL_W-1:0] cell_x,
    input logic [  CELL_W-1:0] cell_y,
    input logic [  ESUM_W-1:0] prep_energy,
    input logic [SATCNT_W-1:0] prep_sat_count,
    input logic [ KCODE_W-1:0] prep_kcode,
    input logic                credit_avail,
    input logic                recenter_request,
    input logic [  GRID_W-1:0] pick_x,
    input logic [  GRID_W-1:0] pick_y
);

  localparam int unsigned G = SCHED_G;
  localparam int unsigned COORD_W = GRID_W + 2;
  localparam int unsigned DUE_W = $clog2(PASS_LEN + 1);
  localparam int unsigned AGE_W = $clog2(PASS_LEN + 2 * G + REPASS_MAX + 2);
  localparam int unsigned QUIET_W = $clog2(G + 3);
  localparam logic [AGE_W-1:0] AGE_MAX = AGE_W'(PASS_LEN + 2 * G + REPASS_MAX);

  typedef logic signed [COORD_W-1:0] coord_t;

  thy_prep_if prep ();
  thy_launch_if launch ();
  thy_addr_if addr ();
  thy_decision_if decision ();
  thy_table_if tbl ();

  thy_coarse u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .prep    (prep),
      .launch  (launch),
      .addr    (addr),
      .decision(decision),
      .tbl     (tbl)
  );

  // Keep the table bus quiet
  assign tbl.req = 1'b0;
  assign tbl.we = 1'b0;
  assign tbl.index = '0;
  assign tbl.wdata = '0;

  assign launch.credit_avail = credit_avail;

  // Hand over one prepared event at a time
  logic prep_pending;

  assign prep.valid = prep_request && !prep_pending;
  assign prep.cell_x = cell_x;
  assign prep.cell_y = cell_y;
  assign prep.energy = prep_energy;
  assign prep.sat_count = prep_sat_count;
  assign prep.kcode = prep_kcode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_pending <= 1'b0;
    end else if (prep.valid) begin
      prep_pending <= 1'b1;
    end else if (launch.valid) begin
      prep_pending <= 1'b0;
    end
  end

  // Predict the window from the table word the engine reads
  function automatic logic [GRID_W-1:0] origin_of(input logic [CELL_W-1:0] stored);
    int point;
    int origin;
    point  = (int'(stored) >= GRID) ? GRID - 1 : int'(stored);
    origin = point - int'(WIN_HALF);
    if (origin < 0) begin
      origin = 0;
    end
    if (origin > GRID - WIN) begin
      origin = GRID - WIN;
    end
    return GRID_W'(origin);
  endfunction

  logic [ GRID_W-1:0] table_x;
  logic [ GRID_W-1:0] table_y;
  logic [KCODE_W-1:0] prep_kcode_q;

  always_ff @(posedge clk) begin
    if (u_dut.fetch_valid) begin
      table_x <= origin_of(u_dut.ram_rdata[CELL_W-1:0]);
      table_y <= origin_of(u_dut.ram_rdata[2*CELL_W-1:CELL_W]);
    end
    if (prep.valid) begin
      prep_kcode_q <= prep_kcode;
    end
  end

  // Answer every pass exactly G cycles after its last address
  logic [G-1:0] end_delay;
  logic [G-1:0] end_pass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_delay <= '0;
    end else begin
      end_delay <= {end_delay[G-2:0], addr.valid && addr.tag.last_pass};
    end
    end_pass <= {end_pass[G-2:0], addr.tag.pass};
  end

  // Follow the event from its first address
  logic [ GRID_W-1:0] first_x;
  logic [ GRID_W-1:0] first_y;
  logic [ GRID_W-1:0] window_x;
  logic [ GRID_W-1:0] window_y;
  logic [KCODE_W-1:0] event_kcode;

  // Move at most half a window on each axis and stay on the grid
  function automatic logic reachable(input logic [GRID_W-1:0] old_origin,
                                     input logic [GRID_W-1:0] new_origin);
    return (int'(new_origin) + int'(WIN_HALF) >= int'(old_origin)) &&
        (int'(new_origin) <= int'(old_origin) + int'(WIN_HALF)) &&
        (int'(new_origin) <= GRID - WIN);
  endfunction

  function automatic int unsigned overlap(input logic [GRID_W-1:0] a, input logic [GRID_W-1:0] b);
    int shift;
    shift = int'(a) - int'(b);
    if (shift < 0) begin
      shift = -shift;
    end
    return (shift >= int'(WIN)) ? 0 : WIN - shift;
  endfunction

  logic recenter_ok;

  assign recenter_ok = recenter_request && !end_pass[G-1] && reachable(
      first_x, pick_x
  ) && reachable(
      first_y, pick_y
  ) && (pick_x != first_x || pick_y != first_y);

  assign decision.valid = end_delay[G-1];
  assign decision.recenter = end_delay[G-1] && recenter_ok;
  assign decision.origin_x = pick_x;
  assign decision.origin_y = pick_y;
  assign decision.nearest = '0;

  logic final_decision;
  logic repass_start;
  logic in_second;
  logic second_q;
  logic [DUE_W-1:0] repass_len;
  logic [DUE_W-1:0] due;
  logic [DUE_W-1:0] remaining;

  assign final_decision = decision.valid && !decision.recenter;
  assign in_second = repass_start || (second_q && !launch.valid);

  // Count the addresses owed in the current pass
  always_comb begin
    if (launch.valid) begin
      due = DUE_W'(PASS_LEN);
    end else if (repass_start) begin
      due = repass_len;
    end else begin
      due = remaining;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
      repass_start <= 1'b0;
      second_q <= 1'b0;
    end else begin
      second_q <= in_second;
      remaining <= (due != '0) ? due - 1'b1 : '0;
      repass_start <= decision.valid && decision.recenter;
    end
  end

  always_ff @(posedge clk) begin
    if (decision.valid && decision.recenter) begin
      repass_len <= DUE_W'((WIN * WIN - overlap(
          pick_x, first_x
      ) * overlap(
          pick_y, first_y
      )) * DOI_BINS);
      window_x <= pick_x;
      window_y <= pick_y;
    end else if (launch.valid) begin
      window_x <= table_x;
      window_y <= table_y;
    end
    if (launch.valid) begin
      first_x <= table_x;
      first_y <= table_y;
      event_kcode <= prep_kcode_q;
    end
  end

  // Check each address against its window
  logic [GRID_W-1:0] origin_x;
  logic [GRID_W-1:0] origin_y;
  logic              address_ok;
  logic              window_ok;
  logic              new_point;
  logic              tag_ok;
  logic              rising;
  logic [ IDX_W-1:0] last_index;

  assign origin_x = launch.valid ? table_x : window_x;
  assign origin_y = launch.valid ? table_y : window_y;

  assign address_ok = int'(addr.tag.index) ==
      (int'(addr.tag.gy) * GRID + int'(addr.tag.gx)) * DOI_BINS + int'(addr.tag.doi) &&
      int'(addr.tag.doi) < DOI_BINS;
  assign window_ok = addr.tag.origin_x == origin_x && addr.tag.origin_y == origin_y &&
      addr.tag.gx >= origin_x && int'(addr.tag.gx) < int'(origin_x) + WIN &&
      addr.tag.gy >= origin_y && int'(addr.tag.gy) < int'(origin_y) + WIN;
  assign new_point = !(addr.tag.gx >= first_x && int'(addr.tag.gx) < int'(first_x) + WIN &&
      addr.tag.gy >= first_y && int'(addr.tag.gy) < int'(first_y) + WIN);
  assign tag_ok = addr.tag.first_event == launch.valid &&
      addr.tag.first_pass == (launch.valid || repass_start) && addr.tag.pass == in_second &&
      addr.tag.last_pass == (due == DUE_W'(1)) &&
      addr.tag.kcode == (launch.valid ? prep_kcode_q : event_kcode);
  assign rising = addr.tag.first_pass || addr.tag.index > last_index;

  always_ff @(posedge clk) begin
    if (addr.valid) begin
      last_index <= addr.tag.index;
    end
  end

  // Time the engine from launch to release
  logic               event_busy;
  logic [  AGE_W-1:0] busy_age;
  logic [QUIET_W-1:0] quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_busy <= 1'b0;
      busy_age <= '0;
      quiet <= '0;
    end else begin
      if (launch.valid) begin
        event_busy <= 1'b1;
      end else if (final_decision) begin
        event_busy <= 1'b0;
      end
      busy_age <= launch.valid ? AGE_W'(1) : (event_busy && busy_age != '1) ? busy_age + 1'b1 : '0;
      quiet <= addr.valid ? QUIET_W'(1) : (quiet != '1) ? quiet + 1'b1 : quiet;
    end
  end

  logic engine_idle;

  assign engine_idle = u_dut.engine_idle;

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

  // Address stream
  always_comb begin
    if (reset_seen && rst_n) begin
      p_stream : assert (addr.valid == (due != '0));
      p_tags : assert (!addr.valid || tag_ok);
      p_address : assert (!addr.valid || (address_ok && window_ok && rising));
      p_new_point : assert (!(addr.valid && in_second) || new_point);
    end
  end

  // Engine release
  always_comb begin
    if (reset_seen && rst_n) begin
      p_launch_free : assert (!launch.valid || !event_busy);
      p_idle : assert (engine_idle == !(event_busy || launch.valid));
      p_release : assert (engine_idle || addr.valid || quiet <= QUIET_W'(G));
      p_age : assert (busy_age <= AGE_MAX);
    end
  end

`else

  // Address stream
  a_stream :
  assert property (@(posedge clk) disable iff (!rst_n) addr.valid == (due != '0));

  a_tags :
  assert property (@(posedge clk) disable iff (!rst_n) addr.valid |-> tag_ok);

  a_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      addr.valid |-> address_ok && window_ok && rising);

  a_new_point :
  assert property (@(posedge clk) disable iff (!rst_n) addr.valid && in_second |-> new_point);

  // Engine release
  a_launch_free :
  assert property (@(posedge clk) disable iff (!rst_n) launch.valid |-> !event_busy);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_idle == !(event_busy || launch.valid));

  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      !engine_idle && !addr.valid |-> quiet <= QUIET_W'(G));

  a_age :
  assert property (@(posedge clk) disable iff (!rst_n) busy_age <= AGE_MAX);

  // Reach the interesting cases
  c_repass :
  cover property (@(posedge clk) disable iff (!rst_n) addr.valid && addr.tag.last_pass && in_second);

`endif

endmodule
