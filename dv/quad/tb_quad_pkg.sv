// Chip testbench types and shared state

package tb_quad_pkg;

  import tgr_pkg::*;
  import tb_pkg::*;
  import tb_model_pkg::*;
  import tb_scoreboard_pkg::*;

  localparam int INSTANCES = 4;

  // Boards 0 to 3 follow the chip instances, 4 to 7 the standalone ones
  localparam int BOARDS = 2 * INSTANCES;
  localparam int LANES = 4;
  localparam int BLOCK_BITS = 66;
  localparam int SCRAMBLER_BITS = 58;
  localparam int QUAD_ADDR_BITS = 15;
  localparam logic [2:0] SELECT_AGG = tgr_agg_pkg::QUAD_SELECT_AGG;

  // Lane limits of the chip
  localparam int SLOT_EFFICIENCY_PERCENT = 95;
  localparam int CHIP_WATCHDOG_CYCLES = 60000;

  typedef logic [BLOCK_BITS-1:0] block_bits_t;

  // Fine-time flags of a header
  localparam int HEADER_SEND_BIT = 52;
  localparam int HEADER_GATE_BIT = 53;

  // Pick one of two texts without padding the shorter one
  function automatic string pick(bit first, string when_set, string when_clear);
    if (first) return when_set;
    return when_clear;
  endfunction

  // Block kinds as read from a descrambled payload
  typedef enum int {
    KIND_DATA,
    KIND_IDLE,
    KIND_HEADER,
    KIND_TRAILER,
    KIND_SERVICE,
    KIND_MARKER,
    KIND_ABORT,
    KIND_OTHER
  } block_kind_e;

  function automatic block_kind_e block_kind(block_bits_t block);
    logic [63:0] payload;
    payload = block[65:2];
    if (block[1:0] == SYNC_DATA) return KIND_DATA;
    if (block[1:0] != SYNC_CTRL) return KIND_OTHER;
    case (payload[7:0])
      tgr_agg_pkg::BT_IDLE: return KIND_IDLE;
      tgr_agg_pkg::BT_HEADER: return KIND_HEADER;
      tgr_agg_pkg::BT_TRAILER: return KIND_TRAILER;
      tgr_agg_pkg::BT_SERVICE: return KIND_SERVICE;
      tgr_agg_pkg::BT_MARKER: begin
        if (payload[63:32] == tgr_agg_pkg::MARKER_PATTERN && payload[15:13] == 0) return KIND_MARKER;
        return KIND_OTHER;
      end
      tgr_agg_pkg::BT_ABORT: return payload[63:12] == 0 ? KIND_ABORT : KIND_OTHER;
      default: return KIND_OTHER;
    endcase
  endfunction

  // Descramble one payload with a lane history, P[0] first
  function automatic logic [63:0] descramble(ref logic [SCRAMBLER_BITS-1:0] history,
                                             input logic [63:0] raw);
    logic [63:0] payload;
    for (int i = 0; i < 64; i++) begin
      payload[i] = raw[i] ^ history[38] ^ history[57];
      history = {history[SCRAMBLER_BITS-2:0], raw[i]};
    end
    return payload;
  endfunction

  // Scramble one payload with a lane history, P[0] first
  function automatic logic [63:0] scramble(ref logic [SCRAMBLER_BITS-1:0] history,
                                           input logic [63:0] payload);
    logic [63:0] raw;
    for (int i = 0; i < 64; i++) begin
      raw[i]  = payload[i] ^ history[38] ^ history[57];
      history = {history[SCRAMBLER_BITS-2:0], raw[i]};
    end
    return raw;
  endfunction

  // Event frame as the scoreboards compare it
  typedef struct {
    int source;
    logic [TAG_W-1:0] tag;
    logic [L1ID_W-1:0] l1id;
    bit skipped;
    int blocks;
    int hit_count;
    longint unsigned header_cycle;
    longint unsigned delivered_cycle;
  } frame_note_t;

  // Block taken on a lane, payload descrambled
  typedef struct {
    block_bits_t block;
    block_kind_e kind;
    longint unsigned cycle;
  } take_t;

  // Lane port of each chip instance toward tgr_agg, sampled by the probes
  logic [INSTANCES-1:0] probe_valid = '0;
  logic [INSTANCES-1:0] probe_ready = '0;
  logic [INSTANCES-1:0][BLOCK_BITS-1:0] probe_block = '0;
  logic [INSTANCES-1:0] probe_raw = '0;
  logic [INSTANCES-1:0] probe_raw_req = '0;
  string probe_paths[INSTANCES];

  // Lane expectations and the blocks kept for the round view
  bit lane_must_be_off[LANES];
  longint unsigned lane_last_markers[LANES];
  bit keep_lane_takes = 0;
  take_t lane_takes[LANES][$];

  // Boards whose triggers must all produce events
  bit board_active[BOARDS];

  // Triggers whose events may be lost in a core reset of tgr_agg
  bit lossy[BOARDS][int unsigned];
  longint unsigned lossy_dropped[BOARDS];

  // Header taken on a lane, payload with the source field cleared
  typedef struct {
    logic [63:0] payload;
    longint unsigned cycle;
  } header_take_t;

  // Reference models and scoreboards, one per instance
  tb_model models[BOARDS];
  tb_scoreboard boards[BOARDS];

  // Boards holding the events that were in flight when an instance was reset
  tb_scoreboard drain_boards[BOARDS][$];

  // Headers taken on the lanes and not yet delivered, per source
  header_take_t header_takes[BOARDS][$];
  longint unsigned headers_taken[BOARDS];

  // Service blocks taken on the lanes and not yet delivered, per source
  header_take_t service_takes[BOARDS][$];
  longint unsigned service_misses = 0;

  // Mode in force in tgr_agg as the bench follows it
  // FORCE_UNSURE stands for any mode at up to the N that the bench holds for it.
  typedef enum int {
    FORCE_UNSURE,
    FORCE_INDEPENDENT,
    FORCE_BONDED,
    FORCE_PRBS,
    FORCE_ENTER,
    FORCE_LEAVE,
    FORCE_RESIZE,
    FORCE_PRBS_ON,
    FORCE_PRBS_OFF,
    FORCE_RECOVERY_BONDED,
    FORCE_RECOVERY_INDEPENDENT
  } force_e;

  // Service frames of an instance that a register-file reset can leave in flight
  // The raw path is the instance lane and the input stage at two frames
  // each, the source FIFO and the frame taken from the FIFO heads. Bonded at
  // N lanes adds the 4 frames that wait for a frame round and one in each
  // lane register.
  localparam int HELD_INDEPENDENT = 3;
  localparam int HELD_RAW_PATH = 2 + 2 + tgr_agg_pkg::SRC_DEPTH + 1;
  localparam int HELD_ENTER = HELD_RAW_PATH + 1;
  localparam int HELD_PRBS_OFF = HELD_RAW_PATH + 4;
  localparam int HELD_BONDED_BASE = HELD_RAW_PATH + 4;
  localparam int HELD_RECOVERY_INDEPENDENT = 5;

  function automatic int held_frames_bound(force_e state, int lanes);
    case (state)
      FORCE_INDEPENDENT: return HELD_INDEPENDENT;
      FORCE_PRBS, FORCE_RECOVERY_BONDED: return HELD_RAW_PATH;
      FORCE_ENTER: return HELD_ENTER;
      FORCE_PRBS_OFF: return HELD_PRBS_OFF;
      FORCE_RECOVERY_INDEPENDENT: return HELD_RECOVERY_INDEPENDENT;
      default: return HELD_BONDED_BASE + lanes;
    endcase
  endfunction

  // Frames delivered per source
  bit keep_frames = 0;
  frame_note_t frame_log[BOARDS][$];
  longint unsigned events_delivered[BOARDS];
  longint unsigned service_delivered[BOARDS];
  longint unsigned late_events[BOARDS];
  longint unsigned fine_hits[BOARDS];
  longint unsigned empty_hits[BOARDS];
  longint unsigned header_misses = 0;

  // Fresh models and boards
  function automatic void make_models();
    for (int k = 0; k < BOARDS; k++) begin
      models[k] = new();

      // The bench sets the bound of a chip instance from the mode in force
      models[k].lane_frames =
          k < INSTANCES ? held_frames_bound(FORCE_UNSURE, LANES) : LANE_FRAMES_RAW;
      boards[k] = new(models[k]);
      boards[k].monitor_allowed = 0;
      drain_boards[k].delete();
      header_takes[k].delete();
      service_takes[k].delete();
      headers_taken[k] = 0;
      frame_log[k].delete();
      events_delivered[k] = 0;
      service_delivered[k] = 0;
      late_events[k] = 0;
      lossy[k].delete();
      lossy_dropped[k] = 0;
      cut_events[k] = 0;
      fine_hits[k] = 0;
      empty_hits[k] = 0;
      board_active[k] = k < INSTANCES;
    end
    for (int l = 0; l < LANES; l++) begin
      lane_must_be_off[l] = 0;
      lane_last_markers[l] = 0;
      lane_takes[l].delete();
    end
  endfunction

  // Mark the events of a source that may vanish in a core reset of tgr_agg
  // An instance sends an event only after its window has closed, so only
  // those events can be inside tgr_agg or on their way through the instance.
  function automatic void mark_lossy(int k);
    foreach (models[k].pending[i]) begin
      if (models[k].pending[i].closed) lossy[k][models[k].pending[i].index] = 1;
    end
    foreach (models[k].readbacks[i]) models[k].readbacks[i].may_lose = 1;
  endfunction

  // Take a trigger whose event vanished off a board, counted as dropped
  // The instance counted the gated hits of a served event that vanished.
  function automatic void drop_lossy(int k, tb_trigger trig);
    trig.received = 1;
    lossy_dropped[k]++;
    models[k].tally.dropped_events++;
    if (trig.verdict != MUST_SERVE) models[k].tally.dropped_skips++;
    if (trig.verdict != MUST_SKIP) begin
      models[k].tally.gated_extra += longint'(models[k].gated_in_window(trig));
    end
  endfunction

  // Keep the events in flight of an instance that enters its core reset
  // The board keeps a copy of the model with the pending triggers and the
  // stored records. Frames that had left the source FIFO still arrive, in
  // order and ahead of any later event of the source.
  function automatic void hold_in_flight(int k);
    tb_model copy;
    tb_scoreboard board;
    if (models[k].pending.size() == 0) return;
    copy = new models[k];
    board = new(copy);
    board.monitor_allowed = 1;
    drain_boards[k].push_back(board);
  endfunction

  // Whether an event can be the next of a board
  // Triggers whose events vanished in a core reset of tgr_agg are passed over.
  function automatic bit board_expects(int source, tb_scoreboard board, tb_lane_event event_seen);
    foreach (board.model.pending[i]) begin
      if (board.same_trigger(board.model.pending[i], event_seen) &&
          (!board.model.pending[i].bcid_known || board.model.pending[i].bcid == event_seen.bcid)) begin
        return 1;
      end
      if (!board.model.pending[i].may_lose && !lossy[source].exists(board.model.pending[i].index)) begin
        break;
      end
    end
    return 0;
  endfunction

  // Takes older than this before a delivered header belong to frames that were cut
  // A frame on a held lane is delivered after the later frames of its round
  // on the other lanes, so the age must exceed the longest lane hold of the
  // random test (250 crossings, 3,000 cycles) with room for the stall rates.
  localparam int HEADER_TAKE_AGE = 6000;

  // Find the lane take of a header
  // Lanes of one round can be taken in different cycles, so the takes of a
  // source need not be in stream order. Take the first one with the same
  // payload and drop the takes long older than it.
  function automatic longint unsigned header_cycle(int source, logic [63:0] payload,
                                                   longint unsigned fallback);
    longint unsigned found;
    header_take_t kept[$];
    int match;
    match = -1;
    foreach (header_takes[source][i]) begin
      if (header_takes[source][i].payload == payload) begin
        match = i;
        break;
      end
    end
    if (match < 0) begin
      header_misses++;
      if (header_misses <= 5) begin
        info($sformatf("header %016h of source %0d delivered without a lane take", payload, source));
      end
      return fallback;
    end
    found = header_takes[source][match].cycle;
    foreach (header_takes[source][i]) begin
      if (i != match && header_takes[source][i].cycle + HEADER_TAKE_AGE >= found) begin
        kept.push_back(header_takes[source][i]);
      end
    end
    header_takes[source] = kept;
    return found;
  endfunction

  // Find the lane take of a service block, as for a header
  function automatic longint unsigned service_cycle(int source, logic [63:0] payload);
    longint unsigned found;
    header_take_t kept[$];
    int match;
    match = -1;
    foreach (service_takes[source][i]) begin
      if (service_takes[source][i].payload == payload) begin
        match = i;
        break;
      end
    end
    if (match < 0) begin
      service_misses++;
      if (service_misses <= 5) begin
        info($sformatf("service block %016h of source %0d delivered without a lane take", payload,
                       source));
      end
      return cycle;
    end
    found = service_takes[source][match].cycle;
    foreach (service_takes[source][i]) begin
      if (i != match && service_takes[source][i].cycle + HEADER_TAKE_AGE >= found) begin
        kept.push_back(service_takes[source][i]);
      end
    end
    service_takes[source] = kept;
    return found;
  endfunction

  // Pull bits of a hit stream, most significant first
  function automatic logic [31:0] pull(const ref logic [63:0] words[$], ref int position,
                                       input int width);
    logic [31:0] value;
    value = 0;
    for (int i = 0; i < width; i++) begin
      if (position / 64 < words.size()) value = {value[30:0], words[position/64][63-position%64]};
      else value = {value[30:0], 1'b0};
      position++;
    end
    return value;
  endfunction

  // Decode a node of the tree code into {first child, second child}
  function automatic logic [1:0] pull_node(const ref logic [63:0] words[$], ref int position);
    if (pull(words, position, 1) == 0) return 2'b01;
    if (pull(words, position, 1) == 0) return 2'b10;
    return 2'b11;
  endfunction

  // Decode the hits of an event from its data payloads
  // The header's SEND flag tells whether each hit carries its fine time.
  function automatic void decode_hits(int source, tb_lane_event event_seen,
                                      const ref logic [63:0] words[$]);
    int position;
    int offset;
    logic [ADDR_W-1:0] addr;
    logic [FINE_W-1:0] fine;
    logic [1:0] root;
    logic [1:0] pairs;
    logic [1:0] pixels;
    logic [PIXELS-1:0] hitmap;
    logic [31:0] tot;
    rec_t rec;
    position = 0;
    for (int n = 0; n < event_seen.hit_count; n++) begin
      offset = int'(pull(words, position, OFFSET_W));
      addr   = ADDR_W'(pull(words, position, ADDR_W));
      fine   = event_seen.send ? FINE_W'(pull(words, position, FINE_W)) : '0;
      root   = 2'(pull(words, position, 2));
      hitmap = 0;

      // Walk the tree, lower half first
      // A root of 00 ends the code with an empty hitmap and no ToT.
      for (int half = 0; half < 2; half++) begin
        if (root[1-half]) begin
          pairs = pull_node(words, position);
          for (int pair = 0; pair < 2; pair++) begin
            if (pairs[1-pair]) begin
              pixels = pull_node(words, position);
              hitmap[4*half+2*pair] = pixels[1];
              hitmap[4*half+2*pair+1] = pixels[0];
            end
          end
        end
      end
      if (hitmap == 0) empty_hits[source]++;

      // Read the ToT of hit pixels
      tot = 0;
      for (int i = 0; i < PIXELS; i++) begin
        if (hitmap[i]) tot[4*i+:4] = 4'(pull(words, position, TOT_W));
      end
      rec.fine = fine;
      rec.addr = addr;
      rec.hitmap = hitmap;
      rec.tot = tot;
      rec.stamp = 0;
      event_seen.hits.push_back(make_key(offset, rec, event_seen.send));
      if (event_seen.send) fine_hits[source]++;
    end

    // Check the padding and the block count
    check(position <= 64 * words.size(), $sformatf(
          "source %0d: event L1ID %0d: %0d hits need %0d bits, got %0d",
          source,
          event_seen.l1id,
          event_seen.hit_count,
          position,
          64 * words.size()
          ));
    check(words.size() == (position + 63) / 64, $sformatf(
          "source %0d: event L1ID %0d: %0d data blocks for %0d bits",
          source,
          event_seen.l1id,
          words.size(),
          position
          ));
    for (int i = position; i < 64 * words.size(); i++) begin
      if (words[i/64][63-i%64]) begin
        check(0, $sformatf("source %0d: event L1ID %0d: padding not zero", source, event_seen.l1id));
        break;
      end
    end
  endfunction

  // Pass over the events lost inside tgr_agg ahead of an event
  // The triggers ahead of the matching one were lost by the instance (and
  // counted in the header) or had their events vanish in tgr_agg. Keep the
  // last lost ones that the header counts and drop the other vanished ones.
  // The main model counts a dropped one in its tallies, which already hold
  // every trigger of a board kept over a core reset.
  function automatic void pass_lossy(int k, tb_model model, tb_lane_event event_seen, bit count_drops);
    tb_trigger kept[$];
    int found;
    int counted;
    int may_lose_ahead;
    tb_trigger trig;
    found = -1;
    foreach (model.pending[i]) begin
      trig = model.pending[i];
      if (boards[k].same_trigger(trig, event_seen) &&
          (!trig.bcid_known || trig.bcid == event_seen.bcid)) begin
        found = i;
        break;
      end
      if (!trig.may_lose && !lossy[k].exists(trig.index)) break;
    end
    if (found <= 0) return;
    may_lose_ahead = 0;
    for (int i = 0; i < found; i++) begin
      if (model.pending[i].may_lose) may_lose_ahead++;
    end
    counted = 0;
    for (int i = 0; i < found; i++) begin
      trig = model.pending[i];

      // The instance lost the last triggers that the header counts
      if (trig.may_lose && may_lose_ahead - counted <= event_seen.lost) begin
        kept.push_back(trig);
      end else if (lossy[k].exists(trig.index)) begin
        if (count_drops) drop_lossy(k, trig);
        else trig.received = 1;
      end else begin
        kept.push_back(trig);
      end
      if (trig.may_lose) counted++;
    end
    for (int i = found; i < model.pending.size(); i++) kept.push_back(model.pending[i]);
    model.pending = kept;
  endfunction

  // Hand an event to the board that expects it
  function automatic void route_event(int source, tb_lane_event event_seen);
    while (drain_boards[source].size() > 0) begin
      if (board_expects(source, drain_boards[source][0], event_seen)) begin
        if (lossy[source].num() > 0) pass_lossy(source, drain_boards[source][0].model, event_seen, 0);
        drain_boards[source][0].on_event(event_seen);
        late_events[source]++;
        return;
      end
      void'(drain_boards[source].pop_front());
    end

    if (lossy[source].num() > 0) pass_lossy(source, models[source], event_seen, 1);
    boards[source].on_event(event_seen);
  endfunction

  // Take the event that a core reset of its instance cut
  // It must be the next event of the instance from before the reset, and no
  // later one from before the reset can follow, so its board is closed.
  longint unsigned cut_events[BOARDS];

  function automatic void cut_event(int source, const ref block_bits_t blocks[$]);
    tb_lane_event event_seen;
    tb_trigger trig;
    logic [63:0] payload;
    if (blocks.size() == 0 || block_kind(blocks[0]) != KIND_HEADER) begin
      check(0, $sformatf("source %0d: cut event does not start with a header", source));
      return;
    end
    payload = blocks[0][65:2];
    event_seen = new();
    event_seen.tag = payload[12:8];
    event_seen.bcid = payload[21:13];
    event_seen.l1id = payload[37:22];
    event_seen.window = int'(payload[40:38]);
    for (int i = 1; i < blocks.size(); i++) begin
      check(block_kind(blocks[i]) == KIND_DATA, $sformatf(
            "source %0d: block %0d of the cut event L1ID %0d is %03h", source, i, event_seen.l1id,
            blocks[i]));
    end
    cut_events[source]++;
    while (drain_boards[source].size() > 0) begin
      foreach (drain_boards[source][0].model.pending[i]) begin
        trig = drain_boards[source][0].model.pending[i];
        if (drain_boards[source][0].same_trigger(trig, event_seen) &&
            (!trig.bcid_known || trig.bcid == event_seen.bcid)) begin
          check(trig.window == event_seen.window, $sformatf(
                "source %0d: cut event L1ID %0d has window %0d, its trigger %0d", source,
                event_seen.l1id, event_seen.window, trig.window));
          trig.received = 1;
          void'(drain_boards[source].pop_front());
          return;
        end
        if (!trig.may_lose && !lossy[source].exists(trig.index)) break;
      end
      void'(drain_boards[source].pop_front());
    end
    check(0, $sformatf("source %0d: cut event tag %0d L1ID %0d BCID %0d was not in flight at a core reset",
                       source, event_seen.tag, event_seen.l1id, event_seen.bcid));
  endfunction

  // Check one frame of a source and pass it to the scoreboards
  // Blocks are {payload, sync} with the payload descrambled and the source
  // field cleared.
  function automatic void deliver_frame(int source, const ref block_bits_t blocks[$]);
    tb_lane_event event_seen;
    logic [63:0] payload;
    logic [63:0] words[$];
    frame_note_t note;
    block_kind_e kind;
    if (source < 0 || source >= BOARDS) begin
      check(0, $sformatf("frame of source %0d", source));
      return;
    end
    if (blocks.size() == 0) begin
      check(0, $sformatf("empty frame of source %0d", source));
      return;
    end
    payload = blocks[0][65:2];
    kind = block_kind(blocks[0]);

    // Service frame
    if (kind == KIND_SERVICE) begin
      check(blocks.size() == 1, $sformatf(
            "source %0d: service frame of %0d blocks", source, blocks.size()));
      service_delivered[source]++;
      boards[source].on_service(payload[15:8], payload[31:16], payload[63:32],
                                source < INSTANCES ? service_cycle(source, payload) : cycle);
      return;
    end
    if (kind != KIND_HEADER) begin
      check(0, $sformatf("source %0d: frame starts with block %03h", source, blocks[0]));
      return;
    end

    // Event frame
    event_seen = new();
    event_seen.tag = payload[12:8];
    event_seen.bcid = payload[21:13];
    event_seen.l1id = payload[37:22];
    event_seen.window = int'(payload[40:38]);
    event_seen.skipped = payload[41];
    event_seen.lost = int'(payload[49:42]);
    event_seen.send = payload[HEADER_SEND_BIT];
    event_seen.gate = payload[HEADER_GATE_BIT];
    event_seen.header_cycle = header_cycle(source, payload, cycle);
    check(payload[63:54] == 0 && payload[51:50] == 0, $sformatf(
          "source %0d: header with payload %016h", source, payload));
    for (int i = 1; i + 1 < blocks.size(); i++) begin
      check(block_kind(blocks[i]) == KIND_DATA, $sformatf(
            "source %0d: block %0d of event L1ID %0d is %03h", source, i, event_seen.l1id,
            blocks[i]));
      words.push_back(blocks[i][65:2]);
    end
    payload = blocks[blocks.size()-1][65:2];
    if (blocks.size() < 2 || block_kind(blocks[blocks.size()-1]) != KIND_TRAILER) begin
      check(0, $sformatf("source %0d: event L1ID %0d does not end with a trailer", source,
                         event_seen.l1id));
      return;
    end
    check(payload[63:31] == 0, $sformatf("source %0d: trailer with payload %016h", source, payload));
    event_seen.hit_count = int'(payload[23:8]);
    event_seen.truncated = payload[24];
    event_seen.corrected = payload[25];
    event_seen.trailer_tag = payload[30:26];
    event_seen.trailer_cycle = cycle;
    decode_hits(source, event_seen, words);
    events_delivered[source]++;
    if (keep_frames) begin
      note.source = source;
      note.tag = event_seen.tag;
      note.l1id = event_seen.l1id;
      note.skipped = event_seen.skipped;
      note.blocks = blocks.size();
      note.hit_count = event_seen.hit_count;
      note.header_cycle = event_seen.header_cycle;
      note.delivered_cycle = cycle;
      frame_log[source].push_back(note);
    end
    route_event(source, event_seen);
  endfunction

  // Register model of tgr_agg
  class tb_agg_model;
    logic [31:0] mode;
    int am_period;
    int start_level;
    longint unsigned clears;

    function new();
      apb_reset();
    endfunction

    function void apb_reset();
      mode = 0;
      am_period = tgr_agg_pkg::AM_PERIOD_RESET;
      start_level = tgr_agg_pkg::START_LEVEL_RESET;
    endfunction

    function bit mode_ok(logic [31:0] data);
      if (data[31:4] != 0) return 0;
      if (data[2:1] > 2) return 0;
      if (data[3] && !data[0]) return 0;
      return 1;
    endfunction

    // Expected read value with a mask of the bits known here
    function bit read_value(logic [11:0] addr, output logic [31:0] value, output logic [31:0] mask);
      value = 0;
      mask  = '1;
      case (addr)
        tgr_agg_pkg::AGG_REG_ID: value = tgr_agg_pkg::AGG_ID_VALUE;
        tgr_agg_pkg::AGG_REG_STATUS: begin
          value = 0;
          mask  = 32'hFFFF_E000;
        end
        tgr_agg_pkg::AGG_REG_MODE: value = mode;
        tgr_agg_pkg::AGG_REG_AM_PERIOD: value = am_period;
        tgr_agg_pkg::AGG_REG_START_LEVEL: value = start_level;
        tgr_agg_pkg::AGG_REG_COUNTER_CLEAR: value = 0;
        12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054, 12'h058, 12'h05C,
        tgr_agg_pkg::AGG_REG_ABORTS, tgr_agg_pkg::AGG_REG_MARKER_ROUNDS,
        tgr_agg_pkg::AGG_REG_SCRUBBED:
        mask = 0;
        default: return 0;
      endcase
      return 1;
    endfunction

    // Apply a write; returns 1 when the response matches
    function bit write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe_bits,
                       bit seen_error);
      bit ok;
      ok = strobe_bits == 4'hF;
      case (addr)
        tgr_agg_pkg::AGG_REG_MODE: ok &= mode_ok(data);
        tgr_agg_pkg::AGG_REG_AM_PERIOD:
        ok &= data >= tgr_agg_pkg::AM_PERIOD_MIN && data <= tgr_agg_pkg::AM_PERIOD_MAX;
        tgr_agg_pkg::AGG_REG_START_LEVEL:
        ok &= data >= tgr_agg_pkg::START_LEVEL_MIN && data <= tgr_agg_pkg::START_LEVEL_MAX;
        tgr_agg_pkg::AGG_REG_COUNTER_CLEAR: ok &= data == 1;
        default: ok = 0;
      endcase
      if (!ok) return seen_error;
      if (seen_error) return 0;
      case (addr)
        tgr_agg_pkg::AGG_REG_MODE: mode = data;
        tgr_agg_pkg::AGG_REG_AM_PERIOD: am_period = data;
        tgr_agg_pkg::AGG_REG_START_LEVEL: start_level = data;
        tgr_agg_pkg::AGG_REG_COUNTER_CLEAR: clears++;
        default: ;
      endcase
      return 1;
    endfunction
  endclass

  tb_agg_model agg_model;

endpackage
