// Ingest framing and slot allocation

module thy_ingest_frame
  import thy_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      beat_take,
    input  logic [       CHNUM_W-1:0] beat_channel,
    input  logic                      beat_tlast,
    input  logic                      enable,
    input  logic                      load_gate,
    input  logic                      reject_release,
    input  logic [        SLOT_W-1:0] reject_slot,
    input  logic                      launch_release,
    input  logic [        SLOT_W-1:0] launch_slot,
    output logic                      show,
    output logic                      show_first,
    output logic                      show_last,
    output logic [        BEAT_W-1:0] show_beat,
    output logic [        SLOT_W-1:0] show_slot,
    output logic                      open_new,
    output logic                      open_handoff,
    output logic [        SLOT_W-1:0] open_slot,
    output logic [  QUEUE_EVENTS-1:0] slot_busy,
    output logic [       LEVEL_W-1:0] level,
    output logic                      cnt_accepted,
    output logic                      cnt_drop_full,
    output logic [COUNTER_STEP_W-1:0] cnt_drop_load,
    output logic                      cnt_drop_disabled,
    output logic                      cnt_err_length,
    output logic [COUNTER_STEP_W-1:0] cnt_err_trunc,
    output logic                      cnt_err_order
);

  typedef enum logic [1:0] {
    FRAME_IDLE,
    FRAME_OPEN,
    FRAME_DROPPED,
    FRAME_DISCARD
  } frame_state_e;

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);
  localparam bit SINGLE_BEAT = (BEATS == 1);

  frame_state_e state_q;
  frame_state_e state_d;
  frame_state_e state_now;
  logic [BEAT_W-1:0] beat_q;
  logic [BEAT_W-1:0] beat_d;
  logic [SLOT_W-1:0] slot_q;
  logic [SLOT_W-1:0] slot_d;
  logic [QUEUE_EVENTS-1:0] busy_q;
  logic [QUEUE_EVENTS-1:0] busy_d;

  logic abort;
  logic channel_zero;
  logic channel_expected;
  logic final_beat;
  logic slot_free;
  logic [SLOT_W-1:0] free_slot;
  logic release_frame;

  logic new_frame;
  logic old_cut;
  logic new_disabled;
  logic new_load;
  logic new_full;
  logic new_admit;
  logic new_trunc;
  logic new_length;

  logic continuing;
  logic cont_order;
  logic cont_trunc;
  logic cont_length;
  logic cont_good;
  logic orphan;

  // Lowest free slot
  always_comb begin
    free_slot = '0;
    for (int slot = QUEUE_EVENTS - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        free_slot = SLOT_W'(slot);
      end
    end
  end

  assign slot_free = !(&busy_q);

  // Abort an open frame when the load gate is first seen
  assign abort = (state_q == FRAME_OPEN) && load_gate;
  assign state_now = abort ? FRAME_DROPPED : state_q;

  // Decode the beat
  assign channel_zero = (beat_channel == '0);
  assign channel_expected = (beat_channel == CHNUM_W'({beat_q, LANE_SEL_W'(0)}));
  assign final_beat = (beat_q == LAST_BEAT);

  // Classify a channel-0 beat
  assign new_frame = beat_take && channel_zero;
  assign old_cut = new_frame && (state_now == FRAME_OPEN);
  assign new_disabled = new_frame && !enable;
  assign new_load = new_frame && enable && load_gate;
  assign new_full = new_frame && enable && !load_gate && !old_cut && !slot_free;
  assign new_admit = new_frame && enable && !load_gate && (old_cut || slot_free);
  assign new_trunc = new_admit && beat_tlast && !SINGLE_BEAT;
  assign new_length = new_admit && !beat_tlast && SINGLE_BEAT;
  assign open_new = new_admit && !new_trunc && !new_length;
  assign open_handoff = open_new && old_cut;
  assign open_slot = old_cut ? slot_q : free_slot;

  // Classify any other beat
  assign continuing = beat_take && !channel_zero && (state_now == FRAME_OPEN);
  assign cont_order = continuing && !channel_expected;
  assign cont_trunc = continuing && channel_expected && beat_tlast && !final_beat;
  assign cont_length = continuing && channel_expected && !beat_tlast && final_beat;
  assign cont_good = continuing && channel_expected && (beat_tlast == final_beat);
  assign orphan = beat_take && !channel_zero && (state_now == FRAME_IDLE);

  // Pass good beats to calibration
  assign show = open_new || cont_good;
  assign show_first = open_new;
  assign show_last = (open_new && SINGLE_BEAT) || (cont_good && final_beat);
  assign show_beat = channel_zero ? '0 : beat_q;
  assign show_slot = open_new ? open_slot : slot_q;

  // Next frame state
  always_comb begin
    state_d = state_now;
    beat_d  = beat_q;
    slot_d  = slot_q;
    if (new_frame) begin
      if (open_new && !SINGLE_BEAT) begin
        state_d = FRAME_OPEN;
        beat_d  = BEAT_W'(1);
        slot_d  = open_slot;
      end else if (open_new || new_trunc) begin
        state_d = FRAME_IDLE;
      end else if (new_length) begin
        state_d = FRAME_DISCARD;
      end else begin
        state_d = beat_tlast ? FRAME_IDLE : FRAME_DROPPED;
      end
    end else if (beat_take) begin
      unique case (state_now)
        FRAME_IDLE: begin
          state_d = beat_tlast ? FRAME_IDLE : FRAME_DISCARD;
        end
        FRAME_OPEN: begin
          if (cont_order) begin
            state_d = beat_tlast ? FRAME_IDLE : FRAME_DISCARD;
          end else if (cont_length) begin
            state_d = FRAME_DISCARD;
          end else if (cont_trunc || final_beat) begin
            state_d = FRAME_IDLE;
          end else begin
            beat_d = beat_q + 1'b1;
          end
        end
        default: begin
          state_d = beat_tlast ? FRAME_IDLE : state_now;
        end
      endcase
    end
  end

  // Release the frame slot on an error or abort
  assign release_frame = abort || (old_cut && !open_new) || cont_order || cont_trunc || cont_length;

  // Update the slot bitmap
  always_comb begin
    busy_d = busy_q;
    if (release_frame) begin
      busy_d[slot_q] = 1'b0;
    end
    if (reject_release) begin
      busy_d[reject_slot] = 1'b0;
    end
    if (launch_release) begin
      busy_d[launch_slot] = 1'b0;
    end
    if (open_new) begin
      busy_d[open_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= FRAME_IDLE;
      beat_q  <= '0;
      slot_q  <= '0;
      busy_q  <= '0;
    end else begin
      state_q <= state_d;
      beat_q  <= beat_d;
      slot_q  <= slot_d;
      busy_q  <= busy_d;
    end
  end

  // Count slots in use
  always_comb begin
    level = '0;
    for (int slot = 0; slot < QUEUE_EVENTS; slot++) begin
      level = level + LEVEL_W'(busy_q[slot]);
    end
  end

  assign slot_busy = busy_q;

  // Count frame outcomes
  assign cnt_accepted = new_frame || orphan;
  assign cnt_drop_full = new_full;
  assign cnt_drop_load = COUNTER_STEP_W'(abort) + COUNTER_STEP_W'(new_load);
  assign cnt_drop_disabled = new_disabled;
  assign cnt_err_length = new_length || cont_length;
  assign cnt_err_trunc = COUNTER_STEP_W'(old_cut) + COUNTER_STEP_W'(new_trunc) + COUNTER_STEP_W'(cont_trunc);
  assign cnt_err_order = orphan || cont_order;

endmodule
