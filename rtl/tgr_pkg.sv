// Tangara-ROC shared types

package tgr_pkg;

  // Every unit imports the whole package and uses a part of it, so unused
  // constants are expected here.
  /* verilator lint_off UNUSEDPARAM */

  // Sizes
  // The formal build defines TGR_SMALL to shrink the buffer, the ring and
  // the held ring so that proofs run at four groups of eight entries.
`ifdef TGR_SMALL
  localparam int BANK_ROWS = 2;
  localparam int RING_SLOTS = 8;
  localparam int HELD_ROWS = 8;
`else
  localparam int BANK_ROWS = 1024;
  localparam int RING_SLOTS = 512;
  localparam int HELD_ROWS = 128;
`endif

  localparam int NUM_PORTS = 8;
  localparam int NUM_GROUPS = 4;
  localparam int GROUP_W = 2;
  localparam int NUM_BANKS = 4;
  localparam int BANK_W = 2;
  localparam int BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int GROUP_ENTRIES = NUM_BANKS * BANK_ROWS;
  localparam int ENTRY_W = BANK_ROW_W + BANK_W;
  localparam int COUNT_W = ENTRY_W + 1;
  localparam int SEQ_W = $clog2(RING_SLOTS);
  localparam int HELD_W = $clog2(HELD_ROWS);
  localparam int GRANTS = 4;

  // Crossing time
  localparam int BCID_W = 9;
  localparam int AGE_W = 10;
  localparam int EPOCHS = 4;
  localparam int LAT_W = 9;
  localparam int LAT_MIN = 16;
  localparam int LAT_MAX = 500;
  localparam int LAT_RESET = 500;
  localparam int WIN_W = 3;
  localparam int WIN_MAX = 4;
  localparam int WIN_RESET = 4;
  localparam int REFS_W = 3;
  localparam int CROSSING_CYCLES = 12;

  // Triggers and events
  localparam int TAG_W = 5;
  localparam int L1ID_W = 16;
  localparam int LOST_W = 8;
  localparam int TQ_DEPTH = 32;
  localparam int SKIP_DEPTH = 32;
  localparam int TSN_W = 6;
  localparam int NUM_WALKS = 4;
  localparam int WALK_W = 2;
  localparam int OFFSET_W = 2;
  localparam int HIT_BUF = 16;
  localparam int HITS_W = 16;

  // Queues between units
  localparam int STREAM_DEPTH = 4;
  localparam int CLOSE_DEPTH = 8;
  localparam int POOL_DEPTH = 8;

  // Link word, extended Hamming code of one entry index
  function automatic int secded_check_bits(int data_bits);
    int parity = 1;
    while ((1 << parity) < data_bits + parity + 1) parity++;
    return parity + 1;
  endfunction

  localparam int LINK_CHECK_W = secded_check_bits(ENTRY_W);
  localparam int LINK_W = ENTRY_W + LINK_CHECK_W;

  // Lane
  localparam int BLOCK_CYCLES = 6;
  localparam int SERVICE_SPACING = 32;
  localparam logic [7:0] BT_IDLE = 8'h1E;
  localparam logic [7:0] BT_HEADER = 8'h78;
  localparam logic [7:0] BT_TRAILER = 8'hE1;
  localparam logic [7:0] BT_SERVICE = 8'h4B;
  localparam logic [1:0] SYNC_DATA = 2'b10;
  localparam logic [1:0] SYNC_CTRL = 2'b01;
  localparam logic [7:0] SVC_READBACK = 8'h01;
  localparam logic [7:0] SVC_MONITOR = 8'h02;

  // Region record, 70 bits
  // The fine time sits above the release 1.0 fields, so a 62-bit record
  // zero-extended is a record with fine time 0.
  localparam int ADDR_W = 13;
  localparam int PIXELS = 8;
  localparam int TOT_W = 4;
  localparam int FINE_W = 8;
  localparam int REC_W = FINE_W + ADDR_W + PIXELS + PIXELS * TOT_W + BCID_W;

  typedef struct packed {
    logic [FINE_W-1:0] fine;
    logic [ADDR_W-1:0] addr;
    logic [PIXELS-1:0] hitmap;
    logic [PIXELS-1:0][TOT_W-1:0] tot;
    logic [BCID_W-1:0] stamp;
  } rec_t;

  // Stored entry, 61 of the 64 bits of a buffer word
  // The stamp is not stored: the sublist of an entry names its crossing.
  localparam int HIT_W = ADDR_W + PIXELS + PIXELS * TOT_W + FINE_W;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [PIXELS-1:0] hitmap;
    logic [PIXELS-1:0][TOT_W-1:0] tot;
    logic [FINE_W-1:0] fine;
  } hit_t;

  // Fine time and time gate
  // A hit time is {offset, fine}, 0 to 1,023 for a window of four crossings.
  // The gate end is taken in one more bit, so it reaches 2,047.
  localparam int TIME_W = OFFSET_W + FINE_W;
  localparam int GATE_W = TIME_W + 1;
  localparam int GATE_START_MAX = 1023;
  localparam int GATE_LENGTH_MIN = 1;
  localparam int GATE_LENGTH_MAX = 1024;
  localparam int GATE_LENGTH_RESET = 1024;

  // Gated hits dropped in one cycle, one per group
  localparam int GATED_COUNT_W = $clog2(NUM_GROUPS + 1);

  // Programmed or active fine-time settings
  typedef struct packed {
    logic send;
    logic gate;
    logic [TIME_W-1:0] start;
    logic [GATE_W-1:0] length;
  } fine_cfg_t;

  // Gate of one event, end exclusive
  typedef struct packed {
    logic on;
    logic [TIME_W-1:0] start;
    logic [GATE_W-1:0] stop;
  } gate_t;

  // Fast commands
  typedef enum logic [2:0] {
    FC_NOP  = 3'd0,
    FC_TRIG = 3'd1,
    FC_BCR  = 3'd2,
    FC_ECR  = 3'd3,
    FC_CAL  = 3'd4
  } fc_cmd_e;

  // Crossing state seen by the ingress
  typedef struct packed {
    logic valid;
    logic full;
    logic [BCID_W-1:0] end_bcid;
    logic [AGE_W-1:0] end_age;
  } epoch_t;

  // Ingress to alloc, one stream per group
  typedef struct packed {
    logic is_close;
    logic [SEQ_W-1:0] seq;
    hit_t hit;
  } stream_item_t;

  // Alloc to bucket
  typedef struct packed {
    logic is_decide;
    logic [SEQ_W-1:0] seq;
    logic [ENTRY_W-1:0] entry;
  } bucket_op_t;

  // Sublist of one crossing in one group
  typedef struct packed {
    logic [ENTRY_W-1:0] head;
    logic [ENTRY_W-1:0] tail;
    logic [COUNT_W-1:0] count;
  } list_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    list_t list;
  } decide_t;

  // Held ring row, one per group
  typedef struct packed {
    logic  truncated;
    list_t list;
  } held_t;

  // Trigger to walk
  typedef struct packed {
    logic [HELD_W-1:0] first_row;
    logic [WIN_W-1:0]  window;
    gate_t             gate;
  } walk_desc_t;

  // Walk to expire, in issue order
  typedef struct packed {
    logic is_trunc;
    logic [HELD_W-1:0] row;
    logic [GROUP_W-1:0] group;
    logic [ENTRY_W-1:0] tail;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] leaked;
  } walk_msg_t;

  // Trigger to event builder, in trigger order
  typedef struct packed {
    logic skipped;
    logic [TAG_W-1:0] tag;
    logic [BCID_W-1:0] bcid;
    logic [L1ID_W-1:0] l1id;
    logic [WIN_W-1:0] window;
    logic [LOST_W-1:0] lost;
    logic send;
    logic gate;
  } event_desc_t;

  // Walk to event builder, hits inside the gate only
  typedef struct packed {
    logic [WALK_W-1:0] slot;
    logic [OFFSET_W-1:0] offset;
    hit_t hit;
  } walk_hit_t;

  // Event builder to encoder
  typedef enum logic [1:0] {
    ITEM_HEADER  = 2'd0,
    ITEM_HIT     = 2'd1,
    ITEM_TRAILER = 2'd2
  } item_kind_e;

  typedef struct packed {
    logic [HITS_W-1:0] hits;
    logic truncated;
    logic corrected;
    logic [TAG_W-1:0] tag;
  } trailer_t;

  typedef struct packed {
    item_kind_e kind;
    event_desc_t header;
    logic [OFFSET_W-1:0] offset;
    hit_t hit;
    trailer_t trailer;
  } evb_item_t;

  // Encoder to lane
  typedef struct packed {
    logic ctrl;
    logic [63:0] payload;
  } lane_word_t;

  // Register file to lane
  typedef struct packed {
    logic [7:0]  kind;
    logic [15:0] addr;
    logic [31:0] value;
  } service_t;

  // Configuration from the register file
  typedef struct packed {
    logic [LAT_W-1:0] latency;
    logic [WIN_W-1:0] window;
    logic [8:0] cal_delay;
    logic [TAG_W-1:0] cal_tag;
    logic prbs;
    logic monitor;
    logic [15:0] monitor_period;
    fine_cfg_t fine;
  } config_t;

  // Counter increments into the register file
  typedef struct packed {
    logic [4:0] lost_hits;
    logic [3:0] late_hits;
    logic trig_lost;
    logic skipped;
    logic event_sent;
    logic [2:0] corrected;
    logic [2:0] uncorrectable;
    logic [COUNT_W+1:0] leaked;
    logic truncated;
    logic [1:0] scrub;
    logic [GATED_COUNT_W-1:0] gated;
  } counter_inc_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
