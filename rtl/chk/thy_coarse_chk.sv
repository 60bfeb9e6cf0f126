// Coarse unit checker

module thy_coarse_chk
  import thy_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  prep_valid,
    input logic                  launch_valid,
    input logic                  credit_avail,
    input logic                  addr_valid,
    input thy_tag_t              addr_tag,
    input logic                  decision_valid,
    input logic                  decision_recenter,
    input logic     [GRID_W-1:0] decision_origin_x,
    input logic     [GRID_W-1:0] decision_origin_y,
    input logic                  table_req
);

  localparam int unsigned COUNT_W = $clog2(PASS_LEN + 2);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic final_decision;
  logic recenter_decision;

  assign final_decision = decision_valid && !decision_recenter;
  assign recenter_decision = decision_valid && decision_recenter;

  // Track the engine and the prepared event
  logic               busy;
  logic               repass_seen;
  logic [        1:0] prep_age;
  logic               prepared;
  logic [COUNT_W-1:0] pass_count;
  logic [ GRID_W-1:0] first_x;
  logic [ GRID_W-1:0] first_y;
  logic [KCODE_W-1:0] event_kcode;
  logic               engine_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      repass_seen <= 1'b0;
      prep_age <= '0;
      prepared <= 1'b0;
      pass_count <= '0;
    end else begin
      if (launch_valid) begin
        busy <= 1'b1;
        repass_seen <= 1'b0;
      end else if (final_decision) begin
        busy <= 1'b0;
      end
      if (addr_valid && addr_tag.first_pass && addr_tag.pass) begin
        repass_seen <= 1'b1;
      end
      prep_age <= {prep_age[0], prep_valid};
      if (prep_age[1]) begin
        prepared <= 1'b1;
      end else if (launch_valid) begin
        prepared <= 1'b0;
      end
      if (addr_valid) begin
        pass_count <= addr_tag.first_pass ? COUNT_W'(1) : pass_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (addr_valid && addr_tag.first_event) begin
      first_x <= addr_tag.origin_x;
      first_y <= addr_tag.origin_y;
      event_kcode <= addr_tag.kcode;
    end
  end

  assign engine_free = (!busy && !launch_valid) || final_decision;

  // Measure the pass and the windows
  function automatic int unsigned overlap(input logic [GRID_W-1:0] a, input logic [GRID_W-1:0] b);
    int shift;
    shift = int'(a) - int'(b);
    if (shift < 0) begin
      shift = -shift;
    end
    return (shift >= int'(WIN)) ? 0 : WIN - shift;
  endfunction

  int unsigned pass_length;
  int unsigned repass_length;
  int unsigned expected_index;
  logic        inside_window;
  logic        inside_first;

  assign pass_length = (addr_tag.first_pass ? 0 : int'(pass_count)) + 1;
  assign repass_length = (WIN * WIN - overlap(
      addr_tag.origin_x, first_x
  ) * overlap(
      addr_tag.origin_y, first_y
  )) * DOI_BINS;
  assign expected_index = (int'(addr_tag.gy) * GRID + int'(addr_tag.gx)) * DOI_BINS +
      int'(addr_tag.doi);
  assign inside_window = (addr_tag.gx >= addr_tag.origin_x) &&
      (int'(addr_tag.gx) < int'(addr_tag.origin_x) + WIN) && (addr_tag.gy >= addr_tag.origin_y) &&
      (int'(addr_tag.gy) < int'(addr_tag.origin_y) + WIN);
  assign inside_first = (addr_tag.gx >= first_x) && (int'(addr_tag.gx) < int'(first_x) + WIN) &&
      (addr_tag.gy >= first_y) && (int'(addr_tag.gy) < int'(first_y) + WIN);

  // Address stream
  a_no_gap :
  assert property (addr_valid && !addr_tag.last_pass |=> addr_valid)
  else $error("gap inside a pass");

  a_index_rises :
  assert property (addr_valid && !addr_tag.last_pass |=> addr_tag.index > $past(addr_tag.index))
  else $error("pattern index not increasing within a pass");

  a_pass_start :
  assert property (addr_valid |-> addr_tag.first_pass == !$past(addr_valid && !addr_tag.last_pass))
  else $error("first-of-pass tag misplaced");

  a_pass_len :
  assert property (addr_valid && addr_tag.last_pass && !addr_tag.pass |-> pass_length == PASS_LEN)
  else $error("first pass is %0d addresses", pass_length);

  a_repass_len :
  assert property (addr_valid && addr_tag.last_pass && addr_tag.pass |-> pass_length == repass_length)
  else $error("re-centered pass is %0d addresses, expected %0d", pass_length, repass_length);

  a_index_matches :
  assert property (addr_valid |-> int'(addr_tag.index) == expected_index &&
      int'(addr_tag.doi) < DOI_BINS)
  else $error("index %0d does not match its grid point", addr_tag.index);

  a_in_window :
  assert property (addr_valid |-> inside_window)
  else $error("address outside its window");

  a_repass_new_points :
  assert property (addr_valid && addr_tag.pass |-> !inside_first)
  else $error("re-centered pass revisits the first window");

  a_kcode_held :
  assert property (addr_valid && !addr_tag.first_event |-> addr_tag.kcode == event_kcode)
  else $error("k code changed within an event");

  // Launch
  a_launch_credit :
  assert property (launch_valid |-> $past(credit_avail))
  else $error("launch without a credit");

  a_launch_idle :
  assert property (launch_valid |-> !busy)
  else $error("launch while the engine is busy");

  a_launch_prepared :
  assert property (launch_valid |-> prepared)
  else $error("launch without a prepared event");

  a_launch_first_address :
  assert property (launch_valid == (addr_valid && addr_tag.first_event))
  else $error("launch and first address out of step");

  a_first_event_pass0 :
  assert property (addr_valid && addr_tag.first_event |-> addr_tag.first_pass && !addr_tag.pass)
  else $error("first-of-event tag outside the start of the first pass");

  a_launch_latency :
  assert property (prep_valid ##2 (engine_free && credit_avail) |=> launch_valid)
  else $error("idle engine did not launch three cycles after prep");

  a_launch_ready :
  assert property (prepared && engine_free && credit_avail |=> launch_valid)
  else $error("prepared event not launched on a free engine with a credit");

  // Re-centered pass
  a_repass_cause :
  assert property (addr_valid && addr_tag.first_pass && addr_tag.pass |-> $past(
      recenter_decision
  ) && addr_tag.origin_x == $past(
      decision_origin_x
  ) && addr_tag.origin_y == $past(
      decision_origin_y
  ))
  else $error("re-centered pass without a recenter decision");

  a_repass_once :
  assert property (addr_valid && addr_tag.first_pass && addr_tag.pass |-> !repass_seen)
  else $error("second re-centered pass in one event");

  // Inputs from norm, knn and the bus
  a_prep_after_launch :
  assert property (prep_valid |-> !prepared && prep_age == '0)
  else $error("prep while the prepared slot is still full");

  a_recenter_moves :
  assert property (recenter_decision |->
      decision_origin_x != first_x || decision_origin_y != first_y)
  else $error("recenter decision that keeps the window");

  a_recenter_pass0 :
  assert property (recenter_decision |-> busy && !repass_seen)
  else $error("recenter decision outside a first pass");

  a_decision_idle_bus :
  assert property (decision_valid |-> !addr_valid)
  else $error("decision while addresses are still issued");

  a_table_drained :
  assert property (table_req |-> !busy && !prep_valid && !prepared)
  else $error("table bus access while the engine is not drained");

endmodule

bind thy_coarse thy_coarse_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .prep_valid       (prep.valid),
    .launch_valid     (launch.valid),
    .credit_avail     (launch.credit_avail),
    .addr_valid       (addr.valid),
    .addr_tag         (addr.tag),
    .decision_valid   (decision.valid),
    .decision_recenter(decision.recenter),
    .decision_origin_x(decision.origin_x),
    .decision_origin_y(decision.origin_y),
    .table_req        (tbl.req)
);
