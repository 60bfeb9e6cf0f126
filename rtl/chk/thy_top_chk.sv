// Top-level latency checker

module thy_top_chk
  import thy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic launch_valid,
    input logic addr_valid,
    input logic decision_valid,
    input logic decision_recenter,
    input logic result_valid,
    input logic result_recentered
);

  localparam int unsigned TRACK = 4;
  localparam int unsigned PTR_W = $clog2(TRACK);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Cycle count
  logic [31:0] cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 32'd1;
    end
  end

  // Launch cycles waiting for their record write
  logic [TRACK-1:0][31:0] launch_cycle;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W:0] waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      waiting   <= '0;
    end else begin
      if (launch_valid) begin
        launch_cycle[write_ptr] <= cycle;
        write_ptr <= write_ptr + 1'b1;
      end
      if (result_valid) begin
        read_ptr <= read_ptr + 1'b1;
      end
      waiting <= waiting + (PTR_W + 1)'(launch_valid) - (PTR_W + 1)'(result_valid);
    end
  end

  // Count the addresses of a re-centered pass
  logic repass;
  logic [31:0] repass_count;
  logic [31:0] repass_length;
  logic repass_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repass        <= 1'b0;
      repass_count  <= '0;
      repass_length <= '0;
      repass_seen   <= 1'b0;
    end else begin
      if (decision_valid && decision_recenter) begin
        repass       <= 1'b1;
        repass_count <= '0;
      end else if (decision_valid) begin
        repass        <= 1'b0;
        repass_seen   <= repass;
        repass_length <= repass ? repass_count : '0;
      end else if (repass && addr_valid) begin
        repass_count <= repass_count + 32'd1;
      end
    end
  end

  // Launch to output FIFO write
  logic [31:0] expected_delay;

  assign expected_delay = LAUNCH_TO_WRITE + (repass_seen ? SCHED_G + repass_length : 32'd0);

  a_write_has_launch :
  assert property (result_valid |-> waiting != '0)
  else $error("record written with no launch outstanding");

  a_write_delay :
  assert property (result_valid |-> cycle - launch_cycle[read_ptr] == expected_delay)
  else
    $error(
        "launch to write took %0d cycles, expected %0d",
        cycle - launch_cycle[read_ptr],
        expected_delay
    );

  a_recentered_flag :
  assert property (result_valid |-> result_recentered == repass_seen)
  else $error("record re-centered flag disagrees with the decisions");

  a_repass_length :
  assert property (decision_valid && !decision_recenter && repass |->
                   repass_count != '0 && repass_count <= REPASS_MAX)
  else $error("re-centered pass of %0d addresses", repass_count);

  a_track_depth :
  assert property (32'(waiting) < TRACK)
  else $error("more launches outstanding than tracked");

endmodule

bind thy_top thy_top_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .launch_valid     (launch.valid),
    .addr_valid       (addr.valid),
    .decision_valid   (decision.valid),
    .decision_recenter(decision.recenter),
    .result_valid     (result.valid),
    .result_recentered(result.recentered)
);
