// Histogrammer shared definitions

`ifndef THY_HIST_PENDING
`define THY_HIST_PENDING 64
`endif
`ifndef THY_HIST_BIN_W
`define THY_HIST_BIN_W 16
`endif
`ifndef THY_HIST_RINGS_MAX
`define THY_HIST_RINGS_MAX 128
`endif

package thy_hist_pkg;

  // Build parameters
  localparam int unsigned PENDING = `THY_HIST_PENDING;
  localparam int unsigned BIN_W = `THY_HIST_BIN_W;
  localparam int unsigned RINGS_MAX = `THY_HIST_RINGS_MAX;

  // Clamp a width to at least one bit
  function automatic int unsigned width_of(input int unsigned count);
    return (count <= 1) ? 1 : $clog2(count);
  endfunction

  // Memory words and lanes
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 128;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned WORD_BYTES = DATA_W / 8;
  localparam int unsigned WORD_SHIFT = $clog2(WORD_BYTES);
  localparam int unsigned WORD_W = ADDR_W - WORD_SHIFT;
  localparam int unsigned BIN_BYTES = BIN_W / 8;
  localparam int unsigned BIN_SHIFT = $clog2(BIN_BYTES);
  localparam int unsigned LANES = DATA_W / BIN_W;
  localparam int unsigned LANE_W = width_of(LANES);
  localparam logic [BIN_W-1:0] BIN_MAX = '1;
  localparam int unsigned PAGE_SHIFT = 12;

  // Pending table
  localparam int unsigned ENTRY_W = width_of(PENDING);
  localparam int unsigned LANE_COUNT_W = 8;
  localparam int unsigned TOTAL_W = LANE_COUNT_W + LANE_W + 1;
  localparam int unsigned UPDATE_DEPTH = 64;
  localparam int unsigned UPDATE_COUNT_W = $clog2(UPDATE_DEPTH + 1);

  // AXI IDs, burst shapes and responses
  localparam int unsigned ID_W = 7;
  localparam logic [ID_W-1:0] CLEAR_ID = '1;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned SIZE_W = 3;
  localparam int unsigned BURST_W = 2;
  localparam int unsigned RESP_W = 2;
  localparam int unsigned CLEAR_BEATS = 16;
  localparam int unsigned CLEAR_BYTES = CLEAR_BEATS * WORD_BYTES;
  localparam int unsigned CLEAR_SHIFT = $clog2(CLEAR_BYTES);
  localparam int unsigned CLEAR_OUTSTANDING = 8;
  localparam int unsigned CLEAR_SHARE = 8;
  localparam logic [BURST_W-1:0] BURST_INCR = 2'b01;
  localparam logic [SIZE_W-1:0] SIZE_WORD = SIZE_W'(WORD_SHIFT);
  localparam logic [RESP_W-1:0] RESP_OKAY = 2'b00;

  // Coincidence record fields, one 256-bit beat
  localparam int unsigned AXIS_W = 256;
  localparam int unsigned MODULES = 64;
  localparam int unsigned MODULE_W = 6;
  localparam int unsigned REC_TIME_W = 32;
  localparam int unsigned DT_W = 20;
  localparam int unsigned POS_W = 16;
  localparam int unsigned DOI_W = 6;
  localparam int unsigned REC_TIME_LSB = 0;
  localparam int unsigned REC_MODULE_A_LSB = 32;
  localparam int unsigned REC_MODULE_B_LSB = 38;
  localparam int unsigned REC_DT_LSB = 44;
  localparam int unsigned REC_KIND_BIT = 64;
  localparam int unsigned REC_SIDE_A_LSB = 80;
  localparam int unsigned REC_SIDE_B_LSB = 144;
  localparam int unsigned SIDE_POS_X_LSB = 0;
  localparam int unsigned SIDE_POS_Y_LSB = 16;
  localparam int unsigned SIDE_DOI_LSB = 32;

  // Record kinds
  localparam logic KIND_PROMPT = 1'b0;
  localparam logic KIND_DELAYED = 1'b1;

  // Geometry formats, lengths in 1/1024 mm
  localparam int unsigned LENGTH_SHIFT = 10;
  localparam int unsigned LOCAL_SHIFT = 2;
  localparam int unsigned LOCAL_W = POS_W + LOCAL_SHIFT;
  localparam int unsigned ORIGIN_W = 20;
  localparam int unsigned VECTOR_W = 16;
  localparam int unsigned VECTOR_FRAC = 14;
  localparam int unsigned AXIAL_W = 20;
  localparam int unsigned DOI_SCALE_W = 12;
  localparam int unsigned DOI_OFFSET_W = 18;
  localparam int unsigned DEPTH_W = 20;
  localparam int unsigned POINT_W = 22;
  localparam int unsigned DIFF_W = POINT_W + 1;

  // CORDIC, six guard bits below 1/1024 mm
  localparam int unsigned CORDIC_STAGES = 22;
  localparam int unsigned CORDIC_GUARD = 6;
  localparam int unsigned CORDIC_W = 32;
  localparam int unsigned PHI_W = 28;
  localparam int unsigned PHI_FRAC = 27;
  localparam logic signed [PHI_W-1:0] PHI_QUARTER = PHI_W'(1 << (PHI_FRAC - 1));

  // Rotation angles round(atan(2**-i) * 2**27 / pi)
  localparam logic [CORDIC_STAGES-1:0][PHI_W-1:0] ATAN_TABLE = {
    28'd20,
    28'd41,
    28'd81,
    28'd163,
    28'd326,
    28'd652,
    28'd1304,
    28'd2608,
    28'd5215,
    28'd10430,
    28'd20861,
    28'd41722,
    28'd83443,
    28'd166885,
    28'd333765,
    28'd667490,
    28'd1334654,
    28'd2666708,
    28'd5312797,
    28'd10466182,
    28'd19808338,
    28'd33554432
  };

  // Bin formats
  localparam int unsigned ANGLES_W = 10;
  localparam logic [ANGLES_W-1:0] ANGLES_RESET = ANGLES_W'(1);
  localparam int unsigned RADIAL_W = 10;
  localparam int unsigned RINGS_W = 8;
  localparam int unsigned RING_W = 7;
  localparam int unsigned TOF_BINS_W = 8;
  localparam int unsigned SCALE_W = 24;
  localparam int unsigned SCALE_SHIFT = 40;
  localparam int unsigned RING_SCALE_SHIFT = 30;
  localparam int unsigned DT_SCALE_SHIFT = 4;
  localparam int unsigned CENTER_W = 16;
  localparam int unsigned ZMIN_W = 22;
  localparam int unsigned PLANE_ENTRIES = 2 * RINGS_MAX - 1;
  localparam int unsigned PLANE_INDEX_W = width_of(PLANE_ENTRIES);
  localparam int unsigned PLANE_OFFSET_W = 16;
  localparam int unsigned PLANE_W = 17;
  localparam int unsigned STRIDE_W = 32;
  localparam int unsigned OFFSET_W = 50;

  // Reject causes, in order of priority
  typedef enum logic [3:0] {
    CAUSE_NONE   = 4'd0,
    CAUSE_KIND   = 4'd1,
    CAUSE_MODULE = 4'd2,
    CAUSE_POINT  = 4'd3,
    CAUSE_RING   = 4'd4,
    CAUSE_PLANE  = 4'd5,
    CAUSE_RADIAL = 4'd6,
    CAUSE_TOF    = 4'd7,
    CAUSE_RANGE  = 4'd8
  } cause_e;
  localparam int unsigned CAUSES = 8;

  // Bank states
  typedef enum logic [2:0] {
    BANK_DIRTY    = 3'd0,
    BANK_CLEARING = 3'd1,
    BANK_CLEAN    = 3'd2,
    BANK_ACTIVE   = 3'd3,
    BANK_DRAINING = 3'd4,
    BANK_CLOSED   = 3'd5
  } bank_state_e;
  localparam int unsigned BANKS = 2;

  // Table entry states
  typedef enum logic [1:0] {
    ENTRY_FREE    = 2'd0,
    ENTRY_READING = 2'd1,
    ENTRY_QUEUED  = 2'd2,
    ENTRY_WRITING = 2'd3
  } entry_state_e;

  // Counters
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned OUTSTANDING_W = 24;
  localparam int unsigned RETIRE_W = TOTAL_W;

  // Decoded single and record
  typedef struct packed {
    logic [MODULE_W-1:0] module_index;
    logic [POS_W-1:0]    pos_x;
    logic [POS_W-1:0]    pos_y;
    logic [DOI_W-1:0]    doi;
  } single_t;

  typedef struct packed {
    logic                   bank;
    logic                   kind;
    logic signed [DT_W-1:0] dt;
    single_t                side_a;
    single_t                side_b;
  } record_t;

  // Scanner point of one single
  typedef struct packed {
    logic signed [POINT_W-1:0] x;
    logic signed [POINT_W-1:0] y;
    logic signed [POINT_W-1:0] z;
  } point_t;

  // Module table entry
  typedef struct packed {
    logic signed [ORIGIN_W-1:0] origin_x;
    logic signed [ORIGIN_W-1:0] origin_y;
    logic signed [VECTOR_W-1:0] axis_x;
    logic signed [VECTOR_W-1:0] axis_y;
    logic signed [VECTOR_W-1:0] depth_x;
    logic signed [VECTOR_W-1:0] depth_y;
    logic signed [AXIAL_W-1:0]  axial;
    logic                       y_negate;
  } module_entry_t;
  localparam int unsigned MODULE_ENTRY_W = $bits(module_entry_t);

  // Sinogram coordinates of one record
  typedef struct packed {
    logic                  kind;
    logic [TOF_BINS_W-1:0] tof;
    logic [PLANE_W-1:0]    plane;
    logic [ANGLES_W-1:0]   angle;
    logic [RADIAL_W-1:0]   radial;
  } bin_t;

  // Table update
  typedef struct packed {
    logic              bank;
    logic              kind;
    logic [WORD_W-1:0] word;
    logic [LANE_W-1:0] lane;
  } update_t;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam logic [31:0] HIST_ID = 32'h5448_4831;

  // Register map, byte offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CLEAR = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_MODULE_SELECT = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_MODULE_ORIGIN_X = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_MODULE_ORIGIN_Y = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_MODULE_AXIS = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_MODULE_DEPTH = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_MODULE_AXIAL = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_MODULE_WRITE = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_MODULE_ENABLE_LO = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_MODULE_ENABLE_HI = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_PLANE_SELECT = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_PLANE_DATA = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_DOI_SCALE = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_DOI_OFFSET = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_ANGLES = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_RADIAL = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_RADIAL_SCALE = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_RADIAL_CENTER = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_RINGS = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_Z_MIN = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SCALE = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_TOF_BINS = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_TOF_SCALE = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] REG_TOF_CENTER = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] REG_TOF_DT_SCALE = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] REG_KIND_STRIDE = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_TOF_STRIDE = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_PLANE_STRIDE = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_ANGLE_STRIDE = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] REG_BANK0_BASE_LO = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_BANK0_BASE_HI = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] REG_BANK1_BASE_LO = 12'h0D8;
  localparam logic [APB_ADDR_W-1:0] REG_BANK1_BASE_HI = 12'h0DC;
  localparam logic [APB_ADDR_W-1:0] REG_BANK_SIZE_LO = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] REG_BANK_SIZE_HI = 12'h0E4;

  // Global counters, then one block of frame counters per bank
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BASE = 12'h100;
  localparam int unsigned CNT_DISCARDED = 0;
  localparam int unsigned CNT_SWAPS = 1;
  localparam int unsigned CNT_SWAP_IGNORED = 2;
  localparam int unsigned CNT_OVERRUNS = 3;
  localparam int unsigned CNT_SWAP_CANCELLED = 4;
  localparam int unsigned CNT_HELD_CYCLES = 5;
  localparam int unsigned CNT_PROTOCOL_ERRORS = 6;
  localparam int unsigned CNT_CLEAR_ERRORS = 7;
  localparam int unsigned GLOBAL_COUNTERS = 8;

  localparam logic [APB_ADDR_W-1:0] REG_FRAME_BASE = 12'h200;
  localparam int unsigned FRAME_STRIDE = 32'h080;
  localparam int unsigned FRAME_RECORDS = 0;
  localparam int unsigned FRAME_PROMPT = 1;
  localparam int unsigned FRAME_DELAYED = 2;
  localparam int unsigned FRAME_REJECT_BASE = 3;
  localparam int unsigned FRAME_WRITTEN = FRAME_REJECT_BASE + CAUSES;
  localparam int unsigned FRAME_SATURATED = FRAME_WRITTEN + 1;
  localparam int unsigned FRAME_LOST = FRAME_SATURATED + 1;
  localparam int unsigned FRAME_TIME_FIRST = FRAME_LOST + 1;
  localparam int unsigned FRAME_TIME_LAST = FRAME_TIME_FIRST + 1;
  localparam int unsigned FRAME_OUTSTANDING = FRAME_TIME_LAST + 1;
  localparam int unsigned FRAME_COUNTERS = FRAME_OUTSTANDING + 1;

  // CTRL fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_BANK = 1;
  localparam int unsigned CTRL_PROMPT = 2;
  localparam int unsigned CTRL_DELAYED = 3;
  localparam int unsigned CTRL_SWAP = 4;
  localparam int unsigned CTRL_SNAPSHOT = 5;

  // STATUS fields
  localparam int unsigned STATUS_IDLE = 0;
  localparam int unsigned STATUS_ACTIVE_BANK = 1;
  localparam int unsigned STATUS_SWAP_PENDING = 2;
  localparam int unsigned STATUS_BANK0_LSB = 4;
  localparam int unsigned STATUS_BANK1_LSB = 8;
  localparam int unsigned STATUS_REFUSE_ALIGN = 16;
  localparam int unsigned STATUS_REFUSE_OVERLAP = 17;
  localparam int unsigned STATUS_REFUSE_STRIDE = 18;
  localparam int unsigned STATUS_REFUSE_BANK = 19;
  localparam int unsigned STATUS_ERROR0 = 20;
  localparam int unsigned STATUS_ERROR1 = 21;
  localparam int unsigned STATUS_PROTOCOL = 22;

  // Interrupt causes
  localparam int unsigned IRQ_CLOSED0 = 0;
  localparam int unsigned IRQ_CLOSED1 = 1;
  localparam int unsigned IRQ_CLEARED0 = 2;
  localparam int unsigned IRQ_CLEARED1 = 3;
  localparam int unsigned IRQ_BUS_ERROR = 4;
  localparam int unsigned IRQ_OVERRUN = 5;
  localparam int unsigned IRQ_PROTOCOL = 6;
  localparam int unsigned IRQ_W = 7;

endpackage
