// Top-level testbench types and settings

package tb_pkg;

  import tgr_pkg::*;

  // Draw one 32-bit word
  // A $urandom assigned straight into a target wider than 64 bits is
  // evaluated once per 32-bit word by the simulator, so it takes two words
  // from the stream. Going through this function keeps one word per draw.
  function automatic logic [31:0] draw_word();
    return $urandom;
  endfunction

  // Draw 64 bits in one step of the generator
  // The simulator merges this pair of calls into one 64-bit draw, as it did in
  // the release 1.1 bench. Keep the form, because two separate draws would
  // shift the stream of every seed.
  function automatic logic [63:0] draw_long_word();
    return {$urandom, $urandom};
  endfunction

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h004;
  localparam logic [11:0] REG_LATENCY = 12'h008;
  localparam logic [11:0] REG_WINDOW = 12'h00C;
  localparam logic [11:0] REG_CAL_DELAY = 12'h010;
  localparam logic [11:0] REG_CAL_TAG = 12'h014;
  localparam logic [11:0] REG_LANE_CTRL = 12'h018;
  localparam logic [11:0] REG_MON_PERIOD = 12'h01C;
  localparam logic [11:0] REG_READBACK = 12'h020;
  localparam logic [11:0] REG_COUNTER_CLEAR = 12'h024;
  localparam logic [11:0] REG_FINE_CTRL = 12'h028;
  localparam logic [11:0] REG_GATE_START = 12'h02C;
  localparam logic [11:0] REG_GATE_LENGTH = 12'h030;
  localparam logic [11:0] REG_LOST_HITS = 12'h040;
  localparam logic [11:0] REG_LATE_HITS = 12'h044;
  localparam logic [11:0] REG_TRIG_LOST = 12'h048;
  localparam logic [11:0] REG_SKIPPED = 12'h04C;
  localparam logic [11:0] REG_EVENTS = 12'h050;
  localparam logic [11:0] REG_CORRECTED = 12'h054;
  localparam logic [11:0] REG_UNCORRECTABLE = 12'h058;
  localparam logic [11:0] REG_LEAKED = 12'h05C;
  localparam logic [11:0] REG_TRUNCATED = 12'h060;
  localparam logic [11:0] REG_SCRUBBED = 12'h064;
  localparam logic [11:0] REG_GATED_HITS = 12'h068;

  localparam logic [31:0] ID_VALUE = 32'h5447_5231;

  // Matrix geometry
  localparam int REGIONS = 6144;
  localparam int REGIONS_PER_PORT = 768;

  // Fine-time settings after a register-file reset
  localparam fine_cfg_t FINE_RESET = '{
      send: 1'b0,
      gate: 1'b0,
      start: '0,
      length: GATE_W'(GATE_LENGTH_RESET)
  };

  // Fine times that every run draws now and then
  localparam int FINE_MAX = (1 << FINE_W) - 1;
  localparam int FINE_EDGE_EVERY = 16;

  // Crossing span of the ring
  localparam int BCID_SPAN = 512;

  // Hit buffer size of the requirements, four groups of 4,096 entries
  localparam int BUFFER_ENTRIES = 16384;

  // Lane limits
  localparam int HEADER_LATENCY_LIMIT = 120;
  localparam int WAIT_AFTER_CLOSE = 120;
  localparam int WATCHDOG_CYCLES = 40000;

  // Test settings, filled from plusargs
  string test_name = "smoke";
  int unsigned seed = 1;
  real hits_mean = 12.0;
  int drain = 64;
  int trig_spacing = 40;
  int stall_percent = 0;
  int crossings = 0;
  bit verbose = 0;
  bit service_frames = 1;
  int empty_hitmap_percent = 0;

  // Fine-time settings that start_up programs before its BCR
  fine_cfg_t fine_settings = FINE_RESET;

  // What a test permits
  bit allow_capacity_skip = 0;
  bit allow_entry_loss = 0;
  bit allow_truncation = 0;
  bit allow_corrected = 0;

  // Check tally
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  int unsigned fail_prints = 0;
  longint unsigned cycle = 0;

  // Hit as compared by the scoreboard
  // The key holds {fine, offset, addr, hitmap, ToT} from bit 62 down, with
  // the fine time zero for an event sent without it.
  typedef logic [63:0] hit_key_t;

  // Event as decoded from the lane
  class tb_lane_event;
    logic [TAG_W-1:0] tag;
    logic [BCID_W-1:0] bcid;
    logic [L1ID_W-1:0] l1id;
    int window;
    bit skipped;
    int lost;
    bit send;
    bit gate;
    int hit_count;
    bit truncated;
    bit corrected;
    logic [TAG_W-1:0] trailer_tag;
    hit_key_t hits[$];
    longint unsigned header_cycle;
    longint unsigned trailer_cycle;
  endclass

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (fail_prints < 200) begin
        $display("[%0d] FAIL %s", cycle, what);
        fail_prints++;
      end
    end
  endfunction

  function automatic void info(string what);
    $display("[%0d] %s: %s", cycle, test_name, what);
  endfunction

  // Mask the ToT of pixels that were not hit
  function automatic logic [31:0] hit_tot(rec_t rec);
    logic [31:0] tot;
    tot = rec.tot;
    for (int i = 0; i < PIXELS; i++) begin
      if (!rec.hitmap[i]) tot[4*i+:4] = 4'h0;
    end
    return tot;
  endfunction

  function automatic hit_key_t make_key(int offset, rec_t rec, bit with_fine = 0);
    logic [FINE_W-1:0] fine;
    fine = with_fine ? rec.fine : '0;
    return {1'b0, fine, offset[1:0], rec.addr, rec.hitmap, hit_tot(rec)};
  endfunction

  function automatic string key_text(hit_key_t key);
    return $sformatf(
        "off %0d addr %0d map %02h tot %08h fine %0d",
        key[54:53],
        key[52:40],
        key[39:32],
        key[31:0],
        key[62:55]
    );
  endfunction

  // Time of a hit inside its event
  function automatic int hit_time(int offset, logic [FINE_W-1:0] fine);
    return offset * (1 << FINE_W) + int'(fine);
  endfunction

  // Whether the gate of an event lets a hit through
  // The end is taken in GATE_W bits, wide enough that it never wraps.
  function automatic bit gate_passes(fine_cfg_t settings, int offset, logic [FINE_W-1:0] fine);
    int time_value;
    if (!settings.gate) return 1;
    time_value = hit_time(offset, fine);
    return time_value >= int'(settings.start) &&
        time_value < int'(settings.start) + int'(settings.length);
  endfunction

  function automatic string fine_text(fine_cfg_t settings);
    return $sformatf(
        "SEND %0d GATE %0d start %0d length %0d",
        settings.send,
        settings.gate,
        settings.start,
        settings.length
    );
  endfunction

  // Read settings
  function automatic void read_plusargs();
    int value;
    if ($value$plusargs("test=%s", test_name)) begin
    end
    if ($value$plusargs("seed=%d", value)) seed = value;
    else if ($value$plusargs("verilator+seed+%d", value)) seed = value;
    if ($value$plusargs("hits=%d", value)) hits_mean = real'(value);
    if ($value$plusargs("drain=%d", value)) drain = value;
    if ($value$plusargs("trig_spacing=%d", value)) trig_spacing = value;
    if ($value$plusargs("stall=%d", value)) stall_percent = value;
    if ($value$plusargs("crossings=%d", value)) crossings = value;
    if ($test$plusargs("verbose")) verbose = 1;
    if ($test$plusargs("no_service")) service_frames = 0;
    if ($value$plusargs("empty_hitmaps=%d", value)) empty_hitmap_percent = value;
    if ($test$plusargs("fine_send")) fine_settings.send = 1;
    if ($test$plusargs("fine_gate")) fine_settings.gate = 1;
    if ($value$plusargs("gate_start=%d", value)) fine_settings.start = TIME_W'(value);
    if ($value$plusargs("gate_length=%d", value)) fine_settings.length = GATE_W'(value);
    void'($urandom(seed));
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return $urandom_range(high, low);
  endfunction

  // Draw a Poisson count
  function automatic int poisson(real mean);
    real limit;
    real product;
    int  count;
    if (mean <= 0.0) return 0;
    limit   = $exp(-mean);
    product = 1.0;
    count   = -1;
    do begin
      count++;
      product = product * (real'($urandom) / 4294967296.0);
    end while (product > limit);
    return count;
  endfunction

endpackage
