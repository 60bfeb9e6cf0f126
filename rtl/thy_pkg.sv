// Thyone-PET shared definitions

`ifndef THY_CH_SIDE
`define THY_CH_SIDE 8
`endif
`ifndef THY_GRID
`define THY_GRID 32
`endif
`ifndef THY_WIN
`define THY_WIN 7
`endif
`ifndef THY_DOI_BINS
`define THY_DOI_BINS 4
`endif

package thy_pkg;

  // Build parameters
  localparam int unsigned CH_SIDE = `THY_CH_SIDE;
  localparam int unsigned GRID = `THY_GRID;
  localparam int unsigned WIN = `THY_WIN;
  localparam int unsigned DOI_BINS = `THY_DOI_BINS;
  localparam int unsigned K_MAX = 16;
  localparam int unsigned QUEUE_EVENTS = 16;
  localparam int unsigned CREDITS = 4;

  // Clamp a width to at least one bit
  function automatic int unsigned width_of(input int unsigned count);
    return (count <= 1) ? 1 : $clog2(count);
  endfunction

  function automatic int unsigned ceil_div(input int unsigned num, input int unsigned den);
    return (num + den - 1) / den;
  endfunction

  // Channel array and frame
  localparam int unsigned N_CH = CH_SIDE * CH_SIDE;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_SEL_W = $clog2(LANES);
  localparam int unsigned BEATS = ceil_div(N_CH, LANES);
  localparam int unsigned CH_W = width_of(N_CH);
  localparam int unsigned SIDE_W = width_of(CH_SIDE);
  localparam int unsigned BEAT_W = width_of(BEATS);
  localparam int unsigned CHARGE_W = 12;
  localparam int unsigned STAMP_W = 20;
  localparam int unsigned PED_W = 12;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned SKEW_W = 16;
  localparam int unsigned OFFSET_W = 16;
  localparam int unsigned CHNUM_W = 8;
  localparam int unsigned ESUM_W = CHARGE_W + CH_W;
  localparam int unsigned ENERGY_FIELD_W = 20;
  localparam int unsigned SATCNT_W = 8;

  // Queue
  localparam int unsigned SLOT_W = width_of(QUEUE_EVENTS);
  localparam int unsigned LEVEL_W = $clog2(QUEUE_EVENTS + 1);

  // Normalization
  localparam int unsigned U8_W = 8;
  localparam int unsigned RECIP_W = 17;
  localparam int unsigned SEED_IDX_W = 7;
  localparam int unsigned CELL_W = 6;
  localparam int unsigned CORR_CELLS = 64 * 64;

  // Library
  localparam int unsigned PAT_W = U8_W * N_CH;
  localparam int unsigned BANK_W = 256;
  localparam int unsigned BANK_BYTES = BANK_W / 8;
  localparam int unsigned LIB_BANKS = ceil_div(PAT_W, BANK_W);
  localparam int unsigned LIB_DEPTH = GRID * GRID * DOI_BINS;
  localparam int unsigned TILE_DEPTH = 256;
  localparam int unsigned LIB_TILES = ceil_div(LIB_DEPTH, TILE_DEPTH);
  localparam int unsigned IDX_W = width_of(LIB_DEPTH);
  localparam int unsigned GRID_W = width_of(GRID);
  localparam int unsigned DOI_W = width_of(DOI_BINS);
  localparam int unsigned PAT_BYTES = PAT_W / 8;
  localparam int unsigned PAT_STRIDE = 1 << $clog2(PAT_BYTES);
  localparam int unsigned PAT_WORDS = PAT_BYTES / 8 + ((PAT_BYTES % 8) != 0 ? 1 : 0);

  // Search
  localparam int unsigned PASS_LEN = WIN * WIN * DOI_BINS;
  localparam int unsigned WIN_HALF = WIN / 2;
  localparam int unsigned SQ_W = 16;
  localparam int unsigned DIST_W = 17 + $clog2(N_CH);
  localparam int unsigned KEY_W = DIST_W + IDX_W;
  localparam int unsigned KCODE_W = 3;
  localparam int unsigned KLOG_MAX = 4;
  localparam int unsigned TREE_LEVELS = $clog2(N_CH);
  localparam int unsigned TREE_STAGES = (TREE_LEVELS + 1) / 2;

  // Result formats
  localparam int unsigned POS_W = 16;
  localparam int unsigned POS_FRAC_W = 8;
  localparam int unsigned DOI_MEAN_W = 6;
  localparam int unsigned DOI_FRAC_W = 4;
  localparam int unsigned QUALITY_FIELD_W = 25;
  localparam int unsigned NEAREST_FIELD_W = 14;
  localparam int unsigned PITCH_Q = 26214;
  localparam int unsigned PITCH_FRAC_W = 14;

  // Time
  localparam int unsigned KEY_COUNT_W = $clog2(LANES + 1);

  // Fixed schedule in cycles
  localparam int unsigned LAT_CAL = 3;
  localparam int unsigned LAT_VERDICT = 5;
  localparam int unsigned LAT_HEAD = 7;
  localparam int unsigned NORM_LANES = 16;
  localparam int unsigned NORM_STEPS = ceil_div(N_CH, NORM_LANES);
  localparam int unsigned LAT_NORM_BASE = 7;
  localparam int unsigned LAT_NORM = LAT_NORM_BASE + NORM_STEPS;
  localparam int unsigned LAT_COARSE = 3;
  localparam int unsigned LAT_REF = 4;
  localparam int unsigned LAT_DIST = 1 + TREE_STAGES;
  localparam int unsigned LAT_DECIDE = 2;
  localparam int unsigned LAT_RESULT = 2;
  localparam int unsigned LAT_OUT = 1;
  localparam int unsigned SCHED_P = LAT_HEAD + LAT_NORM + LAT_COARSE;
  localparam int unsigned SCHED_G = LAT_REF + LAT_DIST + LAT_DECIDE;
  localparam int unsigned SCHED_TAIL = LAT_RESULT + LAT_OUT;
  localparam int unsigned SCHED_L1 = SCHED_P + PASS_LEN - 1 + SCHED_G + SCHED_TAIL;
  localparam int unsigned SCHED_II = PASS_LEN + SCHED_G;
  localparam int unsigned LAUNCH_TO_WRITE = PASS_LEN - 1 + SCHED_G + LAT_RESULT;
  localparam int unsigned REPASS_MAX = (WIN * WIN - (WIN - WIN_HALF) * (WIN - WIN_HALF)) * DOI_BINS;

  // Table load port
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 24;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned TBL_IDX_W = 16;
  localparam int unsigned TBL_DATA_W = 64;
  localparam logic [AXI_ADDR_W-1:0] REGION_LIB = 24'h00_0000;
  localparam logic [AXI_ADDR_W-1:0] REGION_CORR = 24'h40_0000;
  localparam logic [AXI_ADDR_W-1:0] REGION_OFFSET = 24'h50_0000;
  localparam logic [AXI_ADDR_W-1:0] REGION_CHAN = 24'h60_0000;
  localparam int unsigned TBL_READ_LAT = 2;

  typedef enum logic [1:0] {
    TBL_CHAN   = 2'd0,
    TBL_CORR   = 2'd1,
    TBL_OFFSET = 2'd2
  } tbl_region_e;

  // Stream widths at the ports
  localparam int unsigned AXIS_W = 128;
  localparam int unsigned AXIS_LANE_W = AXIS_W / LANES;
  localparam int unsigned TUSER_W = 12;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned APB_PROT_W = 3;

  // Per-pattern tags carried from coarse to knn
  typedef struct packed {
    logic [IDX_W-1:0]   index;
    logic [GRID_W-1:0]  gx;
    logic [GRID_W-1:0]  gy;
    logic [DOI_W-1:0]   doi;
    logic [GRID_W-1:0]  origin_x;
    logic [GRID_W-1:0]  origin_y;
    logic               first_event;
    logic               first_pass;
    logic               last_pass;
    logic               pass;
    logic [KCODE_W-1:0] kcode;
  } thy_tag_t;

  // Configuration sampled at a frame's first beat
  typedef struct packed {
    logic [KCODE_W-1:0]        kcode;
    logic [ENERGY_FIELD_W-1:0] e_low;
    logic [ENERGY_FIELD_W-1:0] e_high;
  } thy_evcfg_t;

  // Output record fields
  localparam int unsigned REC_POS_X_LSB = 0;
  localparam int unsigned REC_POS_Y_LSB = 16;
  localparam int unsigned REC_TIME_LSB = 32;
  localparam int unsigned REC_TIME_VALID = 52;
  localparam int unsigned REC_RECENTERED = 53;
  localparam int unsigned REC_DOI_LSB = 54;
  localparam int unsigned REC_SATCNT_LSB = 60;
  localparam int unsigned REC_ENERGY_LSB = 68;
  localparam int unsigned REC_NEAREST_LSB = 88;
  localparam int unsigned REC_QUALITY_LSB = 102;

  typedef struct packed {
    logic                       reserved;
    logic [QUALITY_FIELD_W-1:0] quality;
    logic [NEAREST_FIELD_W-1:0] nearest;
    logic [ENERGY_FIELD_W-1:0]  energy;
    logic [SATCNT_W-1:0]        sat_count;
    logic [DOI_MEAN_W-1:0]      doi;
    logic                       recentered;
    logic                       time_valid;
    logic [STAMP_W-1:0]         time_value;
    logic [POS_W-1:0]           pos_y;
    logic [POS_W-1:0]           pos_x;
  } thy_record_t;

  // APB register map (byte offsets)
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_K = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_E_LOW = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_E_HIGH = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_ACTIVE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ACCEPTED = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_OUTPUT = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP_FULL = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP_LOAD = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP_DISABLED = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ENERGY_REJECT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ERR_LENGTH = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ERR_TRUNC = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ERR_ORDER = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RECENTERED = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_SNAP_IN_FLIGHT = 12'h068;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5448_5931;

  localparam int unsigned PARAM_CH_SIDE_LSB = 0;
  localparam int unsigned PARAM_CH_SIDE_W = 4;
  localparam int unsigned PARAM_GRID_LSB = 4;
  localparam int unsigned PARAM_GRID_W = 6;
  localparam int unsigned PARAM_WIN_LSB = 10;
  localparam int unsigned PARAM_WIN_W = 4;
  localparam int unsigned PARAM_DOI_BINS_LSB = 14;
  localparam int unsigned PARAM_DOI_BINS_W = 3;

  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_APPLY = 1;
  localparam int unsigned CTRL_LOAD_REQ = 2;
  localparam int unsigned CTRL_SNAPSHOT = 3;

  localparam int unsigned STATUS_LOAD_READY = 0;
  localparam int unsigned STATUS_IDLE = 1;
  localparam int unsigned STATUS_ENABLED = 2;
  localparam int unsigned STATUS_LOAD_GATE = 3;
  localparam int unsigned STATUS_LEVEL_LSB = 8;
  localparam int unsigned STATUS_CREDITS_LSB = 16;

  localparam int unsigned ACTIVE_ENABLE = 0;
  localparam int unsigned ACTIVE_KCODE_LSB = 4;

  // Event counters
  localparam int unsigned COUNTERS = 11;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned COUNTER_STEP_W = 2;

endpackage
