// Receiver model of the four lanes

module tb_bond_rx
  import tgr_agg_pkg::*;
  import tb_agg_pkg::*;
#(
    parameter string NAME = "bond_rx"
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic [NUM_SOURCES-1:0]              i_src_rst_n,
    input  logic [NUM_SOURCES-1:0]              i_src_valid,
    input  logic [NUM_SOURCES-1:0]              i_src_ready,
    input  logic [NUM_SOURCES-1:0][BLOCK_W-1:0] i_src_block,
    input  logic [NUM_SOURCES-1:0]              i_src_raw,
    input  logic [  NUM_LANES-1:0]              i_lane_valid,
    input  logic [  NUM_LANES-1:0][BLOCK_W-1:0] i_lane_block,
    output logic [  NUM_LANES-1:0]              o_lane_ready
);

  // Block as it travels from the serializer to the aligner
  typedef struct {
    logic [1:0]      sync;
    logic [63:0]     raw;
    logic [63:0]     payload;
    longint unsigned offer_cycle;
    longint unsigned arrive_cycle;
    bit              notice;
    bit              measure;
  } entry_t;

  // Settings, written by the testbench
  int unsigned seed = 1;
  int stall_percent = 0;
  bit [NUM_LANES-1:0] force_stall = '0;
  bit random_skew = 1;
  bit measure = 0;
  bit log_rounds = 0;
  bit verbose = 0;
  int am_period = AM_PERIOD_RESET;
  bit am_period_changed = 0;

  // Results
  tb_agg_frame frames[NUM_SOURCES][$];
  tb_agg_frame staged[NUM_SOURCES][$];
  round_log_t rounds[$];
  longint unsigned marker_offers[$];
  int skew[NUM_LANES];
  int errors = 0;
  int restarts = 0;
  longint unsigned blocks[NUM_LANES];
  longint unsigned delivered[NUM_SOURCES];
  longint unsigned bonded_frames[NUM_SOURCES];
  longint unsigned aborts = 0;
  longint unsigned aborts_by_reason[4];
  longint unsigned marker_rounds = 0;
  longint unsigned last_marker_rounds = 0;
  longint unsigned handover_markers = 0;
  longint unsigned frame_rounds = 0;
  longint unsigned idle_rounds = 0;
  longint unsigned prbs_rounds = 0;
  longint unsigned slots = 0;
  longint unsigned frame_slots = 0;
  longint unsigned idle_blocks = 0;
  longint unsigned discarded = 0;
  longint unsigned dropped_outside = 0;
  longint unsigned reset_notices = 0;
  longint unsigned reset_cuts = 0;
  longint unsigned after_notice[NOTICE_NEXT_KINDS];
  longint unsigned prbs_blocks = 0;
  longint unsigned prbs_exits = 0;
  longint unsigned cut_frames = 0;
  longint unsigned groups = 0;
  longint unsigned max_align = 0;

  // Serializer and descrambler state
  logic [SCRAMBLER_W-1:0] descrambler[NUM_LANES];
  entry_t delay[NUM_LANES][$];
  entry_t pending[NUM_LANES][$];
  int unsigned random_state = 1;
  int stall_left[NUM_LANES];
  bit stall_low[NUM_LANES];
  bit in_reset = 0;

  // Lane timing state
  bit have_take[NUM_LANES];
  longint unsigned last_take[NUM_LANES];
  longint unsigned offer_cycle[NUM_LANES];
  logic prev_valid[NUM_LANES];
  logic prev_ready[NUM_LANES];
  logic [BLOCK_W-1:0] prev_block[NUM_LANES];
  logic [NUM_SOURCES-1:0] src_rst_prev = '1;

  // Notices of instance resets waiting for their place in the lane order
  // Each keeps the number of blocks its instance had handed over before the
  // reset, so that the blocks still held in tgr_agg go ahead of it.
  typedef struct {
    longint unsigned reset_cycle;
    longint unsigned handed_before;
  } notice_t;
  notice_t notices[NUM_LANES][$];

  // Recent blocks that tgr_agg took from each instance
  typedef struct {
    longint unsigned number;
    logic [BLOCK_W-1:0] block;
    bit raw;
  } handed_t;
  localparam int HANDED_DEPTH = 8;
  handed_t handed[NUM_SOURCES][$];
  longint unsigned handed_count[NUM_SOURCES];
  bit lane_marker_seen[NUM_LANES];
  bit offer_matched[NUM_LANES];
  longint unsigned offer_number[NUM_LANES];
  longint unsigned held_ahead = 0;
  longint unsigned last_offer_taken[NUM_LANES];

  // Lane states
  bit member[NUM_LANES];
  bit awaiting[NUM_LANES];
  bit recovery[NUM_LANES];
  bit notice_seen[NUM_LANES];
  int join_lanes[NUM_LANES];

  // Member lanes of an ending group, each due its own last marker
  // The fields are kept per lane, because a lane that goes off in a resize
  // can still be due its marker when the next group has ended too.
  bit leaving[NUM_LANES];
  int leave_lanes[NUM_LANES];
  int unsigned leave_count[NUM_LANES];
  longint unsigned leave_offer[NUM_LANES];

  // Handover markers whose count waits for the marker rounds offered before them
  typedef struct {
    int lane;
    int count;
    longint unsigned offer_cycle;
  } handover_t;
  handover_t handovers[$];

  // Recent marker rounds since the restart, for handover markers that arrive after them
  typedef struct {
    longint unsigned offer_cycle;
    int count;
  } marker_mark_t;
  localparam int MARKER_HISTORY = 16;
  marker_mark_t marker_history[$];

  // Independent lane decoders
  bit ind_open[NUM_LANES];
  tb_agg_frame ind_frame[NUM_LANES];
  bit ind_prbs[NUM_LANES];
  logic [PRBS_W-1:0] ind_prbs_history[NUM_LANES];

  // Bonded group
  bit group_on = 0;
  int group_lanes = 0;
  int unsigned marker_expect = 0;
  bit frame_open = 0;
  tb_agg_frame frame;
  bit prbs_run = 0;
  logic [PRBS_W-1:0] prbs_history[NUM_LANES];
  int since_marker = 0;
  bit period_known = 0;

  longint unsigned cycle = 0;

  // Report a violation of the lane rules
  function automatic void error(string what);
    errors++;
    tb_pkg::check(0, $sformatf("%s: %s", NAME, what));
  endfunction

  function automatic void note(string what);
    $display("[%0d] %s: %s", cycle, NAME, what);
  endfunction

  // Draw from the receiver's own generator
  function automatic int unsigned draw(int unsigned low, int unsigned high);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return low + random_state % (high - low + 1);
  endfunction

  function automatic void draw_skew();
    for (int k = 0; k < NUM_LANES; k++) skew[k] = random_skew ? int'(draw(0, MAX_SKEW)) : 0;
    note($sformatf("lane skew %0d %0d %0d %0d blocks", skew[0], skew[1], skew[2], skew[3]));
  endfunction

  initial begin
    random_state = 32'h9E37_79B9;
    for (int k = 0; k < NUM_LANES; k++) begin
      descrambler[k] = '1;
      stall_left[k] = 0;
      stall_low[k] = 0;
      have_take[k] = 0;
      prev_valid[k] = 0;
      prev_ready[k] = 0;
      blocks[k] = 0;
      member[k] = 0;
      leaving[k] = 0;
      awaiting[k] = 1;
      recovery[k] = 1;
      notice_seen[k] = 0;
      lane_marker_seen[k] = 0;
      offer_matched[k] = 0;
      offer_number[k] = 0;
      last_offer_taken[k] = 0;
      handed_count[k] = 0;
      ind_open[k] = 0;
      ind_prbs[k] = 0;
      skew[k] = 0;
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      delivered[s] = 0;
      bonded_frames[s] = 0;
    end
    foreach (aborts_by_reason[i]) aborts_by_reason[i] = 0;
    foreach (after_notice[i]) after_notice[i] = 0;
    o_lane_ready = '0;
  end

  // Start again after the seed is set
  function automatic void reseed(int unsigned value);
    seed = value;
    random_state = 32'h9E37_79B9 ^ (value * 32'h0101_0101 + 1);
    draw_skew();
  endfunction

  // Drive ready on a random stall schedule per lane
  always @(negedge i_clk) begin
    for (int k = 0; k < NUM_LANES; k++) begin
      if (stall_left[k] == 0) begin
        stall_left[k] = int'(draw(1, 40));
        stall_low[k]  = int'(draw(0, 99)) < stall_percent;
      end
      stall_left[k]--;
      o_lane_ready[k] <= !(force_stall[k] || stall_low[k]);
    end
  end

  // Hold a frame until no lane can still show an earlier block
  // Lanes reach the receiver with their own skew, so a frame that follows
  // a switch on one lane can complete before an earlier frame of the same
  // source on a slower lane. Frames are handed on in the order in which
  // their last blocks were offered.
  function automatic void deliver(tb_agg_frame item, int lane, longint unsigned offer);
    int index;
    item.last_cycle = offer;
    item.order = offer * NUM_LANES + longint'(lane);
    item.epoch = restarts;
    index = staged[item.source].size();
    while (index > 0 && staged[item.source][index-1].order > item.order) index--;
    staged[item.source].insert(index, item);
    if (item.bonded) bonded_frames[item.source]++;
    if (!item.aborted && !item.cut) delivered[item.source]++;
  endfunction

  // Oldest block offered on any lane that the receiver has not decoded yet
  function automatic longint unsigned horizon();
    longint unsigned oldest;
    oldest = 64'hFFFF_FFFF_FFFF_FFFF;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (pending[k].size() != 0 && pending[k][0].offer_cycle < oldest) begin
        oldest = pending[k][0].offer_cycle;
      end
      if (delay[k].size() != 0 && delay[k][0].offer_cycle < oldest) begin
        oldest = delay[k][0].offer_cycle;
      end
      if (i_rst_n && i_lane_valid[k] && !o_lane_ready[k] && offer_cycle[k] < oldest) begin
        oldest = offer_cycle[k];
      end
      if (notices[k].size() != 0 && notices[k][0].reset_cycle < oldest) begin
        oldest = notices[k][0].reset_cycle;
      end
    end
    return oldest;
  endfunction

  function automatic void release_frames(longint unsigned limit);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      while (staged[s].size() != 0 && staged[s][0].last_cycle < limit) begin
        frames[s].push_back(staged[s].pop_front());
      end
    end
  endfunction

  function automatic tb_agg_frame new_frame(int source, bit bonded);
    tb_agg_frame item;
    item = new();
    item.source = source;
    item.bonded = bonded;
    item.aborted = 0;
    item.reason = 0;
    item.first_cycle = cycle;
    return item;
  endfunction

  // Name a block that breaks the rules, telling an unscrambled one apart
  function automatic void bad_block(int lane, entry_t entry, string where);
    if (looks_unscrambled(entry.sync, entry.raw)) begin
      error($sformatf("lane %0d: unscrambled block %b/%016h %s", lane, entry.sync, entry.raw, where
            ));
    end else begin
      error($sformatf(
            "lane %0d: block %b/%016h (descrambled %016h) %s",
            lane,
            entry.sync,
            entry.raw,
            entry.payload,
            where
            ));
    end
  endfunction

  // Check every field of a marker
  function automatic void check_marker_fields(int lane, entry_t entry);
    logic [63:0] payload;
    payload = entry.payload;
    if (payload[9:8] != lane[1:0]) begin
      error($sformatf("lane %0d: marker carries lane number %0d", lane, payload[9:8]));
    end
    if (payload[11:10] == 2'd3) error($sformatf("lane %0d: marker with lanes code 3", lane));
  endfunction

  // Keep a handover marker in offer order until its count can be checked
  // A lane with more skew can show its handover marker after a later marker
  // round of the group has been read, so compare it with that round at once.
  function automatic void queue_handover(int lane, int count, longint unsigned offer);
    handover_t item;
    int index;
    foreach (marker_history[i]) begin
      if (marker_history[i].offer_cycle > offer) begin
        if (count != marker_history[i].count) begin
          error($sformatf(
                "lane %0d: handover marker offered in cycle %0d carries count %0d, the next marker round carries %0d",
                lane,
                offer,
                count,
                marker_history[i].count
                ));
        end
        return;
      end
    end
    item.lane = lane;
    item.count = count;
    item.offer_cycle = offer;
    index = handovers.size();
    while (index > 0 && handovers[index-1].offer_cycle > offer) index--;
    handovers.insert(index, item);
  endfunction

  // Check the handover markers offered before a cycle against the marker rounds
  // At a restart one marker round may have been offered and not taken on
  // every lane, so a count one higher is accepted there.
  function automatic void check_handovers(longint unsigned limit, bit restarting = 0);
    while (handovers.size() != 0 && handovers[0].offer_cycle < limit) begin
      if (handovers[0].count != int'(marker_expect) &&
          !(restarting && handovers[0].count == (int'(marker_expect) + 1) % 65536)) begin
        error($sformatf(
              "lane %0d: handover marker offered in cycle %0d carries count %0d, the next marker round carries %0d",
              handovers[0].lane,
              handovers[0].offer_cycle,
              handovers[0].count,
              marker_expect
              ));
      end
      void'(handovers.pop_front());
    end
  endfunction

  // Independent lane: a marker
  function automatic void ind_marker(int lane, entry_t entry);
    int lanes;
    logic [MARKER_COUNT_W-1:0] count;
    check_marker_fields(lane, entry);
    count = entry.payload[MARKER_COUNT_LSB+:MARKER_COUNT_W];
    if (ind_open[lane]) begin
      error($sformatf("lane %0d: marker inside an open event of instance %0d", lane, lane));
      ind_open[lane] = 0;
      cut_frames++;
    end
    ind_prbs[lane] = 0;
    recovery[lane] = 0;

    // Handover marker
    if (entry.payload[MARKER_LAST_BIT]) begin
      if (entry.payload[11:10] != 2'd2) begin
        error($sformatf("lane %0d: handover marker with lanes code %0d", lane, entry.payload[11:10]
              ));
      end
      queue_handover(lane, int'(count), entry.offer_cycle);
      handover_markers++;
      awaiting[lane] = 1;
      return;
    end

    // First marker of a group
    lanes = code_lanes(entry.payload[11:10]);
    if (lane >= lanes) begin
      error($sformatf("lane %0d: marker of a group of %0d lanes", lane, lanes));
      return;
    end
    join_lanes[lane] = lanes;
    member[lane] = 1;
    pending[lane].push_front(entry);
  endfunction

  // Independent lane: notice of a core reset of its instance
  // Discard the cut event and await the first idle of the instance, which is
  // scrambled from all ones. In the recovery after a restart the instance
  // leaves its reset in raw mode and the lane scrambles its blocks, so no
  // block is discarded there.
  function automatic void reset_notice(int lane, entry_t entry);
    reset_notices++;
    if (ind_open[lane]) begin
      ind_frame[lane].cut = 1;
      ind_open[lane] = 0;
      reset_cuts++;
      cut_frames++;
      deliver(ind_frame[lane], lane, entry.offer_cycle);
    end
    ind_prbs[lane] = 0;
    if (!recovery[lane]) awaiting[lane] = 1;
    notice_seen[lane] = 1;
  endfunction

  // Member lane: a notice has no effect, the merged stream closes the frame
  function automatic void drop_notices(int lane);
    while (pending[lane].size() != 0 && pending[lane][0].notice) begin
      void'(pending[lane].pop_front());
      reset_notices++;
    end
  endfunction

  // Independent lane: one block, decoded as the lane of one instance
  function automatic void ind_block(int lane, entry_t entry);
    logic [63:0] payload;
    logic [63:0] expected;
    logic [PRBS_W-1:0] history;
    payload = entry.payload;

    // Core reset of the instance
    if (entry.notice) begin
      reset_notice(lane, entry);
      return;
    end

    // Tally what follows a notice
    if (notice_seen[lane]) begin
      notice_seen[lane] = 0;
      if (!is_marker(entry.sync, payload)) after_notice[NOTICE_NEXT_BLOCK]++;
      else if (payload[MARKER_LAST_BIT]) after_notice[NOTICE_NEXT_LAST_MARKER]++;
      else after_notice[NOTICE_NEXT_MARKER]++;
    end

    // Lane awaiting resynchronization
    if (awaiting[lane]) begin
      awaiting[lane] = 0;
      if (is_marker(entry.sync, payload)) ind_marker(lane, entry);
      else discarded++;
      return;
    end
    if (is_marker(entry.sync, payload)) begin
      ind_marker(lane, entry);
      return;
    end

    // PRBS run and its exit idle
    if (ind_prbs[lane]) begin
      if (entry.sync == SYNC_DATA && !ind_open[lane]) begin
        history = ind_prbs_history[lane];
        expected = prbs_next(history);
        ind_prbs_history[lane] = history;
        if (entry.raw != expected) begin
          error($sformatf("lane %0d: PRBS-31 block %016h, expected %016h", lane, entry.raw, expected
                ));
        end
        prbs_blocks++;
        return;
      end
      ind_prbs[lane] = 0;
      prbs_exits++;
      if (!(entry.sync == SYNC_CTRL && payload[63:58] == 0)) begin
        bad_block(lane, entry, "after PRBS blocks where the exit idle is due");
      end
      return;
    end

    // Data block
    if (entry.sync == SYNC_DATA) begin
      if (ind_open[lane]) begin
        ind_frame[lane].blocks.push_back(data_block(payload));
        return;
      end
      history = '1;
      if (entry.raw == prbs_next(history)) begin
        ind_prbs[lane] = 1;
        ind_prbs_history[lane] = history;
        prbs_blocks++;
      end else begin
        dropped_outside++;
      end
      return;
    end
    if (entry.sync != SYNC_CTRL) begin
      bad_block(lane, entry, "with a bad sync header");
      return;
    end

    // Control block
    case (payload[7:0])
      BT_IDLE: begin
        if (payload[63:8] != 0) bad_block(lane, entry, "is a malformed idle");
        idle_blocks++;
      end
      BT_HEADER: begin
        if (payload[63:54] != 0 || payload[51:50] != 0) begin
          bad_block(lane, entry, "is a header with reserved bits or a source set");
        end
        if (ind_open[lane]) begin
          error($sformatf("lane %0d: header inside an event", lane));
          cut_frames++;
        end
        ind_open[lane]  = 1;
        ind_frame[lane] = new_frame(lane, 0);
        ind_frame[lane].blocks.push_back(ctrl_block(payload));
      end
      BT_TRAILER: begin
        if (payload[63:31] != 0) bad_block(lane, entry, "is a trailer with reserved bits set");
        if (!ind_open[lane]) begin
          dropped_outside++;
        end else begin
          ind_frame[lane].blocks.push_back(ctrl_block(payload));
          ind_open[lane] = 0;
          deliver(ind_frame[lane], lane, entry.offer_cycle);
        end
      end
      BT_SERVICE: begin
        tb_agg_frame item;
        if (payload[15:14] != 0) bad_block(lane, entry, "is a service block with a source set");
        item = new_frame(lane, 0);
        item.blocks.push_back(ctrl_block(payload));
        deliver(item, lane, entry.offer_cycle);
      end
      default: bad_block(lane, entry, "is no block of an independent lane");
    endcase
  endfunction

  // Merged stream: one block that is not an idle
  function automatic void stream_block(int lane, entry_t entry);
    logic [63:0] payload;
    tb_agg_frame item;
    payload = entry.payload;
    if (entry.sync == SYNC_DATA) begin
      if (!frame_open) error($sformatf("lane %0d: data block outside a frame", lane));
      else frame.blocks.push_back(data_block(payload));
      return;
    end
    if (entry.sync != SYNC_CTRL) begin
      bad_block(lane, entry, "with a bad sync header");
      return;
    end
    case (payload[7:0])
      BT_HEADER: begin
        if (payload[63:54] != 0) bad_block(lane, entry, "is a header with reserved bits set");
        if (frame_open) begin
          error($sformatf(
                "lane %0d: header of source %0d inside a frame of source %0d",
                lane,
                payload[51:50],
                frame.source
                ));
          cut_frames++;
        end
        frame_open = 1;
        frame = new_frame(int'(payload[51:50]), 1);
        frame.blocks.push_back(clear_source(ctrl_block(payload)));
      end
      BT_TRAILER: begin
        if (payload[63:31] != 0) bad_block(lane, entry, "is a trailer with reserved bits set");
        if (!frame_open) begin
          error($sformatf("lane %0d: trailer outside a frame", lane));
        end else begin
          frame.blocks.push_back(ctrl_block(payload));
          frame_open = 0;
          deliver(frame, lane, entry.offer_cycle);
        end
      end
      BT_SERVICE: begin
        if (frame_open) begin
          error($sformatf(
                "lane %0d: service block of source %0d inside a frame of source %0d",
                lane,
                payload[15:14],
                frame.source
                ));
        end
        item = new_frame(int'(payload[15:14]), 1);
        item.blocks.push_back(clear_source(ctrl_block(payload)));
        deliver(item, lane, entry.offer_cycle);
      end
      BT_ABORT: begin
        if (payload[63:12] != 0) bad_block(lane, entry, "is an abort with other bits set");
        if (!(payload[11:10] inside {ABORT_PROTOCOL, ABORT_SOURCE_RESET})) begin
          error($sformatf("lane %0d: abort with reason %0d", lane, payload[11:10]));
        end
        aborts++;
        aborts_by_reason[payload[11:10]]++;
        if (!frame_open) begin
          error($sformatf("lane %0d: abort of source %0d outside a frame", lane, payload[9:8]));
        end else begin
          if (int'(payload[9:8]) != frame.source) begin
            error($sformatf(
                  "lane %0d: abort names source %0d, open frame is of source %0d",
                  lane,
                  payload[9:8],
                  frame.source
                  ));
          end
          frame.aborted = 1;
          frame.reason = int'(payload[11:10]);
          frame_open = 0;
          deliver(frame, lane, entry.offer_cycle);
        end
      end
      default: bad_block(lane, entry, "is no block of the merged stream");
    endcase
  endfunction

  // Log a bonded round for the efficiency count
  function automatic void log_round(round_kind_e kind, entry_t entries[NUM_LANES], int used);
    round_log_t record;
    if (!log_rounds) return;
    record.offer_cycle = entries[0].offer_cycle;
    record.kind = kind;
    record.lanes = group_lanes;
    record.frame_blocks = used;
    record.measure = '0;
    for (int k = 0; k < group_lanes; k++) record.measure[k] = entries[k].measure;
    rounds.push_back(record);
  endfunction

  // One round of the group
  function automatic void group_round(entry_t entries[NUM_LANES]);
    int markers;
    int used;
    bit seen_idle;
    logic [63:0] first;
    logic [63:0] payload;
    logic [63:0] expected;
    logic [PRBS_W-1:0] history;
    if (verbose) begin
      for (int k = 0; k < group_lanes; k++) begin
        note($sformatf(
             "round offered in cycle %0d, lane %0d: %b raw %016h payload %016h",
             entries[k].offer_cycle,
             k,
             entries[k].sync,
             entries[k].raw,
             entries[k].payload
             ));
      end
    end

    check_handovers(entries[0].offer_cycle);

    // Every block of a round is offered in the same cycle
    for (int k = 1; k < group_lanes; k++) begin
      if (entries[k].offer_cycle != entries[0].offer_cycle) begin
        error($sformatf(
              "round on lanes 0 to %0d: lane %0d offered in cycle %0d, lane 0 in %0d",
              group_lanes - 1,
              k,
              entries[k].offer_cycle,
              entries[0].offer_cycle
              ));
        break;
      end
    end
    markers = 0;
    for (int k = 0; k < group_lanes; k++) begin
      if (is_marker(entries[k].sync, entries[k].payload)) markers++;
    end
    if (markers != group_lanes) begin
      since_marker++;
      if (period_known && !am_period_changed && since_marker == am_period) begin
        error($sformatf(
              "no marker round %0d rounds after the previous one, AM_PERIOD is %0d",
              since_marker,
              am_period
              ));
      end
    end

    // Marker round
    if (markers == group_lanes) begin
      first = entries[0].payload;
      for (int k = 0; k < group_lanes; k++) begin
        payload = entries[k].payload;
        check_marker_fields(k, entries[k]);
        if (payload[11:10] != lanes_code(group_lanes)) begin
          error($sformatf(
                "lane %0d: marker lanes code %0d in a group of %0d lanes",
                k,
                payload[11:10],
                group_lanes
                ));
        end
        if (payload[MARKER_COUNT_LSB+:MARKER_COUNT_W] != first[MARKER_COUNT_LSB+:MARKER_COUNT_W] ||
            payload[MARKER_LAST_BIT] != first[MARKER_LAST_BIT]) begin
          error($sformatf(
                "marker round: lane %0d shows count %0d last %0d, lane 0 count %0d last %0d",
                k,
                payload[MARKER_COUNT_LSB+:MARKER_COUNT_W],
                payload[MARKER_LAST_BIT],
                first[MARKER_COUNT_LSB+:MARKER_COUNT_W],
                first[MARKER_LAST_BIT]
                ));
        end
      end
      if (first[MARKER_COUNT_LSB+:MARKER_COUNT_W] != MARKER_COUNT_W'(marker_expect)) begin
        error($sformatf(
              "marker round count %0d, expected %0d",
              first[MARKER_COUNT_LSB+:MARKER_COUNT_W],
              marker_expect
              ));
      end
      marker_expect = (int'(first[MARKER_COUNT_LSB+:MARKER_COUNT_W]) + 1) % 65536;

      // Periodic marker rounds, AM_PERIOD - 1 rounds apart
      if (period_known && !am_period_changed) begin
        if (first[MARKER_LAST_BIT] ? since_marker > am_period - 1 : since_marker != am_period - 1)
            begin
          error($sformatf(
                "marker round count %0d after %0d rounds, AM_PERIOD is %0d",
                first[MARKER_COUNT_LSB+:MARKER_COUNT_W],
                since_marker,
                am_period
                ));
        end
      end
      period_known = 1;
      am_period_changed = 0;
      since_marker = 0;
      marker_rounds++;
      marker_offers.push_back(entries[0].offer_cycle);
      marker_history.push_back('{entries[0].offer_cycle,
                               int'(first[MARKER_COUNT_LSB+:MARKER_COUNT_W])});
      if (marker_history.size() > MARKER_HISTORY) void'(marker_history.pop_front());
      log_round(ROUND_MARKER, entries, 0);
      return;
    end
    if (markers != 0) begin
      error($sformatf("round on lanes 0 to %0d holds %0d markers", group_lanes - 1, markers));
    end

    // PRBS round
    if (entries[0].sync == SYNC_DATA && !frame_open) begin
      if (!prbs_run) begin
        for (int k = 0; k < group_lanes; k++) prbs_history[k] = '1;
      end
      prbs_run = 1;
      for (int k = 0; k < group_lanes; k++) begin
        if (entries[k].sync != SYNC_DATA) begin
          bad_block(k, entries[k], "in a PRBS round");
        end
        history = prbs_history[k];
        expected = prbs_next(history);
        prbs_history[k] = history;
        if (entries[k].raw != expected) begin
          error($sformatf(
                "lane %0d: PRBS round block %016h, expected %016h", k, entries[k].raw, expected));
        end
      end
      prbs_rounds++;
      log_round(ROUND_PRBS, entries, 0);
      return;
    end

    // Frame round, lane 0 first
    prbs_run = 0;
    used = 0;
    seen_idle = 0;
    for (int k = 0; k < group_lanes; k++) begin
      if (is_marker(entries[k].sync, entries[k].payload)) continue;
      if (is_idle(entries[k].sync, entries[k].payload)) begin
        seen_idle = 1;
        idle_blocks++;
        continue;
      end
      if (seen_idle) begin
        error($sformatf("lane %0d: frame block above an idle in the same round", k));
      end
      used++;
      stream_block(k, entries[k]);
    end
    slots += group_lanes;
    frame_slots += used;
    if (used == 0) idle_rounds++;
    else frame_rounds++;
    log_round(used == 0 ? ROUND_IDLE : ROUND_FRAME, entries, used);
  endfunction

  function automatic bit is_last_marker(entry_t entry);
    return !entry.notice && is_marker(entry.sync, entry.payload) && entry.payload[MARKER_LAST_BIT];
  endfunction

  // End the group at the first last marker that a member lane shows
  // Every earlier round has been read by then, so the last marker round is
  // counted here and each member lane leaves later at its own last marker.
  // Waiting for the whole round would let a stalled lane hold back lanes
  // that already carry their own instance's blocks.
  function automatic void start_leave(entry_t entry);
    round_log_t record;
    check_handovers(entry.offer_cycle);
    if (period_known && !am_period_changed && since_marker > am_period - 1) begin
      error($sformatf(
            "last marker round after %0d rounds, AM_PERIOD is %0d", since_marker, am_period));
    end
    if (frame_open) begin
      error($sformatf("last marker round inside a frame of source %0d", frame.source));
      frame_open = 0;
      cut_frames++;
    end

    // Count the round
    for (int k = 0; k < group_lanes; k++) begin
      leaving[k] = 1;
      leave_lanes[k] = group_lanes;
      leave_count[k] = marker_expect;
      leave_offer[k] = entry.offer_cycle;
    end
    marker_history.push_back('{entry.offer_cycle, int'(marker_expect)});
    if (marker_history.size() > MARKER_HISTORY) void'(marker_history.pop_front());
    marker_expect = (marker_expect + 1) % 65536;
    am_period_changed = 0;
    since_marker = 0;
    marker_rounds++;
    last_marker_rounds++;
    marker_offers.push_back(entry.offer_cycle);
    if (log_rounds) begin
      record.offer_cycle = entry.offer_cycle;
      record.kind = ROUND_MARKER;
      record.lanes = group_lanes;
      record.frame_blocks = 0;
      record.measure = '0;
      rounds.push_back(record);
    end
    group_on = 0;
  endfunction

  // Check the last marker of one lane and make the lane independent
  function automatic void leave_lane(int lane, entry_t entry);
    logic [63:0] payload;
    payload = entry.payload;
    if (!is_last_marker(entry)) begin
      bad_block(lane, entry, $sformatf(
                "where the last marker of count %0d is due", leave_count[lane]));
    end else begin
      check_marker_fields(lane, entry);
      if (payload[11:10] != lanes_code(leave_lanes[lane])) begin
        error($sformatf(
              "lane %0d: last marker lanes code %0d in a group of %0d lanes",
              lane,
              payload[11:10],
              leave_lanes[lane]
              ));
      end
      if (payload[MARKER_COUNT_LSB+:MARKER_COUNT_W] != MARKER_COUNT_W'(leave_count[lane])) begin
        error($sformatf(
              "lane %0d: last marker count %0d, expected %0d",
              lane,
              payload[MARKER_COUNT_LSB+:MARKER_COUNT_W],
              leave_count[lane]
              ));
      end
      if (entry.offer_cycle != leave_offer[lane]) begin
        error($sformatf(
              "lane %0d: last marker offered in cycle %0d, the first one in %0d",
              lane,
              entry.offer_cycle,
              leave_offer[lane]
              ));
      end
    end
    leaving[lane]  = 0;
    member[lane]   = 0;
    awaiting[lane] = 1;
  endfunction

  // Start the group when lanes 0 to N - 1 show markers of one count
  // A lane with less skew can show the marker of a later group first, so
  // each lane keeps the group size of its own marker.
  function automatic bit try_start();
    int lanes;
    logic [63:0] first;
    if (!member[0] || leaving[0] || pending[0].size() == 0) return 0;
    lanes = join_lanes[0];
    for (int k = 1; k < lanes; k++) begin
      if (!member[k] || leaving[k] || pending[k].size() == 0) return 0;
    end
    first = pending[0][0].payload;
    for (int k = 1; k < lanes; k++) begin
      if (join_lanes[k] != lanes ||
          pending[k][0].payload[MARKER_COUNT_LSB+:MARKER_COUNT_W] !=
          first[MARKER_COUNT_LSB+:MARKER_COUNT_W]) begin
        error($sformatf(
              "group start: lane %0d shows marker count %0d of %0d lanes, lane 0 count %0d of %0d lanes",
              k,
              pending[k][0].payload[MARKER_COUNT_LSB+:MARKER_COUNT_W],
              join_lanes[k],
              first[MARKER_COUNT_LSB+:MARKER_COUNT_W],
              lanes
              ));
      end
    end
    group_on = 1;
    group_lanes = lanes;
    period_known = 0;
    since_marker = 0;
    groups++;
    note($sformatf(
         "bonded group of %0d lanes starts at marker count %0d",
         group_lanes,
         first[MARKER_COUNT_LSB+:MARKER_COUNT_W]
         ));
    return 1;
  endfunction

  // Run the lanes as far as their blocks go
  function automatic void service();
    bit progress;
    entry_t entries[NUM_LANES];
    entry_t entry;
    do begin
      progress = 0;

      // Lanes still due their last marker
      for (int k = 0; k < NUM_LANES; k++) begin
        if (!leaving[k]) continue;
        drop_notices(k);
        if (pending[k].size() == 0) continue;
        leave_lane(k, pending[k].pop_front());
        progress = 1;
      end

      // Independent lanes
      for (int k = 0; k < NUM_LANES; k++) begin
        while (!member[k] && pending[k].size() != 0) begin
          entry = pending[k].pop_front();
          ind_block(k, entry);
          progress = 1;
        end
      end
      if (!group_on && try_start()) progress = 1;

      // Rounds of the group
      while (group_on) begin
        for (int k = 0; k < group_lanes; k++) begin
          drop_notices(k);
          if (pending[k].size() != 0 && is_last_marker(pending[k][0])) begin
            start_leave(pending[k][0]);
            progress = 1;
            break;
          end
        end
        if (!group_on) break;
        for (int k = 0; k < group_lanes; k++) begin
          if (pending[k].size() == 0) return;
        end
        for (int k = 0; k < group_lanes; k++) entries[k] = pending[k].pop_front();
        group_round(entries);
        progress = 1;
      end
    end while (progress);
  endfunction

  // Check the depth of the alignment queues
  function automatic void check_alignment();
    int depth;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (!member[k]) continue;
      depth = 0;
      foreach (pending[k][i]) if (!pending[k][i].notice) depth++;
      if (depth > max_align) max_align = depth;
      if (depth > ALIGN_DEPTH) begin
        error(
            $sformatf(
            "lane %0d holds %0d blocks waiting for its round, more than %0d", k, depth, ALIGN_DEPTH
            ));
        pending[k].delete();
      end
    end
  endfunction

  // Restart with a core reset of tgr_agg
  function automatic void restart();
    for (int k = 0; k < NUM_LANES; k++) begin
      while (delay[k].size() != 0) pending[k].push_back(delay[k].pop_front());
    end
    service();
    release_frames(64'hFFFF_FFFF_FFFF_FFFF);
    for (int k = 0; k < NUM_LANES; k++) begin
      if (notice_seen[k]) after_notice[NOTICE_NEXT_RESTART]++;
      notice_seen[k] = 0;
      if (ind_open[k]) cut_frames++;
      ind_open[k] = 0;
      ind_prbs[k] = 0;
      member[k]   = 0;
      leaving[k]  = 0;
      awaiting[k] = 1;
      recovery[k] = 1;
      pending[k].delete();
      notices[k].delete();
      handed[k].delete();
      lane_marker_seen[k] = 0;
      offer_matched[k] = 0;
      have_take[k] = 0;
    end
    if (frame_open) cut_frames++;
    frame_open = 0;
    check_handovers(64'hFFFF_FFFF_FFFF_FFFF, 1);
    marker_history.delete();
    group_on = 0;
    marker_expect = 0;
    prbs_run = 0;
    restarts++;
    draw_skew();
    note($sformatf("restart %0d, %0d frames cut so far", restarts, cut_frames));
  endfunction

  // Find a new offer among the blocks that its instance handed over
  // A raw block reaches its lane only in the recovery, scrambled there, so
  // it is compared descrambled and only before the lane's first marker.
  function automatic void match_offer(int lane);
    logic [SCRAMBLER_W-1:0] state;
    logic [63:0] payload;
    bit found;
    offer_matched[lane] = 0;
    state = descrambler[lane];
    payload = descramble(i_lane_block[lane][BLOCK_W-1:2], state);
    foreach (handed[lane][i]) begin
      if (handed[lane][i].raw) begin
        found = !lane_marker_seen[lane] && i_lane_block[lane][1:0] == handed[lane][i].block[1:0] &&
            payload == handed[lane][i].block[BLOCK_W-1:2];
      end else begin
        found = i_lane_block[lane] == handed[lane][i].block;
      end
      if (found) begin
        offer_matched[lane] = 1;
        offer_number[lane]  = handed[lane][i].number;
        repeat (i + 1) void'(handed[lane].pop_front());
        return;
      end
    end
  endfunction

  // A block offered in a cycle goes ahead of a notice
  function automatic bit ahead_of(notice_t item, longint unsigned offer, bit matched,
                                  longint unsigned number);
    return offer <= item.reset_cycle || (matched && number < item.handed_before);
  endfunction

  // A block handed over before the reset may still reach the lane
  // In the recovery scrambled blocks are dropped, and the raw head of the
  // input stage can leave toward the lane only in the first cycle of the
  // reset. It is then offered in the next cycle, so a raw block is awaited
  // until the offers of that cycle have been seen.
  function automatic bit held_before(int lane, notice_t item);
    if (!lane_marker_seen[lane]) begin
      if (cycle > item.reset_cycle) return 0;
      foreach (handed[lane][i]) begin
        if (handed[lane][i].raw && handed[lane][i].number < item.handed_before) return 1;
      end
      return 0;
    end
    foreach (handed[lane][i]) begin
      if (!handed[lane][i].raw && handed[lane][i].number < item.handed_before) return 1;
    end
    return 0;
  endfunction

  // The oldest notice of a lane can take its place now
  // A block that the lane makes itself and holds on a stall, such as the
  // last marker round of a Leave, still goes ahead of the notice while a
  // scrambled block handed over before the reset is to come.
  function automatic bit notice_due(int lane);
    if (i_lane_valid[lane] && !o_lane_ready[lane]) begin
      return !ahead_of(notices[lane][0], offer_cycle[lane], offer_matched[lane], offer_number[lane])
          && (offer_matched[lane] || !held_before(lane, notices[lane][0]));
    end
    return !held_before(lane, notices[lane][0]);
  endfunction

  // Queue the oldest notice of a lane behind the blocks that go ahead of it
  // A notice falls after every block that the lane offered up to the first
  // cycle of the reset and every block of the instance handed over before
  // the reset, whichever comes later, and before every later block.
  function automatic void place_notice(int lane);
    entry_t entry;
    entry.sync = 2'b00;
    entry.raw = '0;
    entry.payload = '0;
    entry.offer_cycle = notices[lane].pop_front().reset_cycle;

    // Order a cut event after the held blocks that went ahead of the notice
    if (have_take[lane] && last_offer_taken[lane] > entry.offer_cycle) begin
      entry.offer_cycle = last_offer_taken[lane];
    end
    entry.arrive_cycle = cycle + longint'(skew[lane] * BLOCK_CYCLES);
    if (delay[lane].size() != 0 && delay[lane][$].arrive_cycle > entry.arrive_cycle) begin
      entry.arrive_cycle = delay[lane][$].arrive_cycle;
    end
    entry.notice  = 1;
    entry.measure = 0;
    delay[lane].push_back(entry);
  endfunction

  // Take blocks and check the lane timing
  always @(posedge i_clk) begin
    entry_t entry;
    logic [SCRAMBLER_W-1:0] state;
    cycle = tb_pkg::cycle;
    if (!i_rst_n) begin
      if (!in_reset) restart();
      in_reset = 1;
      for (int k = 0; k < NUM_LANES; k++) begin
        if (i_lane_valid[k]) error($sformatf("lane %0d offers a block in the core reset", k));
      end
    end else begin
      in_reset = 0;

      // Note the first cycle of every instance reset
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (!i_src_rst_n[s] && src_rst_prev[s]) notices[s].push_back('{cycle, handed_count[s]});
      end

      // Note the blocks that tgr_agg takes from the instances
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (i_src_rst_n[s] && i_src_valid[s] && i_src_ready[s]) begin
          handed[s].push_back('{handed_count[s], i_src_block[s], i_src_raw[s]});
          handed_count[s]++;
          if (handed[s].size() > HANDED_DEPTH) void'(handed[s].pop_front());
        end
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (i_lane_valid[k] && have_take[k] && cycle - last_take[k] < BLOCK_CYCLES) begin
          error($sformatf(
                "lane %0d: block offered %0d cycles after the previous one", k, cycle - last_take[k]
                ));
        end
        if (prev_valid[k] && !prev_ready[k]) begin
          if (!(i_lane_valid[k] && i_lane_block[k] == prev_block[k])) begin
            error($sformatf("lane %0d: block withdrawn or changed before it was taken", k));
          end
        end else if (i_lane_valid[k]) begin
          offer_cycle[k] = cycle;
          match_offer(k);
        end
        if (i_lane_valid[k] && o_lane_ready[k]) begin
          entry.sync = i_lane_block[k][1:0];
          entry.raw = i_lane_block[k][BLOCK_W-1:2];
          state = descrambler[k];
          entry.payload = descramble(entry.raw, state);
          descrambler[k] = state;
          entry.offer_cycle = offer_cycle[k];
          entry.arrive_cycle = cycle + longint'(skew[k] * BLOCK_CYCLES);
          if (delay[k].size() != 0 && delay[k][$].arrive_cycle > entry.arrive_cycle) begin
            entry.arrive_cycle = delay[k][$].arrive_cycle;
          end
          entry.notice  = 0;
          entry.measure = measure;
          // A block that the lane makes itself goes ahead of the notice
          // while a scrambled block handed over before the reset is held
          while (notices[k].size() != 0 && !ahead_of(
              notices[k][0], entry.offer_cycle, offer_matched[k], offer_number[k]
          ) && (offer_matched[k] || !held_before(
              k, notices[k][0]
          ))) begin
            place_notice(k);
          end
          if (notices[k].size() != 0 && entry.offer_cycle > notices[k][0].reset_cycle) held_ahead++;
          if (is_marker(entry.sync, entry.payload)) lane_marker_seen[k] = 1;
          delay[k].push_back(entry);
          last_offer_taken[k] = entry.offer_cycle;
          blocks[k]++;
          have_take[k] = 1;
          last_take[k] = cycle;
        end
      end

      // Place a notice once no block that goes ahead of it can still come
      for (int k = 0; k < NUM_LANES; k++) begin
        while (notices[k].size() != 0 && notice_due(k)) begin place_notice(k);
            end
      end

      // Arrivals after the lane skew
      for (int k = 0; k < NUM_LANES; k++) begin
        while (delay[k].size() != 0 && delay[k][0].arrive_cycle <= cycle) begin
          if (verbose) begin
            note($sformatf(
                 "lane %0d: arrival of a block offered in cycle %0d, %b payload %016h",
                 k,
                 delay[k][0].offer_cycle,
                 delay[k][0].sync,
                 delay[k][0].payload
                 ));
          end
          pending[k].push_back(delay[k].pop_front());
        end
      end
      service();
      check_alignment();
      release_frames(horizon());
    end
    src_rst_prev = i_src_rst_n;
    for (int k = 0; k < NUM_LANES; k++) begin
      prev_valid[k] = i_lane_valid[k] && i_rst_n;
      prev_ready[k] = o_lane_ready[k];
      prev_block[k] = i_lane_block[k];
    end
  end

  // Blocks still on their way
  function automatic int in_flight();
    int count;
    count = 0;
    for (int k = 0; k < NUM_LANES; k++) count += delay[k].size();
    return count;
  endfunction

  // Summary line
  function automatic void report();
    check_handovers(64'hFFFF_FFFF_FFFF_FFFF);

    // Flag a lane whose last marker never came
    // A lane with a block still on offer or in flight may yet show it, and
    // is only named, because the test ends before that block arrives.
    for (int k = 0; k < NUM_LANES; k++) begin
      if (!leaving[k]) continue;
      if (delay[k].size() != 0 || (i_lane_valid[k] && !o_lane_ready[k])) begin
        note($sformatf(
             "lane %0d: last marker of count %0d not yet received at the end, unchecked",
             k,
             leave_count[k]
             ));
      end else begin
        error($sformatf("lane %0d: last marker of count %0d never shown", k, leave_count[k]));
      end
    end
    release_frames(64'hFFFF_FFFF_FFFF_FFFF);
    note($sformatf(
         {
           "%0d restarts, %0d groups, %0d marker rounds (%0d last), %0d handover markers,",
           " %0d frame rounds, %0d idle rounds, %0d PRBS rounds, %0d aborts, %0d cut,",
           " %0d discarded, %0d dropped outside a frame, %0d reset notices (%0d events cut,",
           " %0d blocks held ahead),",
           " deepest alignment queue %0d, %0d errors"
         },
         restarts,
         groups,
         marker_rounds,
         last_marker_rounds,
         handover_markers,
         frame_rounds,
         idle_rounds,
         prbs_rounds,
         aborts,
         cut_frames,
         discarded,
         dropped_outside,
         reset_notices,
         reset_cuts,
         held_ahead,
         max_align,
         errors
         ));
  endfunction

endmodule
