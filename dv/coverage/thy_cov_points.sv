// Test plan cover points

module thy_cov_points
  import thy_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            m_axis_tvalid,
    input logic                                            m_axis_tready,
    input logic                                            s_axis_tvalid,
    input logic                                            pwrite_ctrl,
    input logic        [                 31:0]             pwdata,
    input logic                                            load_request,
    input logic        [          LEVEL_W-1:0]             level,
    input logic        [$clog2(CREDITS+1)-1:0]             credits_used,
    input logic                                            new_disabled,
    input logic                                            new_load,
    input logic                                            load_abort,
    input logic                                            new_full,
    input logic                                            new_length,
    input logic                                            cont_length,
    input logic                                            old_cut,
    input logic                                            new_trunc,
    input logic                                            cont_trunc,
    input logic                                            orphan,
    input logic                                            cont_order,
    input logic        [     QUEUE_EVENTS-1:0]             slot_busy,
    input logic                                            sum_valid,
    input logic                                            sum_last,
    input logic        [           ESUM_W-1:0]             frame_sum,
    input logic        [   ENERGY_FIELD_W-1:0]             frame_energy,
    input logic        [   ENERGY_FIELD_W-1:0]             window_low,
    input logic        [   ENERGY_FIELD_W-1:0]             window_high,
    input logic                                            pass_end,
    input logic                                            end_pass,
    input logic                                            on_rim,
    input logic                                            moved,
    input logic signed [           GRID_W+1:0]             old_x,
    input logic signed [           GRID_W+1:0]             old_y,
    input logic signed [           GRID_W+1:0]             new_x,
    input logic signed [           GRID_W+1:0]             new_y,
    input logic signed [           GRID_W+1:0]             near_x,
    input logic signed [           GRID_W+1:0]             near_y,
    input logic                                            fetch_valid,
    input logic        [           CELL_W-1:0]             corr_x,
    input logic        [           CELL_W-1:0]             corr_y,
    input logic                                            addr_valid,
    input logic                                            addr_repass,
    input logic                                            result_valid,
    input logic        [          KCODE_W-1:0]             result_kcode,
    input logic                                            select_valid,
    input logic                                            select_restart,
    input logic        [           DIST_W-1:0]             select_distance,
    input logic        [            IDX_W-1:0]             select_index,
    input logic        [            K_MAX-1:0]             entry_valid,
    input logic        [            K_MAX-1:0][DIST_W-1:0] entry_distance,
    input logic        [            K_MAX-1:0][ IDX_W-1:0] entry_index,
    input logic                                            aw_take,
    input logic                                            ar_take,
    input logic                                            port_ready,
    input logic        [                  1:0]             burst_type,
    input logic        [                  2:0]             burst_size,
    input logic        [       AXI_ADDR_W-1:0]             burst_addr,
    input logic                                            page_cross,
    input logic                                            format_ok,
    input logic                                            in_table
);

  default clocking cb @(posedge clk);
  endclocking

  // Frame errors
  c_err_length :
  cover property (rst_n && (new_length || cont_length));
  c_err_trunc_by_first_beat :
  cover property (rst_n && old_cut);
  c_err_trunc_first_beat_last :
  cover property (rst_n && new_trunc);
  c_err_trunc_early_last :
  cover property (rst_n && cont_trunc);
  c_err_order_orphan :
  cover property (rst_n && orphan);
  c_err_order_wrong_channel :
  cover property (rst_n && cont_order);

  // Drops and queue full
  c_drop_disabled :
  cover property (rst_n && new_disabled);
  c_drop_load :
  cover property (rst_n && new_load);
  c_drop_load_abort :
  cover property (rst_n && load_abort);
  c_drop_full :
  cover property (rst_n && new_full);
  c_queue_full :
  cover property (rst_n && (&slot_busy));

  // Energy verdicts, judged in the cycle the sum completes
  logic judge;

  assign judge = rst_n && sum_valid && sum_last;

  c_reject_zero :
  cover property (judge && (frame_sum == '0));
  c_reject_low :
  cover property (judge && (frame_sum != '0) && (frame_energy < window_low));
  c_reject_high :
  cover property (judge && (frame_sum != '0) && (frame_energy > window_high));
  c_accept_at_low_edge :
  cover property (judge && (frame_sum != '0) && (frame_energy == window_low));
  c_accept_at_high_edge :
  cover property (judge && (frame_sum != '0) && (frame_energy == window_high));

  // Re-centering decisions
  logic first_decision;
  logic recenter;

  assign first_decision = rst_n && pass_end && !end_pass;
  assign recenter = first_decision && on_rim && moved;

  c_recenter_right :
  cover property (recenter && (new_x > old_x));
  c_recenter_left :
  cover property (recenter && (new_x < old_x));
  c_recenter_down :
  cover property (recenter && (new_y > old_y));
  c_recenter_up :
  cover property (recenter && (new_y < old_y));
  c_recenter_diagonal :
  cover property (recenter && (new_x != old_x) && (new_y != old_y));
  c_rim_cannot_move :
  cover property (first_decision && on_rim && !moved);
  c_sink_stall_in_repass :
  cover property (rst_n && addr_valid && addr_repass && !m_axis_tready);
  c_record_held_in_repass :
  cover property (rst_n && addr_valid && addr_repass && m_axis_tvalid && !m_axis_tready);

  // Window clamps at the grid edge
  localparam int unsigned POINT_HIGH = GRID - WIN + WIN_HALF;

  logic [CELL_W-1:0] stored_x;
  logic [CELL_W-1:0] stored_y;

  assign stored_x = (corr_x >= CELL_W'(GRID)) ? CELL_W'(GRID - 1) : corr_x;
  assign stored_y = (corr_y >= CELL_W'(GRID)) ? CELL_W'(GRID - 1) : corr_y;

  c_window_clamp_low :
  cover property (rst_n && fetch_valid &&
                  ((stored_x < CELL_W'(WIN_HALF)) || (stored_y < CELL_W'(WIN_HALF))));
  c_window_clamp_high :
  cover property (rst_n && fetch_valid &&
                  ((stored_x > CELL_W'(POINT_HIGH)) || (stored_y > CELL_W'(POINT_HIGH))));
  c_recenter_clamp_low :
  cover property (rst_n && pass_end && ((32'(near_x) < WIN_HALF) || (32'(near_y) < WIN_HALF)));
  c_recenter_clamp_high :
  cover property (rst_n && pass_end && ((32'(near_x) > POINT_HIGH) || (32'(near_y) > POINT_HIGH)));

  // Every k, one label each because Verilator merges the points of a generate loop
  logic k_result;

  assign k_result = rst_n && result_valid;

  c_k_1 :
  cover property (k_result && (result_kcode == 3'd0));
  c_k_2 :
  cover property (k_result && (result_kcode == 3'd1));
  c_k_4 :
  cover property (k_result && (result_kcode == 3'd2));
  c_k_8 :
  cover property (k_result && (result_kcode == 3'd3));
  c_k_16 :
  cover property (k_result && (result_kcode == 3'd4));

  // Exact distance ties against a kept entry
  logic [K_MAX-1:0] tie;
  logic [K_MAX-1:0] tie_lower_later;

  for (genvar slot = 0; slot < K_MAX; slot++) begin : g_tie
    assign tie[slot] = entry_valid[slot] && (entry_distance[slot] == select_distance);
    assign tie_lower_later[slot] = tie[slot] && (select_index < entry_index[slot]);
  end

  c_distance_tie :
  cover property (rst_n && select_valid && !select_restart && (|tie));
  c_distance_tie_lower_index_later :
  cover property (rst_n && select_valid && !select_restart && (|tie_lower_later));

  // Control and load
  c_load_req_in_flight :
  cover property (rst_n && pwrite_ctrl && pwdata[CTRL_LOAD_REQ] && !load_request &&
                  ((level != '0) || (credits_used != '0)));
  c_credits_exhausted :
  cover property (rst_n && (32'(credits_used) == CREDITS));

  // Refused bursts, classified in the decode cycle after the take
  logic decode_q;
  logic decode_write_q;
  logic refuse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_q <= 1'b0;
      decode_write_q <= 1'b0;
    end else begin
      decode_q <= aw_take || ar_take;
      decode_write_q <= aw_take;
    end
  end

  assign refuse = rst_n && decode_q && !(port_ready && format_ok && in_table);

  c_refuse_write :
  cover property (refuse && decode_write_q);
  c_refuse_read :
  cover property (refuse && !decode_write_q);
  c_refuse_not_ready :
  cover property (refuse && !port_ready);
  c_refuse_burst_type :
  cover property (refuse && (burst_type != 2'b01));
  c_refuse_size :
  cover property (refuse && (burst_size != 3'd3));
  c_refuse_misaligned :
  cover property (refuse && (burst_addr[2:0] != '0));
  c_refuse_page_cross :
  cover property (refuse && page_cross);
  c_refuse_outside_table :
  cover property (refuse && format_ok && !in_table);

  // Reset with traffic, judged on the last cycle before reset because the
  // initial reset starts from random flop values
  c_reset_with_events :
  cover property ((rst_n && ((level != '0) || (credits_used != '0))) ##1 !rst_n);
  c_reset_with_stream :
  cover property ((rst_n && s_axis_tvalid) ##1 !rst_n);

endmodule

bind thy_top thy_cov_points u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .s_axis_tvalid(s_axis_tvalid),
    .pwrite_ctrl(u_ctrl.ctrl_write),
    .pwdata(pwdata),
    .load_request(u_ctrl.load_request),
    .level(count.level),
    .credits_used(u_ctrl.credits_used),
    .new_disabled(u_ingest.u_frame.new_disabled),
    .new_load(u_ingest.u_frame.new_load),
    .load_abort(u_ingest.u_frame.abort),
    .new_full(u_ingest.u_frame.new_full),
    .new_length(u_ingest.u_frame.new_length),
    .cont_length(u_ingest.u_frame.cont_length),
    .old_cut(u_ingest.u_frame.old_cut),
    .new_trunc(u_ingest.u_frame.new_trunc),
    .cont_trunc(u_ingest.u_frame.cont_trunc),
    .orphan(u_ingest.u_frame.orphan),
    .cont_order(u_ingest.u_frame.cont_order),
    .slot_busy(u_ingest.u_frame.busy_q),
    .sum_valid(u_norm.u_energy.beat_valid),
    .sum_last(u_norm.u_energy.beat_last),
    .frame_sum(u_norm.u_energy.frame_sum),
    .frame_energy(u_norm.u_energy.frame_energy),
    .window_low(u_norm.u_energy.window_low),
    .window_high(u_norm.u_energy.window_high),
    .pass_end(u_knn.pass_end),
    .end_pass(u_knn.end_pass),
    .on_rim(u_knn.on_rim),
    .moved(u_knn.moved),
    .old_x(u_knn.old_x),
    .old_y(u_knn.old_y),
    .new_x(u_knn.new_x),
    .new_y(u_knn.new_y),
    .near_x(u_knn.near_x),
    .near_y(u_knn.near_y),
    .fetch_valid(u_coarse.fetch_valid),
    .corr_x(u_coarse.ram_rdata[CELL_W-1:0]),
    .corr_y(u_coarse.ram_rdata[CELL_W+:CELL_W]),
    .addr_valid(addr.valid),
    .addr_repass(addr.tag.pass),
    .result_valid(result.valid),
    .result_kcode(result.kcode),
    .select_valid(u_knn.u_select.in_valid),
    .select_restart(u_knn.u_select.in_restart),
    .select_distance(u_knn.u_select.in_distance),
    .select_index(u_knn.u_select.in_index),
    .entry_valid(u_knn.u_select.valid_q),
    .entry_distance(u_knn.u_select.entry_distance),
    .entry_index(u_knn.u_select.entry_index),
    .aw_take(u_ref.u_load.aw_take),
    .ar_take(u_ref.u_load.ar_take),
    .port_ready(u_ref.u_load.ready_q),
    .burst_type(u_ref.u_load.burst_q),
    .burst_size(u_ref.u_load.size_q),
    .burst_addr(u_ref.u_load.addr_q),
    .page_cross(u_ref.u_load.page_cross),
    .format_ok(u_ref.u_load.format_ok),
    .in_table       (u_ref.u_load.in_lib || u_ref.u_load.in_corr || u_ref.u_load.in_offset ||
                     u_ref.u_load.in_chan)
);
