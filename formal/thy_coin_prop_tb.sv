// Random run of the coincidence property wrappers

module thy_coin_prop_tb;
  import thy_coin_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned REPORT = 50000;
  localparam int unsigned VALUE_W = 6;
  localparam int unsigned DELAY_VALUE_W = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Draw a bit that is set with the given percentage
  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Draw a vector with each bit set at the given percentage
  function automatic logic [7:0] chances(input int unsigned percent);
    logic [7:0] bits;
    for (int i = 0; i < 8; i++) begin
      bits[i] = chance(percent);
    end
    return bits;
  endfunction

  // Node stimulus
  logic [        1:0] node_load;
  logic [        3:0] node_raise;
  logic [        3:0] node_dip;
  logic [        3:0] node_step;
  logic [ SLOT_W-1:0] node_slot;
  logic               node_mark;
  logic               node_drain;
  logic [VALUE_W-1:0] node_start;

  thy_coin_merge_node_prop u_node (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (node_load),
      .raise    (node_raise),
      .dip      (node_dip),
      .step     (node_step),
      .slot_pick(node_slot),
      .mark     (node_mark),
      .drain    (node_drain),
      .start    (node_start)
  );

  // Tree stimulus
  logic     [N_STREAMS-1:0] tree_load;
  logic     [N_STREAMS-1:0] tree_raise;
  logic     [N_STREAMS-1:0] tree_dip;
  logic     [N_STREAMS-1:0] tree_step;
  logic                     tree_prompt_ready;
  logic                     tree_delay_ready;
  payload_t                 tree_payload;
  logic     [  VALUE_W-1:0] tree_start;

  thy_coin_merge_prop u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (tree_load),
      .raise       (tree_raise),
      .dip         (tree_dip),
      .step        (tree_step),
      .prompt_ready(tree_prompt_ready),
      .delay_ready (tree_delay_ready),
      .payload_data(tree_payload),
      .start       (tree_start)
  );

  // Delayed unit stimulus, one instance per WINDOW of the proofs, each with the largest DELAY
  // that the joint rules accept at this OPENER_DEPTH
  logic                         delay_load;
  logic                         delay_step;
  logic                         delay_raise;
  logic                         delay_dip;
  logic                         delay_open;
  logic                         delay_prompt_ready;
  logic     [     STREAM_W-1:0] delay_stream;
  payload_t                     delay_payload;
  logic                         delay_accept;
  logic                         delay_record_ready;
  logic     [DELAY_VALUE_W-1:0] delay_start;

  for (genvar window = 0; window < 4; window++) begin : g_delay
    if (window != 2) begin : g_config
      thy_coin_delay_prop #(
          .VALUE_W(DELAY_VALUE_W),
          .WINDOW (window),
          .DELAY  ((OPENER_DEPTH - 1) * (window + 1) - window - 1)
      ) u_delay (
          .clk         (clk),
          .rst_n       (rst_n),
          .load        (delay_load),
          .step        (delay_step),
          .raise       (delay_raise),
          .dip         (delay_dip),
          .open        (delay_open),
          .prompt_ready(delay_prompt_ready),
          .stream_pick (delay_stream),
          .payload_pick(delay_payload),
          .accept_pick (delay_accept),
          .record_ready(delay_record_ready),
          .start       (delay_start)
      );
    end
  end

  // Store stimulus
  logic                     store_write;
  logic     [ STREAM_W-1:0] store_stream;
  logic     [   TIME_W-1:0] store_time;
  payload_t                 store_payload;
  logic                     store_reload;
  logic     [   TIME_W-1:0] store_floor;
  logic     [N_STREAMS-1:0] store_pop;
  logic                     store_read;
  logic     [ STREAM_W-1:0] store_read_stream;

  thy_coin_store_prop u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_request(store_write),
      .write_stream (store_stream),
      .write_time   (store_time),
      .write_payload(store_payload),
      .reload       (store_reload),
      .floor_time   (store_floor),
      .pop_request  (store_pop),
      .read_request (store_read),
      .read_stream  (store_read_stream)
  );

  // Draw new inputs away from the clock edge
  always @(negedge clk) begin
    node_load <= 2'(chances(60));
    node_raise <= 4'(chances(30));
    node_dip <= 4'(chances(20));
    node_step <= 4'(chances(25));
    node_slot <= SLOT_W'($urandom);
    node_mark <= chance(5);
    node_drain <= chance(55);
    node_start <= VALUE_W'($urandom);

    tree_load <= N_STREAMS'(chances(50));
    tree_raise <= N_STREAMS'(chances(30));
    tree_dip <= N_STREAMS'(chances(20));
    tree_step <= N_STREAMS'(chances(20));
    tree_prompt_ready <= chance(70);
    tree_delay_ready <= chance(70);
    tree_payload <= payload_t'({$urandom, $urandom});
    tree_start <= VALUE_W'($urandom);

    delay_load <= chance(60);
    delay_step <= chance(50);
    delay_raise <= chance(30);
    delay_dip <= chance(20);
    delay_open <= chance(80);
    delay_prompt_ready <= chance(80);
    delay_stream <= STREAM_W'($urandom);
    delay_payload <= payload_t'({$urandom, $urandom});
    delay_accept <= chance(60);
    delay_record_ready <= chance(60);
    delay_start <= DELAY_VALUE_W'($urandom);

    store_write <= chance(45);
    store_stream <= STREAM_W'($urandom);
    store_time <= {$urandom, $urandom};
    store_payload <= payload_t'({$urandom, $urandom});
    store_reload <= chance(2);
    store_floor <= {$urandom, $urandom};
    store_pop <= N_STREAMS'(chances(50));
    store_read <= chance(60);
    store_read_stream <= STREAM_W'($urandom);

    // Reset now and then, so each run marks a new key and starts from a new time
    rst_n <= ($time > 40) && ($urandom % 3000 != 0);
  end

  // Run and report
  initial begin
    $display("thy_coin_prop_tb: %0d cycles", CYCLES);
    for (int cycle = 1; cycle <= CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % REPORT == 0) begin
        $display("thy_coin_prop_tb: cycle %0d", cycle);
      end
    end
    $display("thy_coin_prop_tb: PASS");
    $finish;
  end

endmodule
