// Group policy and pair records

module thy_coin_pairs
  import thy_coin_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
           thy_coin_cfg_if.dst    cfg,
           thy_coin_group_if.dst  group,
           thy_coin_accept_if.src accept,
           thy_coin_record_if.src record,
    output logic                  refused,
    output logic                  busy
);

  localparam int unsigned INDEX_W = width_of(MAX_GROUP);
  localparam logic [SIZE_W-1:0] SIZE_MAX = '1;

  // Record fields of one pair
  typedef struct packed {
    logic [REC_TIME_W-1:0] time_low;
    logic [MODULE_W-1:0]   module_a;
    logic [MODULE_W-1:0]   module_b;
    logic [DT_W-1:0]       dt;
    logic                  kind;
    logic [SIZE_W-1:0]     size;
    payload_t              side_a;
    payload_t              side_b;
  } pair_t;

  // Pack a pair into the record beat
  function automatic logic [AXIS_OUT_W-1:0] pack(input pair_t pair);
    logic [AXIS_OUT_W-1:0] beat;
    beat = '0;
    beat[REC_TIME_LSB+:REC_TIME_W] = pair.time_low;
    beat[REC_MODULE_A_LSB+:MODULE_W] = pair.module_a;
    beat[REC_MODULE_B_LSB+:MODULE_W] = pair.module_b;
    beat[REC_DT_LSB+:DT_W] = pair.dt;
    beat[REC_KIND] = pair.kind;
    beat[REC_SIZE_LSB+:SIZE_W] = pair.size;
    beat[REC_A_LSB+:PAYLOAD_W] = pair.side_a;
    beat[REC_B_LSB+:PAYLOAD_W] = pair.side_b;
    return beat;
  endfunction

  // Binary index of a one-hot member vector
  function automatic logic [INDEX_W-1:0] index_of(input logic [MAX_GROUP-1:0] onehot);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int member = 0; member < MAX_GROUP; member++) begin
      if (onehot[member]) begin
        index = index | INDEX_W'(member);
      end
    end
    return index;
  endfunction

  // Rank the kept members of the offered group by energy
  logic [MAX_GROUP-1:0]                kept;
  logic [MAX_GROUP-1:0][MAX_GROUP-1:0] beats;
  logic [MAX_GROUP-1:0]                top;
  logic [MAX_GROUP-1:0]                runner;
  logic [  INDEX_W-1:0]                top_index;
  logic [  INDEX_W-1:0]                runner_index;

  always_comb begin
    for (int member = 0; member < MAX_GROUP; member++) begin
      kept[member] = GROUP_W'(member) < group.count;
    end

    for (int row = 0; row < MAX_GROUP; row++) begin
      beats[row][row] = 1'b1;
      for (int column = row + 1; column < MAX_GROUP; column++) begin
        beats[row][column] = group.members[row].payload.energy >=
            group.members[column].payload.energy;
        beats[column][row] = !beats[row][column];
      end
    end

    for (int row = 0; row < MAX_GROUP; row++) begin
      top[row] = kept[row];
      for (int column = 0; column < MAX_GROUP; column++) begin
        top[row] = top[row] && (beats[row][column] || !kept[column]);
      end
    end

    // A delayed record always carries the opener, so only the rest compete
    if (group.kind == KIND_DELAYED) begin
      top = MAX_GROUP'(1);
    end

    for (int row = 0; row < MAX_GROUP; row++) begin
      runner[row] = kept[row] && !top[row];
      for (int column = 0; column < MAX_GROUP; column++) begin
        runner[row] = runner[row] && (beats[row][column] || !kept[column] || top[column]);
      end
    end
  end

  assign top_index    = index_of(top);
  assign runner_index = index_of(runner);

  // Group register
  logic                    g_valid;
  logic                    g_kind;
  logic                    g_every;
  logic    [   SIZE_W-1:0] g_size;
  logic    [  INDEX_W-1:0] g_last_index;
  logic    [  INDEX_W-1:0] g_index_x;
  logic    [  INDEX_W-1:0] g_index_y;
  single_t [MAX_GROUP-1:0] g_members;
  logic                    multiple;
  logic                    killed;
  logic                    load;
  logic                    issue;
  logic                    last_pair;
  logic                    l_valid;
  logic                    r_valid;

  assign last_pair = !g_every || ((g_index_y == g_last_index) &&
                                  ((g_kind == KIND_DELAYED) || (g_index_x == g_last_index - 1'b1)));

  // Take the next group while the last pair issues. The lookup register is sure to move on when
  // the record register is empty, so ready stays a function of registers only.
  assign group.ready = !g_valid || (last_pair && (!l_valid || !r_valid));
  assign multiple = group.size >= MEMBER_W'(3);
  assign killed = multiple && (cfg.policy != POLICY_ALL_PAIRS) && (cfg.policy != POLICY_HIGHEST);
  assign load = group.valid && group.ready && !killed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g_valid <= 1'b0;
    end else if (load) begin
      g_valid <= 1'b1;
    end else if (issue && last_pair) begin
      g_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      g_kind       <= group.kind;
      g_every      <= multiple && (cfg.policy == POLICY_ALL_PAIRS);
      g_size       <= (group.size > MEMBER_W'(SIZE_MAX)) ? SIZE_MAX : group.size[SIZE_W-1:0];
      g_last_index <= INDEX_W'(group.count - 1'b1);
      g_members    <= group.members;
      if (multiple && (cfg.policy == POLICY_HIGHEST)) begin
        g_index_x <= (top_index < runner_index) ? top_index : runner_index;
        g_index_y <= (top_index < runner_index) ? runner_index : top_index;
      end else begin
        g_index_x <= '0;
        g_index_y <= INDEX_W'(1);
      end
    end else if (issue && !last_pair) begin
      if ((g_kind == KIND_PROMPT) && (g_index_y == g_last_index)) begin
        g_index_x <= g_index_x + 1'b1;
        g_index_y <= g_index_x + INDEX_W'(2);
      end else begin
        g_index_y <= g_index_y + 1'b1;
      end
    end
  end

  // Form the current pair and look it up
  single_t            single_x;
  single_t            single_y;
  logic               swap;
  logic    [DT_W-1:0] delay_shift;
  logic    [DT_W-1:0] dt_xy;
  logic    [DT_W-1:0] dt_yx;
  pair_t              pair;

  assign single_x        = g_members[g_index_x];
  assign single_y        = g_members[g_index_y];
  assign swap            = single_y.stream < single_x.stream;
  assign delay_shift     = (g_kind == KIND_DELAYED) ? cfg.delay : '0;
  assign dt_xy           = single_y.time_ext[DT_W-1:0] - delay_shift - single_x.time_ext[DT_W-1:0];
  assign dt_yx           = single_x.time_ext[DT_W-1:0] + delay_shift - single_y.time_ext[DT_W-1:0];

  assign accept.module_a = swap ? single_y.stream : single_x.stream;
  assign accept.module_b = swap ? single_x.stream : single_y.stream;

  always_comb begin
    pair.time_low = single_x.time_ext[REC_TIME_W-1:0];
    pair.module_a = MODULE_W'(accept.module_a);
    pair.module_b = MODULE_W'(accept.module_b);
    pair.dt       = swap ? dt_yx : dt_xy;
    pair.kind     = g_kind;
    pair.size     = g_size;
    pair.side_a   = swap ? single_y.payload : single_x.payload;
    pair.side_b   = swap ? single_x.payload : single_y.payload;
  end

  // Lookup register, answered while the pair sits here for its first cycle
  logic  l_fresh;
  logic  l_accepted;
  logic  l_leave;
  pair_t l_pair;
  logic  r_free;
  logic  r_load;
  pair_t r_pair;

  assign l_accepted = !l_fresh || accept.accept;
  assign r_free     = !r_valid || record.ready;
  assign r_load     = l_valid && l_accepted && r_free;
  assign l_leave    = l_valid && (!l_accepted || r_free);
  assign issue      = g_valid && (!l_valid || l_leave);
  assign refused    = l_valid && !l_accepted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l_valid <= 1'b0;
      l_fresh <= 1'b0;
    end else begin
      l_valid <= issue || (l_valid && !l_leave);
      l_fresh <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      l_pair <= pair;
    end
  end

  // Record register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else if (r_load) begin
      r_valid <= 1'b1;
    end else if (record.ready) begin
      r_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (r_load) begin
      r_pair <= l_pair;
    end
  end

  assign record.valid = r_valid;
  assign record.data = pack(r_pair);

  assign busy = g_valid || l_valid || r_valid;

endmodule
