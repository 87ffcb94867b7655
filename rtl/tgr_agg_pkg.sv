// Bonded lane types

package tgr_agg_pkg;

  // Every unit of tgr_agg imports the whole package and uses a part of it,
  // so unused constants are expected here.
  /* verilator lint_off UNUSEDPARAM */

  // Sizes
  localparam int NUM_SOURCES = 4;
  localparam int SOURCE_W = 2;
  localparam int NUM_LANES = 4;
  localparam int LANE_W = 2;
  localparam int SRC_DEPTH = 32;
  localparam int SRC_LEVEL_W = $clog2(SRC_DEPTH + 1);
  localparam int PAYLOAD_W = 64;
  localparam int BLOCK_W = PAYLOAD_W + 2;
  localparam int BLOCK_CYCLES = 6;
  localparam int MAX_SKEW = 7;

  // Lane scrambler and PRBS generator
  localparam int SCRAMBLER_W = 58;
  localparam int SCRAMBLER_TAP = 39;
  localparam int PRBS_W = 31;
  localparam int PRBS_TAP = 28;

  // Sync headers
  localparam logic [1:0] SYNC_DATA = 2'b10;
  localparam logic [1:0] SYNC_CTRL = 2'b01;

  // Block types in P[7:0]
  localparam logic [7:0] BT_IDLE = 8'h1E;
  localparam logic [7:0] BT_HEADER = 8'h78;
  localparam logic [7:0] BT_TRAILER = 8'hE1;
  localparam logic [7:0] BT_SERVICE = 8'h4B;
  localparam logic [7:0] BT_MARKER = 8'h2D;
  localparam logic [7:0] BT_ABORT = 8'h55;
  localparam int TYPE_W = 8;

  // Source field written by tgr_agg_src
  localparam int HEADER_SOURCE_LSB = 50;
  localparam int SERVICE_SOURCE_LSB = 14;

  // Marker payload
  localparam int MARKER_LANE_LSB = 8;
  localparam int MARKER_LANES_LSB = 10;
  localparam int MARKER_LAST_BIT = 12;
  localparam int MARKER_COUNT_LSB = 16;
  localparam int MARKER_COUNT_W = 16;
  localparam int MARKER_PATTERN_LSB = 32;
  localparam int MARKER_PATTERN_W = 32;
  // The top six bits are set so that an idle descrambled after a history
  // mismatch, whose bits 58 to 63 are always right, never reads as a marker.
  localparam logic [MARKER_PATTERN_W-1:0] MARKER_PATTERN = 32'hA6C3_5A93;

  // Abort payload
  localparam int ABORT_SOURCE_LSB = 8;
  localparam int ABORT_REASON_LSB = 10;
  localparam int ABORT_REASON_W = 2;
  localparam logic [ABORT_REASON_W-1:0] ABORT_PROTOCOL = 2'd1;
  localparam logic [ABORT_REASON_W-1:0] ABORT_SOURCE_RESET = 2'd2;

  // Register word addresses, byte offsets as on the instance
  localparam int AGG_ADDR_W = 12;
  localparam logic [AGG_ADDR_W-1:0] AGG_REG_ID = 12'h000;
  localparam logic [AGG_ADDR_W-1:0] AGG_REG_STATUS = 12'h004;
  localparam logic [AGG_ADDR_W-1:0] AGG_REG_MODE = 12'h008;
  localparam logic [AGG_ADDR_W-1:0] AGG_REG_AM_PERIOD = 12'h00C;
  localparam logic [AGG_ADDR_W-1:0] AGG_REG_START_LEVEL = 12'h010;
  localparam logic [AGG_ADDR_W-1:0] AGG_REG_COUNTER_CLEAR = 12'h024;
  localparam logic [AGG_ADDR_W-1:0] AGG_REG_FRAMES0 = 12'h040;
  localparam logic [AGG_ADDR_W-1:0] AGG_REG_PROTO_ERRORS0 = 12'h050;
  localparam logic [AGG_ADDR_W-1:0] AGG_REG_ABORTS = 12'h060;
  localparam logic [AGG_ADDR_W-1:0] AGG_REG_MARKER_ROUNDS = 12'h064;
  localparam logic [AGG_ADDR_W-1:0] AGG_REG_SCRUBBED = 12'h068;

  // Register values
  localparam logic [31:0] AGG_ID_VALUE = 32'h5447_5241;
  localparam int AM_PERIOD_W = 16;
  localparam int AM_PERIOD_MIN = 16;
  localparam int AM_PERIOD_MAX = 65535;
  localparam int AM_PERIOD_RESET = 1024;
  localparam int START_LEVEL_MIN = 1;
  localparam int START_LEVEL_MAX = SRC_DEPTH;
  localparam int START_LEVEL_RESET = 8;
  localparam int COUNTER_W = 32;

  // STATUS bits
  localparam int STATUS_BONDED_BIT = 0;
  localparam int STATUS_LANES_LSB = 1;
  localparam int STATUS_CHANGE_BIT = 3;
  localparam int STATUS_RAW_LSB = 4;
  localparam int STATUS_LANE_ON_LSB = 8;
  localparam int STATUS_PRBS_BIT = 12;

  // MODE bits
  localparam int MODE_BONDED_BIT = 0;
  localparam int MODE_LANES_LSB = 1;
  localparam int MODE_PRBS_BIT = 3;
  localparam int MODE_W = 4;

  // Address field of tgr_quad above the 12 bits of one register file
  localparam int QUAD_ADDR_W = 15;
  localparam int QUAD_SELECT_W = 3;
  localparam logic [QUAD_SELECT_W-1:0] QUAD_SELECT_AGG = 3'd4;

  // Number of bonded lanes
  typedef enum logic [1:0] {
    LANES_1 = 2'd0,
    LANES_2 = 2'd1,
    LANES_4 = 2'd2
  } lanes_e;

  // Lane mode, as written to MODE and as in force
  typedef struct packed {
    logic   prbs;
    lanes_e lanes;
    logic   bonded;
  } agg_mode_t;

  // One 66-bit block, laid out as on the lane
  typedef struct packed {
    logic [PAYLOAD_W-1:0] payload;
    logic [1:0]           sync;
  } block_t;

  // Frame block, source FIFO head and merged stream
  typedef struct packed {
    logic [SOURCE_W-1:0] source;
    logic                last;
    logic                is_abort;
    block_t              block;
  } frame_block_t;

  // Block on the independent path of a source
  typedef struct packed {
    logic   raw;
    block_t block;
  } ind_block_t;

  // Fate of a scrambled source block
  typedef enum logic [1:0] {
    SCR_LANE = 2'd0,
    SCR_HOLD = 2'd1,
    SCR_DROP = 2'd2
  } scr_route_e;

  // Lane command from the mode controller to tgr_agg_bond
  typedef enum logic [2:0] {
    CMD_BOND     = 3'd0,
    CMD_RESIZE   = 3'd1,
    CMD_UNBOND   = 3'd2,
    CMD_PRBS_ON  = 3'd3,
    CMD_PRBS_OFF = 3'd4
  } bond_cmd_e;

  typedef struct packed {
    bond_cmd_e cmd;
    lanes_e    lanes;
  } bond_cmd_t;

  // Lane state reported by tgr_agg_bond
  typedef struct packed {
    agg_mode_t            mode;
    logic [NUM_LANES-1:0] lane_on;
  } bond_state_t;

  // Configuration from the register file
  typedef struct packed {
    agg_mode_t              mode;
    logic [AM_PERIOD_W-1:0] am_period;
    logic [SRC_LEVEL_W-1:0] start_level;
  } agg_config_t;

  // Status into the register file
  typedef struct packed {
    agg_mode_t              mode;
    logic                   change;
    logic [NUM_SOURCES-1:0] raw;
    logic [NUM_LANES-1:0]   lane_on;
  } agg_status_t;

  // Counter increments into the register file
  typedef struct packed {
    logic [NUM_SOURCES-1:0] frame_sent;
    logic [NUM_SOURCES-1:0] proto_error;
    logic                   abort_sent;
    logic                   marker_round;
    logic [1:0]             scrub;
  } agg_inc_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
