// Coincidence processor shared definitions

`ifndef THY_COIN_N_STREAMS
`define THY_COIN_N_STREAMS 48
`endif
`ifndef THY_COIN_STREAM_DEPTH
`define THY_COIN_STREAM_DEPTH 32
`endif
`ifndef THY_COIN_MAX_GROUP
`define THY_COIN_MAX_GROUP 8
`endif
`ifndef THY_COIN_OPENER_DEPTH
`define THY_COIN_OPENER_DEPTH 64
`endif

package thy_coin_pkg;

  // Build parameters
  localparam int unsigned N_STREAMS = `THY_COIN_N_STREAMS;
  localparam int unsigned STREAM_DEPTH = `THY_COIN_STREAM_DEPTH;
  localparam int unsigned MAX_GROUP = `THY_COIN_MAX_GROUP;
  localparam int unsigned OPENER_DEPTH = `THY_COIN_OPENER_DEPTH;

  // Clamp a width to at least one bit
  function automatic int unsigned width_of(input int unsigned count);
    return (count <= 1) ? 1 : $clog2(count);
  endfunction

  // Streams, regions and the merge tree
  localparam int unsigned STREAM_W = width_of(N_STREAMS);
  localparam int unsigned SLOT_W = width_of(STREAM_DEPTH);
  localparam int unsigned FILL_W = $clog2(STREAM_DEPTH + 1);
  localparam int unsigned STORE_DEPTH = N_STREAMS * STREAM_DEPTH;
  localparam int unsigned STORE_ADDR_W = width_of(STORE_DEPTH);
  localparam int unsigned PORT_DEPTH = 2;
  localparam int unsigned LEAF_DEPTH = 2;
  localparam int unsigned NODE_DEPTH = 2;
  localparam int unsigned TREE_DEPTH = width_of(N_STREAMS);
  localparam int unsigned GROUP_W = width_of(MAX_GROUP + 1);
  localparam int unsigned OPENER_W = width_of(OPENER_DEPTH);
  localparam int unsigned OUT_DEPTH = 4;

  // Time and configuration fields
  localparam int unsigned TIME_W = 40;
  localparam int unsigned STAMP_W = 20;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned DELAY_W = 20;
  localparam int unsigned LIMIT_W = 20;
  localparam int unsigned TICK_W = 8;
  localparam int unsigned POLICY_W = 2;
  localparam int unsigned SYNC_HI_W = TIME_W - 32;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned SIZE_W = 8;
  localparam int unsigned MEMBER_W = 32;

  // Longest wait in cycles from a port take to the region write
  localparam int unsigned P_WAIT = PORT_DEPTH * N_STREAMS + 8;

  // Record latency bound, fixed part in cycles
  localparam int unsigned LAT_FIXED = P_WAIT + 2 * TREE_DEPTH + 16;

  // Single fields at the input ports (Thyone-PET output record)
  localparam int unsigned AXIS_IN_W = 128;
  localparam int unsigned POS_W = 16;
  localparam int unsigned DOI_W = 6;
  localparam int unsigned ENERGY_W = 20;
  localparam int unsigned IN_POS_X_LSB = 0;
  localparam int unsigned IN_POS_Y_LSB = 16;
  localparam int unsigned IN_TIME_LSB = 32;
  localparam int unsigned IN_TIME_VALID = 52;
  localparam int unsigned IN_DOI_LSB = 54;
  localparam int unsigned IN_ENERGY_LSB = 68;

  // Coincidence record, one beat
  localparam int unsigned AXIS_OUT_W = 256;
  localparam int unsigned MODULE_W = 6;
  localparam int unsigned DT_W = 20;
  localparam int unsigned REC_TIME_W = 32;
  localparam int unsigned REC_TIME_LSB = 0;
  localparam int unsigned REC_MODULE_A_LSB = 32;
  localparam int unsigned REC_MODULE_B_LSB = 38;
  localparam int unsigned REC_DT_LSB = 44;
  localparam int unsigned REC_KIND = 64;
  localparam int unsigned REC_SIZE_LSB = 65;
  localparam int unsigned REC_A_LSB = 80;
  localparam int unsigned REC_B_LSB = 144;
  localparam int unsigned REC_SIDE_W = 64;

  // Position, DOI and energy of one single
  typedef struct packed {
    logic [ENERGY_W-1:0] energy;
    logic [DOI_W-1:0]    doi;
    logic [POS_W-1:0]    pos_y;
    logic [POS_W-1:0]    pos_x;
  } payload_t;

  localparam int unsigned PAYLOAD_W = $bits(payload_t);

  // Merge key
  typedef struct packed {
    logic [TIME_W-1:0]   time_ext;
    logic [STREAM_W-1:0] stream;
    logic [SLOT_W-1:0]   slot;
  } key_t;

  // Merged single
  typedef struct packed {
    logic [TIME_W-1:0]   time_ext;
    logic [STREAM_W-1:0] stream;
    payload_t            payload;
  } single_t;

  typedef enum logic [POLICY_W-1:0] {
    POLICY_KILL      = 2'd0,
    POLICY_ALL_PAIRS = 2'd1,
    POLICY_HIGHEST   = 2'd2
  } policy_e;

  localparam logic KIND_PROMPT = 1'b0;
  localparam logic KIND_DELAYED = 1'b1;

  // Verdict of a granted single
  typedef enum logic [2:0] {
    VERDICT_STORED  = 3'd0,
    VERDICT_NO_TIME = 3'd1,
    VERDICT_LATE    = 3'd2,
    VERDICT_EARLY   = 3'd3,
    VERDICT_ORDER   = 3'd4,
    VERDICT_ENERGY  = 3'd5,
    VERDICT_REGION  = 3'd6
  } verdict_e;

  // Register reset values
  localparam logic [WINDOW_W-1:0] RESET_WINDOW = 16'd256;
  localparam logic [DELAY_W-1:0] RESET_DELAY = 20'd2048;
  localparam logic [LIMIT_W-1:0] RESET_LATE_LIMIT = 20'h40000;
  localparam logic [LIMIT_W-1:0] RESET_LEAD = 20'h01000;
  localparam logic [TICK_W-1:0] RESET_TICK = 8'd128;
  localparam logic [ENERGY_W-1:0] RESET_E_HIGH = 20'hFFFFF;
  localparam logic [31:0] ID_VALUE = 32'h5448_4331;

  // APB register map (byte offsets)
  localparam int unsigned APB_ADDR_W = 12;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_WINDOW = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_DELAY = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_POLICY = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_LATE_LIMIT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_LEAD = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_TICK = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_E_LOW = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_E_HIGH = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_SYNC_LO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_SYNC_HI = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TAKEN = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP_BUFFER = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP_REGION = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP_DISABLED = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_LATE = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_EARLY = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ORDER = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_NO_TIME = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ENERGY = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_MERGED = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_MEMBERS = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_LONE = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PAIRS = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_MULTIPLES = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_OVERFLOW = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REFUSED = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PROMPT_RECORDS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DELAYED_LONE = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DELAYED_PAIRS = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DELAYED_MULTIPLES = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DELAYED_OVERFLOW = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DELAYED_REFUSED = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DELAYED_RECORDS = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_SNAP_HELD = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] REG_SNAP_OPEN_MEMBERS = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_SNAP_NOW_LO = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_SNAP_NOW_HI = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_STORED_BASE = 12'h400;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROPPED_BASE = 12'h500;
  localparam logic [APB_ADDR_W-1:0] REG_ACCEPT_BASE = 12'h800;

  // Global counters in register order, from CNT_TAKEN
  typedef enum logic [4:0] {
    CNT_TAKEN             = 5'd0,
    CNT_DROP_BUFFER       = 5'd1,
    CNT_DROP_REGION       = 5'd2,
    CNT_DROP_DISABLED     = 5'd3,
    CNT_LATE              = 5'd4,
    CNT_EARLY             = 5'd5,
    CNT_ORDER             = 5'd6,
    CNT_NO_TIME           = 5'd7,
    CNT_ENERGY            = 5'd8,
    CNT_MERGED            = 5'd9,
    CNT_MEMBERS           = 5'd10,
    CNT_LONE              = 5'd11,
    CNT_PAIRS             = 5'd12,
    CNT_MULTIPLES         = 5'd13,
    CNT_OVERFLOW          = 5'd14,
    CNT_REFUSED           = 5'd15,
    CNT_PROMPT_RECORDS    = 5'd16,
    CNT_DELAYED_LONE      = 5'd17,
    CNT_DELAYED_PAIRS     = 5'd18,
    CNT_DELAYED_MULTIPLES = 5'd19,
    CNT_DELAYED_OVERFLOW  = 5'd20,
    CNT_DELAYED_REFUSED   = 5'd21,
    CNT_DELAYED_RECORDS   = 5'd22
  } counter_e;

  localparam int unsigned N_COUNTERS = 23;

  // CTRL and STATUS fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_SNAPSHOT = 1;
  localparam int unsigned STATUS_IDLE = 0;
  localparam int unsigned STATUS_ENABLED = 1;
  localparam int unsigned STATUS_SYNC_IGNORED = 2;
  localparam int unsigned STATUS_REFUSED_DELAY = 8;
  localparam int unsigned STATUS_REFUSED_OPENER = 9;
  localparam int unsigned STATUS_REFUSED_LIMITS = 10;
  localparam int unsigned STATUS_REFUSED_TICK = 11;
  localparam int unsigned STATUS_REFUSED_POLICY = 12;

  // PARAM fields
  localparam int unsigned PARAM_N_STREAMS_LSB = 0;
  localparam int unsigned PARAM_STREAM_DEPTH_LSB = 8;
  localparam int unsigned PARAM_MAX_GROUP_LSB = 16;
  localparam int unsigned PARAM_OPENER_DEPTH_LSB = 24;

endpackage
