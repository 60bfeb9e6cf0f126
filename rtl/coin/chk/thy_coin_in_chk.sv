// Coincidence input checker

module thy_coin_in_chk
  import thy_coin_pkg::*;
#(
    localparam int unsigned FILL_PORT_W = $clog2(PORT_DEPTH + 1)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic     [N_STREAMS-1:0]                  s_axis_tvalid,
    input logic     [N_STREAMS-1:0]                  s_axis_tready,
    input logic                                      enable,
    input logic     [N_STREAMS-1:0][FILL_PORT_W-1:0] fill,
    input logic     [N_STREAMS-1:0]                  take,
    input logic     [N_STREAMS-1:0]                  enter,
    input logic     [N_STREAMS-1:0]                  drop_buffer,
    input logic     [N_STREAMS-1:0]                  drop_disabled,
    input logic     [N_STREAMS-1:0]                  grant,
    input logic                                      verdict_valid,
    input verdict_e                                  verdict,
    input logic     [ STREAM_W-1:0]                  verdict_stream,
    input logic                                      store_valid,
    input logic     [ STREAM_W-1:0]                  store_stream,
    input logic     [N_STREAMS-1:0]                  store_full,
    input logic                                      in_busy
);

  localparam int unsigned CYCLE_W = 32;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Follow reset for the ready check
  logic running_q;

  always_ff @(posedge clk) begin
    running_q <= rst_n;
  end

  // Derive buffer state and the round-robin grant
  logic [N_STREAMS-1:0] held;
  logic [N_STREAMS-1:0] full_port;
  logic [N_STREAMS-1:0] fill_over;
  logic [N_STREAMS-1:0] expected_grant;
  logic [ STREAM_W-1:0] last_grant_q;
  logic                 grant_seen_q;

  always_comb begin
    for (int s = 0; s < int'(N_STREAMS); s++) begin
      held[s] = (fill[s] != '0);
      full_port[s] = (fill[s] == FILL_PORT_W'(PORT_DEPTH));
      fill_over[s] = (fill[s] > FILL_PORT_W'(PORT_DEPTH));
    end
  end

  always_comb begin
    int start;
    expected_grant = '0;
    start = grant_seen_q ? (int'(last_grant_q) + 1) % int'(N_STREAMS) : 0;
    for (int offset = int'(N_STREAMS) - 1; offset >= 0; offset--) begin
      if (held[(start+offset)%int'(N_STREAMS)]) begin
        expected_grant = '0;
        expected_grant[(start+offset)%int'(N_STREAMS)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_seen_q <= 1'b0;
      last_grant_q <= '0;
    end else begin
      for (int s = 0; s < int'(N_STREAMS); s++) begin
        if (grant[s]) begin
          grant_seen_q <= 1'b1;
          last_grant_q <= STREAM_W'(s);
        end
      end
    end
  end

  // Mirror the take cycle of every buffered single down the pipeline
  logic [  CYCLE_W-1:0]                               cycle_q;
  logic [N_STREAMS-1:0][ PORT_DEPTH-1:0][CYCLE_W-1:0] taken_at_q;
  logic [N_STREAMS-1:0][FILL_PORT_W-1:0]              mirror_fill_q;
  logic                                               granted_valid_q;
  logic [  CYCLE_W-1:0]                               granted_at_q;
  logic [ STREAM_W-1:0]                               granted_stream_q;
  logic                                               picked_valid_q;
  logic [  CYCLE_W-1:0]                               picked_at_q;
  logic [ STREAM_W-1:0]                               picked_stream_q;

  int                                                 kept             [N_STREAMS];

  always_comb begin
    for (int s = 0; s < int'(N_STREAMS); s++) begin
      kept[s] = int'(mirror_fill_q[s]) - int'(grant[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
      mirror_fill_q <= '0;
      granted_valid_q <= 1'b0;
      picked_valid_q <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      granted_valid_q <= |grant;
      picked_valid_q <= granted_valid_q;
      picked_at_q <= granted_at_q;
      picked_stream_q <= granted_stream_q;
      for (int s = 0; s < int'(N_STREAMS); s++) begin
        if (grant[s]) begin
          granted_at_q <= taken_at_q[s][0];
          granted_stream_q <= STREAM_W'(s);
          for (int entry = 0; entry + 1 < int'(PORT_DEPTH); entry++) begin
            taken_at_q[s][entry] <= taken_at_q[s][entry+1];
          end
        end
        if (enter[s] && kept[s] >= 0 && kept[s] < int'(PORT_DEPTH)) begin
          taken_at_q[s][kept[s]] <= cycle_q;
        end
        mirror_fill_q[s] <= FILL_PORT_W'(kept[s] + int'(enter[s]));
      end
    end
  end

  // Ports
  a_ready_reset :
  assert property (!running_q |-> s_axis_tready == '0)
  else $error("port ready in the first cycle after reset");

  a_ready_always :
  assert property (running_q |-> s_axis_tready == '1)
  else $error("port not ready out of reset");

  a_take :
  assert property (take == (s_axis_tvalid & s_axis_tready))
  else $error("take strobes differ from the handshakes");

  a_drop_disabled :
  assert property (drop_disabled == (take & ~{N_STREAMS{enable}}))
  else $error("disabled drop strobes wrong");

  a_drop_buffer :
  assert property (drop_buffer == (take & {N_STREAMS{enable}} & full_port))
  else $error("buffer drop strobes wrong");

  a_enter :
  assert property (enter == (take & {N_STREAMS{enable}} & ~full_port))
  else $error("buffer entries differ from the takes kept");

  // Buffers
  a_fill_max :
  assert property (fill_over == '0)
  else $error("port buffer holds more than %0d singles", PORT_DEPTH);

  a_fill_mirror :
  assert property (fill == mirror_fill_q)
  else $error("port buffer fill differs from the takes and grants");

  // Arbiter
  a_grant_onehot :
  assert property ($onehot0(grant))
  else $error("more than one grant in a cycle");

  a_grant_held :
  assert property ((grant & ~held) == '0)
  else $error("grant of an empty port buffer");

  a_grant_order :
  assert property (grant == expected_grant)
  else $error("grant %b, round-robin order gives %b", grant, expected_grant);

  // Checks and store
  a_verdict_pipeline :
  assert property (verdict_valid == picked_valid_q)
  else $error("verdict out of step with the grants");

  a_verdict_stream :
  assert property (verdict_valid |-> verdict_stream == picked_stream_q)
  else $error("verdict for stream %0d, granted %0d", verdict_stream, picked_stream_q);

  a_wait :
  assert property (verdict_valid |-> (cycle_q - picked_at_q) <= CYCLE_W'(P_WAIT))
  else
    $error(
        "single of stream %0d checked %0d cycles after its take",
        verdict_stream,
        cycle_q - picked_at_q
    );

  a_store_stored :
  assert property (store_valid == (verdict_valid && (verdict == VERDICT_STORED)))
  else $error("store write without a stored verdict");

  a_store_stream :
  assert property (store_valid |-> store_stream == verdict_stream)
  else $error("store write for another stream than the verdict");

  a_store_room :
  assert property (store_valid |-> !store_full[store_stream])
  else $error("store write into the full region of stream %0d", store_stream);

  a_region_full :
  assert property (verdict_valid && (verdict == VERDICT_REGION) |-> store_full[verdict_stream])
  else $error("region drop while the region has room");

  a_busy :
  assert property ((held != '0) || verdict_valid |-> in_busy)
  else $error("input unit holds a single but is not busy");

endmodule

bind thy_coin_in thy_coin_in_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .enable        (cfg.enable),
    .fill          (fill_q),
    .take          (take),
    .enter         (enter),
    .drop_buffer   (count.drop_buffer),
    .drop_disabled (count.drop_disabled),
    .grant         (grant),
    .verdict_valid (count.verdict_valid),
    .verdict       (count.verdict),
    .verdict_stream(count.verdict_stream),
    .store_valid   (store.valid),
    .store_stream  (store.single.stream),
    .store_full    (store.full),
    .in_busy       (count.in_busy)
);
