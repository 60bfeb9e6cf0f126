// K-nearest selector unit testbench

module tb_knn;
  import thy_pkg::*;

  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned PROGRESS_STEP = 500;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  // Conventions the specification leaves open, fixed by the first result seen
  localparam int unsigned MODE_OPEN = 0;
  localparam int unsigned MODE_COUNTED = 1;
  localparam int unsigned MODE_ALL = 2;
  localparam int unsigned MODE_RAW = 1;
  localparam int unsigned MODE_CLAMPED = 2;
  localparam int unsigned MODE_PASS = 1;
  localparam int unsigned MODE_NEAREST = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  thy_cand_if cand ();
  thy_decision_if decision ();
  thy_result_if result ();

  thy_knn dut (
      .clk(clk),
      .rst_n(rst_n),
      .cand(cand),
      .decision(decision),
      .result(result)
  );

  always #1 clk = ~clk;

  string case_name;
  int unsigned seed;
  int stim_fd;
  int decision_fd;
  int result_fd;
  longint cycle;
  longint total_cycles;
  int errors;
  int decisions_checked;
  int results_checked;
  int unsigned entry_mode;
  int unsigned kcode_mode;
  int unsigned origin_mode;
  logic [63:0] noise;

  // Next stimulus line
  typedef enum int {
    FIELD_RST_N,
    FIELD_VALID,
    FIELD_INDEX,
    FIELD_GX,
    FIELD_GY,
    FIELD_DOI,
    FIELD_ORIGIN_X,
    FIELD_ORIGIN_Y,
    FIELD_FIRST_EVENT,
    FIELD_FIRST_PASS,
    FIELD_LAST_PASS,
    FIELD_PASS,
    FIELD_KCODE,
    FIELD_DISTANCE,
    FIELDS
  } field_e;

  longint stim_cycle;
  logic [63:0] stim_field[FIELDS];

  // Next expected decision
  longint dec_cycle;
  int dec_event;
  logic [63:0] dec_recenter;
  logic [63:0] dec_origin_x;
  logic [63:0] dec_origin_y;
  logic [63:0] dec_nearest;
  logic [63:0] dec_alt_x;
  logic [63:0] dec_alt_y;

  // Next expected result
  longint res_cycle;
  int res_event;
  logic [63:0] res_pos_x;
  logic [63:0] res_pos_y;
  logic [63:0] res_doi;
  logic [63:0] res_quality;
  logic [63:0] res_nearest;
  logic [63:0] res_recentered;
  logic [63:0] res_kcode;
  logic [63:0] res_k;
  logic [63:0] res_dist[K_MAX];
  logic [63:0] res_index[K_MAX];

  function automatic logic [63:0] next_noise(input logic [63:0] state);
    logic [63:0] value = state;
    value = value ^ (value << 13);
    value = value ^ (value >> 7);
    value = value ^ (value << 17);
    return value;
  endfunction

  function automatic string mode_name(input int unsigned mode, input string first,
                                      input string second);
    if (mode == MODE_OPEN) return "open";
    return mode == 1 ? first : second;
  endfunction

  task automatic fail_text(input string kind, input int event_id, input string field,
                           input string expected, input string seen);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $display("FAIL %s seed %0d event %s cycle %0d %s.%s expected %s seen %s", case_name, seed,
               event_id < 0 ? "none" : $sformatf("%0d", event_id), cycle, kind, field, expected,
               seen);
    end
  endtask

  task automatic fail(input string kind, input int event_id, input string field,
                      input longint expected, input longint seen);
    fail_text(kind, event_id, field, $sformatf("%0d", expected), $sformatf("%0d", seen));
  endtask

  task automatic read_stim();
    int count;
    count = $fscanf(stim_fd, "%h", stim_cycle);
    for (int i = 0; i < FIELDS; i++) count += $fscanf(stim_fd, " %h", stim_field[i]);
    if (count != FIELDS + 1) stim_cycle = NEVER;
  endtask

  task automatic read_decision();
    int count;
    count = $fscanf(
        decision_fd,
        "%h %h %h %h %h %h %h %h\n",
        dec_cycle,
        dec_event,
        dec_recenter,
        dec_origin_x,
        dec_origin_y,
        dec_nearest,
        dec_alt_x,
        dec_alt_y
    );
    if (count != 8) dec_cycle = NEVER;
  endtask

  task automatic read_result();
    int count;
    count = $fscanf(
        result_fd,
        "%h %h %h %h %h %h %h %h %h %h",
        res_cycle,
        res_event,
        res_pos_x,
        res_pos_y,
        res_doi,
        res_quality,
        res_nearest,
        res_recentered,
        res_kcode,
        res_k
    );
    for (int i = 0; i < K_MAX; i++) begin
      count += $fscanf(result_fd, " %h %h", res_dist[i], res_index[i]);
    end
    if (count != 10 + 2 * K_MAX) res_cycle = NEVER;
  endtask

  // Drive one cycle of stimulus
  task automatic drive(input longint now);
    noise <= next_noise(noise);
    if (stim_cycle == now) begin
      rst_n <= stim_field[FIELD_RST_N][0];
      cand.valid <= stim_field[FIELD_VALID][0];
      if (stim_field[FIELD_VALID][0]) begin
        cand.tag.index <= stim_field[FIELD_INDEX][IDX_W-1:0];
        cand.tag.gx <= stim_field[FIELD_GX][GRID_W-1:0];
        cand.tag.gy <= stim_field[FIELD_GY][GRID_W-1:0];
        cand.tag.doi <= stim_field[FIELD_DOI][DOI_W-1:0];
        cand.tag.origin_x <= stim_field[FIELD_ORIGIN_X][GRID_W-1:0];
        cand.tag.origin_y <= stim_field[FIELD_ORIGIN_Y][GRID_W-1:0];
        cand.tag.first_event <= stim_field[FIELD_FIRST_EVENT][0];
        cand.tag.first_pass <= stim_field[FIELD_FIRST_PASS][0];
        cand.tag.last_pass <= stim_field[FIELD_LAST_PASS][0];
        cand.tag.pass <= stim_field[FIELD_PASS][0];
        cand.tag.kcode <= stim_field[FIELD_KCODE][KCODE_W-1:0];
        cand.distance <= stim_field[FIELD_DISTANCE][DIST_W-1:0];
      end else begin
        cand.tag <= thy_tag_t'(noise);
        cand.distance <= DIST_W'(noise >> 20);
      end
      read_stim();
    end else begin
      // Fill idle cycles with junk, because the unit must ignore everything but valid
      rst_n <= 1'b1;
      cand.valid <= 1'b0;
      cand.tag <= thy_tag_t'(noise);
      cand.distance <= DIST_W'(noise >> 20);
    end
  endtask

  // Compare the decision port
  task automatic check_decision(input longint now);
    logic pass_origin;
    logic near_origin;
    logic use_nearest;
    logic [63:0] wanted_x;
    logic [63:0] wanted_y;
    string expected;
    string seen;
    if (dec_cycle == now && decision.valid !== 1'b1) begin
      fail("decision", dec_event, "valid", 1, 0);
    end else if (dec_cycle != now && decision.valid !== 1'b0) begin
      fail("decision", -1, "valid", 0, 1);
    end else if (dec_cycle == now) begin
      if (decision.recenter !== dec_recenter[0]) begin
        fail("decision", dec_event, "recenter", dec_recenter, decision.recenter);
      end
      if (decision.nearest !== dec_nearest[IDX_W-1:0]) begin
        fail("decision", dec_event, "nearest", dec_nearest, decision.nearest);
      end

      // Accept the pass origin or the clamped nearest point on a final decision, one way per run
      pass_origin = decision.origin_x === dec_origin_x[GRID_W-1:0] &&
          decision.origin_y === dec_origin_y[GRID_W-1:0];
      near_origin = decision.origin_x === dec_alt_x[GRID_W-1:0] &&
          decision.origin_y === dec_alt_y[GRID_W-1:0];
      if (origin_mode == MODE_OPEN && !dec_recenter[0] && pass_origin != near_origin) begin
        origin_mode = pass_origin ? MODE_PASS : MODE_NEAREST;
      end
      use_nearest = !dec_recenter[0] && origin_mode == MODE_NEAREST;
      wanted_x = use_nearest ? dec_alt_x : dec_origin_x;
      wanted_y = use_nearest ? dec_alt_y : dec_origin_y;
      if (decision.origin_x !== wanted_x[GRID_W-1:0] || decision.origin_y !== wanted_y[GRID_W-1:0]) begin
        expected = $sformatf("(%0d,%0d)", wanted_x, wanted_y);
        seen = $sformatf("(%0d,%0d)", decision.origin_x, decision.origin_y);
        fail_text("decision", dec_event, "origin", expected, seen);
      end
      decisions_checked++;
    end
    if (dec_cycle == now) read_decision();
  endtask

  // Compare the result port and the monitor entries
  task automatic check_result(input longint now);
    logic [  K_MAX-1:0] counted;
    logic [KCODE_W-1:0] clamped;
    logic [KCODE_W-1:0] wanted_kcode;
    if (res_cycle == now && result.valid !== 1'b1) begin
      fail("result", res_event, "valid", 1, 0);
    end else if (res_cycle != now && result.valid !== 1'b0) begin
      fail("result", -1, "valid", 0, 1);
    end else if (res_cycle == now) begin
      if (result.pos_x !== res_pos_x[POS_W-1:0]) begin
        fail("result", res_event, "pos_x", res_pos_x, result.pos_x);
      end
      if (result.pos_y !== res_pos_y[POS_W-1:0]) begin
        fail("result", res_event, "pos_y", res_pos_y, result.pos_y);
      end
      if (result.doi !== res_doi[DOI_MEAN_W-1:0]) begin
        fail("result", res_event, "doi", res_doi, result.doi);
      end
      if (result.quality !== res_quality[DIST_W-1:0]) begin
        fail("result", res_event, "quality", res_quality, result.quality);
      end
      if (result.nearest !== res_nearest[IDX_W-1:0]) begin
        fail("result", res_event, "nearest", res_nearest, result.nearest);
      end
      if (result.recentered !== res_recentered[0]) begin
        fail("result", res_event, "recentered", res_recentered, result.recentered);
      end

      // Accept kcode as received or clamped to 4, the same way for the whole run
      clamped = res_kcode > 4 ? KCODE_W'(4) : res_kcode[KCODE_W-1:0];
      if (kcode_mode == MODE_OPEN && res_kcode > 4) begin
        if (result.kcode === res_kcode[KCODE_W-1:0]) kcode_mode = MODE_RAW;
        else if (result.kcode === clamped) kcode_mode = MODE_CLAMPED;
      end
      wanted_kcode = kcode_mode == MODE_CLAMPED ? clamped : res_kcode[KCODE_W-1:0];
      if (result.kcode !== wanted_kcode) begin
        fail("result", res_event, "kcode", wanted_kcode, result.kcode);
      end

      // Accept entry_valid for the k counted entries or for all 16 kept ones
      counted = res_k >= K_MAX ? '1 : K_MAX'((64'd1 << res_k) - 1);
      if (entry_mode == MODE_OPEN && res_k < K_MAX) begin
        if (result.entry_valid === counted) entry_mode = MODE_COUNTED;
        else if (result.entry_valid === '1) entry_mode = MODE_ALL;
      end
      if (entry_mode == MODE_ALL) counted = '1;
      if (result.entry_valid !== counted) begin
        fail("result", res_event, "entry_valid", counted, result.entry_valid);
      end
      for (int i = 0; i < K_MAX; i++) begin
        if (result.entry_valid[i] !== 1'b1) continue;
        if (result.entry_dist[i] !== res_dist[i][DIST_W-1:0]) begin
          fail("result", res_event, $sformatf("entry_dist[%0d]", i), res_dist[i],
               result.entry_dist[i]);
        end
        if (result.entry_index[i] !== res_index[i][IDX_W-1:0]) begin
          fail("result", res_event, $sformatf("entry_index[%0d]", i), res_index[i],
               result.entry_index[i]);
        end
      end

      results_checked++;
      if (results_checked % PROGRESS_STEP == 0) begin
        $display("tb_knn: %s %0d results checked at cycle %0d, %0d errors", case_name,
                 results_checked, cycle, errors);
      end
    end
    if (res_cycle == now) read_result();
  endtask

  // Open the case files
  initial begin
    string stim_path;
    string decision_path;
    string result_path;
    if (!$value$plusargs("case=%s", case_name)) case_name = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "tb_knn: +stim= missing");
    if (!$value$plusargs("dec=%s", decision_path)) $fatal(1, "tb_knn: +dec= missing");
    if (!$value$plusargs("res=%s", result_path)) $fatal(1, "tb_knn: +res= missing");
    stim_fd = $fopen(stim_path, "r");
    decision_fd = $fopen(decision_path, "r");
    result_fd = $fopen(result_path, "r");
    if (stim_fd == 0 || decision_fd == 0 || result_fd == 0)
      $fatal(1, "tb_knn: cannot open case files");
    if ($fscanf(stim_fd, "%h\n", total_cycles) != 1) $fatal(1, "tb_knn: empty stimulus");

    $display("tb_knn: %s seed %0d, %0d cycles, CH_SIDE=%0d GRID=%0d WIN=%0d DOI_BINS=%0d",
             case_name, seed, total_cycles, CH_SIDE, GRID, WIN, DOI_BINS);
    errors = 0;
    decisions_checked = 0;
    results_checked = 0;
    entry_mode = MODE_OPEN;
    kcode_mode = MODE_OPEN;
    origin_mode = MODE_OPEN;
    noise = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    read_stim();
    read_decision();
    read_result();
    cycle = -1;
  end

  // Check the cycle that ends, then drive the next one
  always @(posedge clk) begin
    string origin_text;
    string kcode_text;
    string entry_text;
    // Skip cycle 0, which the first edge leaves before reset is sampled
    if (cycle >= 1) begin
      check_decision(cycle);
      check_result(cycle);
    end
    if (cycle + 1 >= total_cycles) begin
      if (dec_cycle != NEVER || res_cycle != NEVER) fail("end", -1, "pending", 0, 1);
      origin_text = mode_name(origin_mode, "pass", "nearest");
      kcode_text  = mode_name(kcode_mode, "raw", "clamped");
      entry_text  = mode_name(entry_mode, "counted", "all kept");
      $display("tb_knn: %s %0d decisions, %0d results, final origin %s, kcode %s, entry_valid %s",
               case_name, decisions_checked, results_checked, origin_text, kcode_text, entry_text);
      if (errors != 0) $fatal(1, "tb_knn: %s FAIL with %0d errors", case_name, errors);
      $display("tb_knn: %s PASS", case_name);
      $finish;
    end
    cycle = cycle + 1;
    drive(cycle);
  end

endmodule
