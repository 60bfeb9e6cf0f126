// AXI4 master model

module thy_tb_axi_master
  import thy_pkg::*;
  import thy_tb_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  longint                  cycle,
    output logic   [  AXI_ID_W-1:0] awid,
    output logic   [AXI_ADDR_W-1:0] awaddr,
    output logic   [           7:0] awlen,
    output logic   [           2:0] awsize,
    output logic   [           1:0] awburst,
    output logic                    awvalid,
    input  logic                    awready,
    output logic   [AXI_DATA_W-1:0] wdata,
    output logic   [           7:0] wstrb,
    output logic                    wlast,
    output logic                    wvalid,
    input  logic                    wready,
    input  logic   [  AXI_ID_W-1:0] bid,
    input  logic   [           1:0] bresp,
    input  logic                    bvalid,
    output logic                    bready,
    output logic   [  AXI_ID_W-1:0] arid,
    output logic   [AXI_ADDR_W-1:0] araddr,
    output logic   [           7:0] arlen,
    output logic   [           2:0] arsize,
    output logic   [           1:0] arburst,
    output logic                    arvalid,
    input  logic                    arready,
    input  logic   [  AXI_ID_W-1:0] rid,
    input  logic   [AXI_DATA_W-1:0] rdata,
    input  logic   [           1:0] rresp,
    input  logic                    rlast,
    input  logic                    rvalid,
    output logic                    rready
);

  logic [AXI_ID_W-1:0] awid_next;
  logic [AXI_ADDR_W-1:0] awaddr_next;
  logic [7:0] awlen_next;
  logic [2:0] awsize_next;
  logic [1:0] awburst_next;
  logic awvalid_next;
  logic [AXI_DATA_W-1:0] wdata_next;
  logic [7:0] wstrb_next;
  logic wlast_next;
  logic wvalid_next;
  logic bready_next;
  logic [AXI_ID_W-1:0] arid_next;
  logic [AXI_ADDR_W-1:0] araddr_next;
  logic [7:0] arlen_next;
  logic [2:0] arsize_next;
  logic [1:0] arburst_next;
  logic arvalid_next;
  logic rready_next;

  // Stall generator, a run of stall draws is cut off at STALL_MAX cycles
  localparam int STALL_MAX = 3;
  int stall_percent;
  logic [31:0] stall_state;
  int w_gaps;
  int b_waits;
  int r_waits;

  // wlast placement on write bursts
  typedef enum int {
    WLAST_LAST,
    WLAST_EARLY,
    WLAST_LATE,
    WLAST_NONE
  } wlast_mode_e;

  localparam int NO_BEAT = -1;
  localparam longint NO_CYCLE = -1;
  wlast_mode_e wlast_mode;
  int wlast_beat;

  // Holds for the next burst, in absolute cycles
  int hold_beat;
  longint hold_beat_from;
  longint hold_response_at;
  int hold_read_beat;
  longint hold_read_at;
  string hold_problem;

  // Retry of a burst cut by reset, from the first or the second cycle after it
  bit retry_first;

  // Phase the next burst must be in when a reset cuts it
  typedef enum int {
    CUT_NONE,
    CUT_ADDRESS,
    CUT_TAKEN,
    CUT_DATA,
    CUT_GAP,
    CUT_RESPONSE
  } cut_phase_e;

  cut_phase_e cut_phase;
  int cut_beats;
  string cut_problem;
  int cuts_checked;

  initial begin
    stall_percent = 0;
    stall_state = 32'd1;
    w_gaps = 0;
    b_waits = 0;
    r_waits = 0;
    wlast_mode = WLAST_LAST;
    wlast_beat = 0;
    hold_beat = NO_BEAT;
    hold_beat_from = 0;
    hold_response_at = NO_CYCLE;
    hold_read_beat = NO_BEAT;
    hold_read_at = NO_CYCLE;
    hold_problem = "";
    retry_first = 1'b0;
    cut_phase = CUT_NONE;
    cut_beats = 0;
    cut_problem = "";
    cuts_checked = 0;
    awid = '0;
    awid_next = '0;
    awaddr = '0;
    awaddr_next = '0;
    awlen = '0;
    awlen_next = '0;
    awsize = '0;
    awsize_next = '0;
    awburst = '0;
    awburst_next = '0;
    awvalid = 1'b0;
    awvalid_next = 1'b0;
    wdata = '0;
    wdata_next = '0;
    wstrb = '0;
    wstrb_next = '0;
    wlast = 1'b0;
    wlast_next = 1'b0;
    wvalid = 1'b0;
    wvalid_next = 1'b0;
    bready = 1'b1;
    bready_next = 1'b1;
    arid = '0;
    arid_next = '0;
    araddr = '0;
    araddr_next = '0;
    arlen = '0;
    arlen_next = '0;
    arsize = '0;
    arsize_next = '0;
    arburst = '0;
    arburst_next = '0;
    arvalid = 1'b0;
    arvalid_next = 1'b0;
    rready = 1'b1;
    rready_next = 1'b1;
  end

  // Drive the outputs at the falling edge
  // The tasks set the next values with blocking assignments, because two
  // nonblocking assignments from one task can be committed out of order.
  always @(negedge clk) begin
    awid = awid_next;
    awaddr = awaddr_next;
    awlen = awlen_next;
    awsize = awsize_next;
    awburst = awburst_next;
    awvalid = awvalid_next;
    wdata = wdata_next;
    wstrb = wstrb_next;
    wlast = wlast_next;
    wvalid = wvalid_next;
    bready = bready_next;
    arid = arid_next;
    araddr = araddr_next;
    arlen = arlen_next;
    arsize = arsize_next;
    arburst = arburst_next;
    arvalid = arvalid_next;
    rready = rready_next;
  end

  // Count the stalls the slave sees
  always @(posedge clk) begin
    if (rst_n) begin
      if (bvalid && !bready) b_waits++;
      if (rvalid && !rready) r_waits++;
    end
  end

  // Set the stall rate for bursts that start from now on
  // A zero seed would lock xorshift32 at zero, so it is replaced by 1.
  function automatic void set_stall(input int percent, input logic [31:0] seed);
    stall_percent = percent;
    stall_state   = (seed == 0) ? 32'd1 : seed;
  endfunction

  // Place wlast on write bursts that start from now on
  function automatic void set_wlast(input wlast_mode_e mode, input int beat);
    wlast_mode = mode;
    wlast_beat = beat;
  endfunction

  // Hold W beat beat of the next burst until cycle from
  function automatic void set_hold_beat(input int beat, input longint from);
    hold_beat = beat;
    hold_beat_from = from;
  endfunction

  // Take the B response or last R beat of the next burst in cycle at
  function automatic void set_hold_response(input longint at);
    hold_response_at = at;
  endfunction

  // Take R beat beat of the next read burst in cycle at
  function automatic void set_hold_read_beat(input int beat, input longint at);
    hold_read_beat = beat;
    hold_read_at   = at;
  endfunction

  function automatic void set_retry_first(input bit first);
    retry_first = first;
  endfunction

  // Expect the next burst to be cut by reset in phase, after beats data beats
  function automatic void set_cut(input cut_phase_e phase, input int beats);
    cut_phase = phase;
    cut_beats = beats;
  endfunction

  function automatic bit holds_pending();
    return hold_beat != NO_BEAT || hold_response_at != NO_CYCLE || hold_read_beat != NO_BEAT
        || cut_phase != CUT_NONE;
  endfunction

  function automatic string phase_text(input cut_phase_e phase, input int beats);
    case (phase)
      CUT_ADDRESS:  return "address offered";
      CUT_TAKEN:    return "address taken";
      CUT_DATA:     return $sformatf("%0d data beats taken", beats);
      CUT_GAP:      return $sformatf("%0d data beats taken and none waiting", beats);
      CUT_RESPONSE: return "response offered";
      default:      return "no phase";
    endcase
  endfunction

  // Compare the phase a reset cut a burst in with the expected one
  function automatic void check_cut(input cut_phase_e expected, input int beats,
                                    input cut_phase_e seen, input int seen_beats);
    cuts_checked++;
    if (seen != expected || (seen == CUT_DATA && seen_beats != beats))
      cut_problem = $sformatf(
          "reset cut the burst with %s, expected %s",
          phase_text(seen, seen_beats),
          phase_text(expected, beats)
      );
  endfunction

  function automatic logic wlast_of(input int beat, input logic [7:0] len);
    case (wlast_mode)
      WLAST_LAST:  return beat == int'(len);
      WLAST_EARLY: return beat == wlast_beat;
      default:     return 1'b0;
    endcase
  endfunction

  function automatic bit stall_draw();
    if (stall_percent == 0) return 1'b0;
    stall_state = xorshift32(stall_state);
    return (stall_state % 100) < 32'(stall_percent);
  endfunction

  // Draw the idle cycles ahead of a W beat
  function automatic int gap_draw();
    int gap;

    gap = 0;
    while (gap < STALL_MAX && stall_draw()) gap++;
    if (gap != 0) w_gaps++;
    return gap;
  endfunction

  // Draw a ready level, never low for more than STALL_MAX cycles in a row
  function automatic logic ready_draw(inout int low_run);
    if (low_run < STALL_MAX && stall_draw()) begin
      low_run++;
      return 1'b0;
    end
    low_run = 0;
    return 1'b1;
  endfunction

  // Drop every request and wait until reset is released
  // With retry_first the task returns at the edge that raises rst_n, so the
  // retry is offered in the first cycle after reset, which the port must not take.
  task automatic recover();
    awvalid_next = 1'b0;
    wvalid_next  = 1'b0;
    wlast_next   = 1'b0;
    arvalid_next = 1'b0;
    bready_next  = 1'b1;
    rready_next  = 1'b1;
    if (retry_first) wait (rst_n);
    else do @(posedge clk); while (!rst_n);
  endtask

  // Write burst with W beats offered from the AW cycle
  // A reset restarts the whole burst, because the slave forgets it. The holds
  // apply to the first attempt only.
  task automatic write_burst(input longint start, input logic [AXI_ID_W-1:0] id,
                             input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] len,
                             input logic [1:0] burst, input logic [2:0] size,
                             input word_list_t data, input strobe_list_t strobes,
                             output logic [AXI_ID_W-1:0] response_id, output logic [1:0] response,
                             output bit early_response, output longint taken, output longint done);
    bit complete;
    int held_beat;
    longint held_from;
    longint held_response;
    cut_phase_e cut_expected;
    int cut_expected_beats;

    while (cycle + 1 < start) @(posedge clk);

    held_beat = hold_beat;
    held_from = hold_beat_from;
    held_response = hold_response_at;
    hold_beat = NO_BEAT;
    hold_response_at = NO_CYCLE;
    hold_read_beat = NO_BEAT;
    cut_expected = cut_phase;
    cut_expected_beats = cut_beats;
    cut_phase = CUT_NONE;
    complete = 1'b0;
    early_response = 1'b0;
    response_id = '0;
    response = '0;
    taken = -1;
    while (!complete) begin
      bit address_taken;
      int beat;
      int gap;
      int low_run;
      bit aborted;
      bit response_offered;

      gap = gap_draw();
      low_run = 0;
      response_offered = 1'b0;
      awid_next = id;
      awaddr_next = addr;
      awlen_next = len;
      awsize_next = size;
      awburst_next = burst;
      awvalid_next = 1'b1;
      wdata_next = data[0];
      wstrb_next = strobes[0];
      wlast_next = wlast_of(0, len);
      wvalid_next = (gap == 0) && (held_beat != 0 || cycle + 1 >= held_from);
      if (held_response == NO_CYCLE) bready_next = ready_draw(low_run);
      else bready_next = (cycle + 1 >= held_response);
      address_taken = 1'b0;
      beat = 0;
      aborted = 1'b0;

      while (!complete && !aborted) begin
        @(posedge clk);
        if (!rst_n) begin
          aborted = 1'b1;
        end else begin
          if (bvalid && !bready) response_offered = 1'b1;
          if (bvalid && bready) begin
            response_id = bid;
            response = bresp;
            early_response = !address_taken || (beat <= int'(len));
            complete = 1'b1;
          end

          if (awvalid && awready) begin
            address_taken = 1'b1;
            awvalid_next  = 1'b0;
            taken         = cycle;
          end

          // A late wlast is high for one cycle after the last beat, with wvalid low
          if (beat > int'(len)) wlast_next = 1'b0;
          if (wvalid && wready) begin
            beat++;
            if (beat <= int'(len)) begin
              gap = gap_draw();
              wdata_next = data[beat];
              wstrb_next = strobes[beat];
              wlast_next = wlast_of(beat, len);
            end else begin
              wlast_next = (wlast_mode == WLAST_LATE);
            end
          end else if (!wvalid && gap != 0) begin
            gap--;
          end
          wvalid_next = beat <= int'(len) && gap == 0 && (beat != held_beat || cycle + 1 >= held_from);

          // Check that the held beat and response wait on the testbench alone
          if (held_beat != NO_BEAT && cycle + 1 == held_from && beat < held_beat)
            hold_problem = $sformatf(
                "W beat %0d not taken before W beat %0d was due", beat, held_beat
            );
          if (held_response != NO_CYCLE && cycle + 1 == held_response && !bvalid)
            hold_problem = "B response not offered by the cycle before its hold ended";

          if (complete) bready_next = 1'b1;
          else if (held_response == NO_CYCLE) bready_next = ready_draw(low_run);
          else bready_next = (cycle + 1 >= held_response);
        end
      end

      if (aborted) begin
        $display("thy_tb: write burst at %06h cut by reset after %0d of %0d W beats", addr, beat,
                 int'(len) + 1);
        if (cut_expected != CUT_NONE)
          check_cut(cut_expected, cut_expected_beats,
                    !address_taken ? CUT_ADDRESS : response_offered ? CUT_RESPONSE
                    : beat == 0 ? CUT_TAKEN : CUT_DATA, beat);
        cut_expected = CUT_NONE;
        recover();
        held_beat = NO_BEAT;
        held_response = NO_CYCLE;
      end
    end

    if (cut_expected != CUT_NONE)
      cut_problem = $sformatf("burst not cut by reset, expected %s",
                              phase_text(cut_expected, cut_expected_beats));

    awvalid_next = 1'b0;
    wvalid_next = 1'b0;
    wlast_next = 1'b0;
    bready_next = 1'b1;
    done = cycle;
  endtask

  // Read burst collecting len + 1 beats
  task automatic read_burst(input longint start, input logic [AXI_ID_W-1:0] id,
                            input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] len,
                            input logic [1:0] burst, input logic [2:0] size,
                            output read_list_t beats, output bit early_response,
                            output longint taken, output longint done);
    bit complete;
    longint held_response;
    int held_beat;
    longint held_at;
    cut_phase_e cut_expected;
    int cut_expected_beats;

    while (cycle + 1 < start) @(posedge clk);

    // A held last beat is a held response
    held_response = hold_response_at;
    held_beat = hold_read_beat;
    held_at = hold_read_at;
    if (held_response != NO_CYCLE) begin
      held_beat = int'(len);
      held_at = held_response;
    end
    hold_beat = NO_BEAT;
    hold_response_at = NO_CYCLE;
    hold_read_beat = NO_BEAT;
    cut_expected = cut_phase;
    cut_expected_beats = cut_beats;
    cut_phase = CUT_NONE;
    complete = 1'b0;
    early_response = 1'b0;
    taken = -1;
    while (!complete) begin
      bit address_taken;
      int low_run;
      bit aborted;
      bit beat_offered;

      low_run = 0;
      beat_offered = 1'b0;
      beats   = {};
      arid_next    = id;
      araddr_next  = addr;
      arlen_next   = len;
      arsize_next  = size;
      arburst_next = burst;
      arvalid_next = 1'b1;
      if (held_beat == 0) rready_next = (cycle + 1 >= held_at);
      else rready_next = ready_draw(low_run);
      address_taken = 1'b0;
      aborted = 1'b0;

      while (!complete && !aborted) begin
        @(posedge clk);
        if (!rst_n) begin
          aborted = 1'b1;
        end else begin
          beat_offered = rvalid && !rready;
          if (rvalid && rready) begin
            read_beat_t seen;

            seen.id   = rid;
            seen.data = rdata;
            seen.resp = rresp;
            seen.last = rlast;
            beats.push_back(seen);
            if (!address_taken) early_response = 1'b1;
            complete = (beats.size() == int'(len) + 1);
          end

          if (arvalid && arready) begin
            address_taken = 1'b1;
            arvalid_next  = 1'b0;
            taken         = cycle;
          end

          // Check that the held beat waits on the testbench alone
          if (held_beat != NO_BEAT && cycle + 1 == held_at
              && !(rvalid && !rready && beats.size() == held_beat))
            hold_problem = (held_beat == int'(len))
                ? "last R beat not offered by the cycle before its hold ended"
                : $sformatf("R beat %0d not offered by the cycle before its hold ended", held_beat);

          if (complete) rready_next = 1'b1;
          else if (held_beat != NO_BEAT && beats.size() == held_beat)
            rready_next = (cycle + 1 >= held_at);
          else rready_next = ready_draw(low_run);
        end
      end

      if (aborted) begin
        $display("thy_tb: read burst at %06h cut by reset after %0d of %0d R beats", addr,
                 beats.size(), int'(len) + 1);

        // A read is in its data phase while an R beat waits on rready, and the last is the response
        if (cut_expected != CUT_NONE)
          check_cut(cut_expected, cut_expected_beats,
                    !address_taken ? CUT_ADDRESS
                    : !beat_offered ? (beats.size() == 0 ? CUT_TAKEN : CUT_GAP)
                    : beats.size() == int'(len) ? CUT_RESPONSE : CUT_DATA,
                    beats.size());
        cut_expected = CUT_NONE;
        recover();
        held_response = NO_CYCLE;
        held_beat = NO_BEAT;
      end
    end

    if (cut_expected != CUT_NONE)
      cut_problem = $sformatf("burst not cut by reset, expected %s",
                              phase_text(cut_expected, cut_expected_beats));

    arvalid_next = 1'b0;
    rready_next = 1'b1;
    done = cycle;
  endtask

endmodule
