// Merge and bond smoke testbench

module tb_agg_bond;
  import tgr_agg_pkg::*;

  localparam int AM_PERIOD = AM_PERIOD_MIN;
  localparam int START_LEVEL = 4;
  localparam int GUARD = 200000;

  typedef struct {
    logic [1:0]  sync;
    logic [63:0] raw;
    logic [63:0] plain;
    longint      offered;
  } rx_block_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Source FIFO heads
  logic [NUM_SOURCES-1:0] head_valid = '0;
  frame_block_t head[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] pop;
  logic [NUM_SOURCES-1:0] frame_ready = '0;

  // Merged stream
  logic m_valid;
  frame_block_t m_item;
  logic m_ready;
  logic m_busy;
  logic [NUM_SOURCES-1:0] frame_sent;
  logic abort_sent;

  // Independent paths, commands and lanes
  logic [NUM_LANES-1:0] ind_valid = '0;
  ind_block_t ind[NUM_LANES];
  logic [NUM_LANES-1:0] ind_ready;
  logic cmd_valid = 1'b0;
  bond_cmd_t cmd = '{cmd: CMD_BOND, lanes: LANES_1};
  logic cmd_done;
  bond_state_t state;
  logic marker_round;
  logic [NUM_LANES-1:0] lane_valid;
  logic [BLOCK_W-1:0] lane_block[NUM_LANES];
  logic [NUM_LANES-1:0] lane_ready = '0;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int ready_percent = 100;
  int arrive_percent = 60;

  // Fake FIFOs and what the receiver expects per source
  frame_block_t pending[NUM_SOURCES][$];
  frame_block_t fifo[NUM_SOURCES][$];
  bit started[NUM_SOURCES];
  block_t expected[NUM_SOURCES][$];
  frame_block_t merge_expect[$];
  int frames_made[NUM_SOURCES];
  int aborts_made = 0;

  // Merge model
  bit model_locked = 0;
  int model_lock_source = 0;
  int model_last = NUM_SOURCES - 1;
  int frame_pulses[NUM_SOURCES];
  int abort_pulses = 0;
  int picks[NUM_SOURCES];

  // Independent lanes
  ind_block_t ind_queue[NUM_LANES][$];
  ind_block_t ind_sent[NUM_LANES][$];

  // Lane timing
  logic [NUM_LANES-1:0] prev_valid = '0;
  logic [NUM_LANES-1:0] prev_ready = '0;
  logic [BLOCK_W-1:0] prev_block[NUM_LANES];
  longint last_take[NUM_LANES];
  bit have_take[NUM_LANES];
  longint offer_cycle[NUM_LANES];

  // Receiver
  logic [SCRAMBLER_W-1:0] descrambler[NUM_LANES];
  logic [PRBS_W-1:0] prbs_history[NUM_LANES];
  rx_block_t rx_queue[NUM_LANES][$];
  bit member[NUM_LANES];
  bit first_block[NUM_LANES];
  bit idle_allowed[NUM_LANES];
  bit came_on[NUM_LANES];
  longint came_on_offer[NUM_LANES];
  bit previous_hands_over[NUM_LANES];
  bit expect_unchanged[NUM_LANES];
  bit group_active = 0;
  bit group_first = 0;
  int group_lanes = 0;
  longint last_round_offer = -1;
  int rx_marker_rounds = 0;
  int rx_marker_total = 0;
  int since_marker = 0;
  bit prbs_fresh = 1;
  bit rx_open = 0;
  int rx_source = 0;
  int rx_frames[NUM_SOURCES];
  int rx_aborts = 0;
  int rx_handovers[NUM_LANES];
  int frame_rounds = 0;
  int frame_slots = 0;
  int frame_slots_used = 0;
  int prbs_rounds = 0;
  int idle_rounds = 0;
  int marker_pulses = 0;
  int done_pulses = 0;

  tgr_agg_merge u_merge (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_head_valid (head_valid),
      .i_head       (head),
      .o_pop        (pop),
      .i_frame_ready(frame_ready),
      .o_valid      (m_valid),
      .o_item       (m_item),
      .i_ready      (m_ready),
      .o_busy       (m_busy),
      .o_frame_sent (frame_sent),
      .o_abort_sent (abort_sent)
  );

  tgr_agg_bond u_bond (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_valid       (m_valid),
      .i_item        (m_item),
      .o_ready       (m_ready),
      .i_ind_valid   (ind_valid),
      .i_ind         (ind),
      .o_ind_ready   (ind_ready),
      .i_cmd_valid   (cmd_valid),
      .i_cmd         (cmd),
      .o_cmd_done    (cmd_done),
      .i_am_period   (AM_PERIOD_W'(AM_PERIOD)),
      .o_state       (state),
      .o_marker_round(marker_round),
      .o_lane_valid  (lane_valid),
      .o_lane_block  (lane_block),
      .i_lane_ready  (lane_ready)
  );

  always #1 clk = !clk;

  // Record one check
  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_agg_bond: FAIL at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Build frame blocks
  function automatic frame_block_t make_block(int source, logic [1:0] sync, logic [7:0] kind,
                                              bit last);
    frame_block_t entry;
    entry.source = SOURCE_W'(source);
    entry.last = last;
    entry.is_abort = 1'b0;
    entry.block.sync = sync;
    entry.block.payload = {$urandom, $urandom};
    if (sync == SYNC_CTRL) entry.block.payload[7:0] = kind;
    if (kind == BT_HEADER) entry.block.payload[HEADER_SOURCE_LSB+:SOURCE_W] = SOURCE_W'(source);
    if (kind == BT_SERVICE) entry.block.payload[SERVICE_SOURCE_LSB+:SOURCE_W] = SOURCE_W'(source);
    return entry;
  endfunction

  function automatic void push_block(int source, frame_block_t entry);
    pending[source].push_back(entry);
    expected[source].push_back(entry.block);
  endfunction

  // Queue random frames of one source
  function automatic void add_frames(int source, int count, int max_data);
    frame_block_t entry;
    int kind;
    int data_count;
    for (int n = 0; n < count; n++) begin
      kind = $urandom_range(0, 9);
      frames_made[source]++;
      if (kind < 2) begin
        push_block(source, make_block(source, SYNC_CTRL, BT_SERVICE, 1));
        continue;
      end
      data_count = $urandom_range(0, max_data);
      push_block(source, make_block(source, SYNC_CTRL, BT_HEADER, 0));
      for (int d = 0; d < data_count; d++) begin
        push_block(source, make_block(source, SYNC_DATA, 8'h00, 0));
      end
      if (kind == 9) begin
        entry = make_block(source, SYNC_CTRL, BT_ABORT, 1);
        entry.is_abort = 1'b1;
        entry.block.payload = '0;
        entry.block.payload[7:0] = BT_ABORT;
        entry.block.payload[ABORT_SOURCE_LSB+:SOURCE_W] = SOURCE_W'(source);
        entry.block.payload[ABORT_REASON_LSB+:ABORT_REASON_W] = ABORT_PROTOCOL;
        push_block(source, entry);
        aborts_made++;
      end else begin
        push_block(source, make_block(source, SYNC_CTRL, BT_TRAILER, 1));
      end
    end
  endfunction

  // Queue blocks for one independent lane
  function automatic void add_ind(int lane, int count, bit raw);
    ind_block_t entry;
    for (int n = 0; n < count; n++) begin
      entry.raw = raw;
      entry.block.sync = ($urandom_range(0, 1) == 0) ? SYNC_DATA : SYNC_CTRL;
      entry.block.payload = {$urandom, $urandom};
      ind_queue[lane].push_back(entry);
    end
  endfunction

  // Decide whether the oldest unstarted frame of a source is ready
  function automatic bit fifo_frame_ready(int source);
    int index;
    int first;
    index = 0;
    if (started[source]) begin
      while (index < fifo[source].size() && !fifo[source][index].last) index++;
      index++;
    end
    first = index;
    while (index < fifo[source].size()) begin
      if (fifo[source][index].last || index - first + 1 >= START_LEVEL) return 1;
      index++;
    end
    return 0;
  endfunction

  // Descramble one payload serially, P[0] first
  function automatic logic [63:0] descramble(int lane, logic [63:0] raw);
    logic [63:0] payload;
    for (int i = 0; i < 64; i++) begin
      payload[i] = raw[i] ^ descrambler[lane][38] ^ descrambler[lane][57];
      descrambler[lane] = {descrambler[lane][SCRAMBLER_W-2:0], raw[i]};
    end
    return payload;
  endfunction

  // Run a serial PRBS-31 generator for one payload
  function automatic logic [63:0] prbs_expected(int lane);
    logic [63:0] payload;
    for (int i = 0; i < 64; i++) begin
      payload[i] = prbs_history[lane][30] ^ prbs_history[lane][27];
      prbs_history[lane] = {prbs_history[lane][PRBS_W-2:0], payload[i]};
    end
    return payload;
  endfunction

  function automatic bit is_marker(rx_block_t entry);
    return entry.sync == SYNC_CTRL && entry.plain[7:0] == BT_MARKER
        && entry.plain[MARKER_PATTERN_LSB+:MARKER_PATTERN_W] == MARKER_PATTERN
        && entry.plain[15:13] == 3'b000;
  endfunction

  function automatic bit is_idle(rx_block_t entry);
    return entry.sync == SYNC_CTRL && entry.plain == {56'd0, BT_IDLE};
  endfunction

  function automatic int lanes_of(logic [1:0] code);
    return (code == 2'd0) ? 1 : (code == 2'd1) ? 2 : 4;
  endfunction

  // Restart the receiver, as after a core reset of the bond
  function automatic void restart_receiver();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      descrambler[lane] = '1;
      rx_queue[lane].delete();
      member[lane] = 0;
      first_block[lane] = 1;
      idle_allowed[lane] = 1;
      came_on[lane] = 0;
      previous_hands_over[lane] = 0;
      expect_unchanged[lane] = 0;
      have_take[lane] = 0;
    end
    group_active = 0;
    rx_marker_rounds = 0;
    since_marker = 0;
    prbs_fresh = 1;
    rx_open = 0;
  endfunction

  // Continue the merged stream with one frame round block
  function automatic void merged_block(rx_block_t entry);
    int source;
    block_t front;
    logic [7:0] kind;
    kind = entry.plain[7:0];
    if (entry.sync == SYNC_DATA) begin
      check(rx_open, "data block outside a frame");
      source = rx_source;
    end else if (kind == BT_HEADER) begin
      check(!rx_open, "header inside a frame");
      source = int'(entry.plain[HEADER_SOURCE_LSB+:SOURCE_W]);
      rx_open = 1;
      rx_source = source;
    end else if (kind == BT_SERVICE) begin
      check(!rx_open, "service block inside a frame");
      source = int'(entry.plain[SERVICE_SOURCE_LSB+:SOURCE_W]);
      rx_frames[source]++;
    end else if (kind == BT_TRAILER || kind == BT_ABORT) begin
      check(rx_open, "trailer or abort outside a frame");
      source = rx_source;
      if (kind == BT_ABORT) begin
        check(int'(entry.plain[ABORT_SOURCE_LSB+:SOURCE_W]) == source,
              "abort names another source");
        rx_aborts++;
      end
      rx_frames[source]++;
      rx_open = 0;
    end else begin
      check(0, $sformatf("control block of type %02h in a frame round", kind));
      return;
    end
    check(expected[source].size() != 0, $sformatf("block of source %0d with none expected", source
          ));
    if (expected[source].size() == 0) return;
    front = expected[source].pop_front();
    check(front.sync == entry.sync && front.payload == entry.plain, $sformatf(
          "source %0d block %b/%016h, expected %b/%016h",
          source,
          entry.sync,
          entry.plain,
          front.sync,
          front.payload
          ));
  endfunction

  // Handle one block of a lane outside the bonded group
  function automatic void lane_block_alone(int lane, rx_block_t entry);
    ind_block_t front;
    bit unchanged;
    unchanged = 0;
    if (is_marker(entry)) begin
      check(entry.plain[MARKER_LAST_BIT], "lone marker without last");
      check(int'(entry.plain[MARKER_LANE_LSB+:LANE_W]) == lane, "handover marker of another lane");
      check(entry.plain[MARKER_LANES_LSB+:2] == LANES_4, "handover marker lanes code not 2");
      check(int'(entry.plain[MARKER_COUNT_LSB+:MARKER_COUNT_W]) == (rx_marker_rounds % 65536),
            "handover marker count differs from the next marker round");
      check(!previous_hands_over[lane], "handover marker not needed");
      rx_handovers[lane]++;
      expect_unchanged[lane] = 1;
    end else if (is_idle(entry) && idle_allowed[lane]) begin
      idle_allowed[lane] = 0;
      if (came_on[lane]) came_on_offer[lane] = entry.offered;
    end else begin
      check(ind_sent[lane].size() != 0, $sformatf(
            "unexpected block %b/%016h on lane %0d", entry.sync, entry.raw, lane));
      if (ind_sent[lane].size() == 0) return;
      front = ind_sent[lane].pop_front();
      unchanged = !front.raw;
      if (front.raw) begin
        check(front.block.sync == entry.sync && front.block.payload == entry.plain, $sformatf(
              "raw block on lane %0d descrambled to %016h, sent %016h",
              lane,
              entry.plain,
              front.block.payload
              ));
      end else begin
        check(front.block.sync == entry.sync && front.block.payload == entry.raw, $sformatf(
              "instance block on lane %0d changed to %016h, sent %016h",
              lane,
              entry.raw,
              front.block.payload
              ));
        check(previous_hands_over[lane], "instance block without a handover marker");
      end
    end
    if (!is_marker(entry)) begin
      check(!expect_unchanged[lane] || unchanged, "handover marker not followed by instance block");
      expect_unchanged[lane] = 0;
    end
    previous_hands_over[lane] = unchanged || (is_marker(entry) && entry.plain[MARKER_LAST_BIT]);
  endfunction

  // Handle one round of the bonded group
  function automatic void group_round();
    rx_block_t entries[NUM_LANES];
    bit markers;
    bit any_marker;
    bit last;
    bit seen_idle;
    int count;
    for (int lane = 0; lane < group_lanes; lane++) begin
      entries[lane] = rx_queue[lane].pop_front();
      check(entries[lane].offered == entries[0].offered, $sformatf(
            "round blocks offered in cycles %0d and %0d", entries[0].offered, entries[lane].offered
            ));
      previous_hands_over[lane] = is_marker(entries[lane]) && entries[lane].plain[MARKER_LAST_BIT];
    end
    markers = 1;
    any_marker = 0;
    for (int lane = 0; lane < group_lanes; lane++) begin
      markers = markers && is_marker(entries[lane]);
      any_marker = any_marker || is_marker(entries[lane]);
    end

    // Check a marker round
    if (markers) begin
      last  = entries[0].plain[MARKER_LAST_BIT];
      count = int'(entries[0].plain[MARKER_COUNT_LSB+:MARKER_COUNT_W]);
      for (int lane = 0; lane < group_lanes; lane++) begin
        check(int'(entries[lane].plain[MARKER_LANE_LSB+:LANE_W]) == lane, "marker lane number");
        check(lanes_of(entries[lane].plain[MARKER_LANES_LSB+:2]) == group_lanes,
              "marker lanes code");
        check(entries[lane].plain[MARKER_LAST_BIT] == last, "marker last bits differ");
        check(int'(entries[lane].plain[MARKER_COUNT_LSB+:MARKER_COUNT_W]) == count,
              "marker counts differ");
      end
      check(count == rx_marker_rounds % 65536, $sformatf(
            "marker count %0d, expected %0d", count, rx_marker_rounds % 65536));
      if (!last && !group_first) begin
        check(since_marker == AM_PERIOD - 1, $sformatf(
              "periodic marker round after %0d rounds", since_marker));
      end
      group_first = 0;
      rx_marker_rounds++;
      rx_marker_total++;
      since_marker = 0;
      if (last) begin
        check(!rx_open, "last marker round inside a frame");
        last_round_offer = entries[0].offered;
        group_active = 0;
        for (int lane = 0; lane < group_lanes; lane++) begin
          member[lane] = 0;
        end
      end
      return;
    end
    check(!any_marker, "marker round with blocks other than markers");
    check(!group_first, "group started without a marker round");
    check(since_marker < AM_PERIOD - 1, $sformatf(
          "round %0d after a marker round is not a marker round", since_marker + 1));
    since_marker++;

    // Check a PRBS round
    if (entries[0].sync == SYNC_DATA && !rx_open) begin
      for (int lane = 0; lane < group_lanes; lane++) begin
        if (prbs_fresh) prbs_history[lane] = '1;
        check(entries[lane].sync == SYNC_DATA && entries[lane].raw == prbs_expected(lane),
              $sformatf("PRBS block %016h on lane %0d", entries[lane].raw, lane));
      end
      prbs_fresh = 0;
      prbs_rounds++;
      return;
    end

    // Continue the merged stream
    prbs_fresh = 1;
    seen_idle  = 0;
    frame_rounds++;
    frame_slots += group_lanes;
    for (int lane = 0; lane < group_lanes; lane++) begin
      if (is_idle(entries[lane])) begin
        seen_idle = 1;
      end else begin
        check(!seen_idle, "frame block above an idle");
        frame_slots_used++;
        merged_block(entries[lane]);
      end
    end
    if (entries[0].sync == SYNC_CTRL && is_idle(entries[0])) idle_rounds++;
  endfunction

  // Work through the blocks each lane has received
  function automatic void run_receiver();
    bit progress;
    rx_block_t entry;
    int code;
    progress = 1;
    while (progress) begin
      progress = 0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (member[lane] || rx_queue[lane].size() == 0) continue;
        entry = rx_queue[lane][0];
        if (first_block[lane]) begin
          check(is_idle(entry), $sformatf("first block on lane %0d after reset is not an idle", lane
                ));
          first_block[lane] = 0;
        end
        if (is_marker(entry) && !entry.plain[MARKER_LAST_BIT]) begin
          member[lane] = 1;
          if (came_on[lane]) begin
            check(!idle_allowed[lane], $sformatf("lane %0d joined without its idle", lane));
            check(came_on_offer[lane] == last_round_offer, $sformatf(
                  "idle of lane %0d not in the last marker round", lane));
            came_on[lane] = 0;
          end
          progress = 1;
          continue;
        end
        void'(rx_queue[lane].pop_front());
        lane_block_alone(lane, entry);
        progress = 1;
      end

      // Form the group from markers on lanes 0 upward
      if (!group_active && member[0]) begin
        code = int'(rx_queue[0][0].plain[MARKER_LANES_LSB+:2]);
        group_lanes = lanes_of(2'(code));
        group_active = 1;
        for (int lane = 0; lane < group_lanes; lane++) begin
          group_active = group_active && member[lane];
        end
        group_first = group_active;
      end
      while (group_active) begin
        for (int lane = 0; lane < group_lanes; lane++) begin
          if (rx_queue[lane].size() == 0) return;
        end
        group_round();
        progress = 1;
      end
    end
  endfunction

  // Check the lanes, then take their blocks
  function automatic void watch_lanes();
    rx_block_t entry;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_valid[lane] && !prev_valid[lane]) begin
        offer_cycle[lane] = cycle;
        if (have_take[lane]) begin
          check(cycle - last_take[lane] >= longint'(BLOCK_CYCLES), $sformatf(
                "lane %0d block offered %0d cycles after a take", lane, cycle - last_take[lane]));
        end
      end
      if (prev_valid[lane] && !prev_ready[lane]) begin
        check(lane_valid[lane] && lane_block[lane] == prev_block[lane], $sformatf(
              "lane %0d block changed while stalled", lane));
      end
      if (lane_valid[lane] && lane_ready[lane]) begin
        entry.sync = lane_block[lane][1:0];
        entry.raw = lane_block[lane][BLOCK_W-1:2];
        entry.plain = descramble(lane, entry.raw);
        entry.offered = offer_cycle[lane];
        rx_queue[lane].push_back(entry);
        have_take[lane] = 1;
        last_take[lane] = cycle;
      end
    end
  endfunction

  // Check the merge pick against its model, then update the FIFOs
  function automatic void watch_merge();
    logic [NUM_SOURCES-1:0] request;
    logic [NUM_SOURCES-1:0] expect_pop;
    bit space;
    int pick;
    frame_block_t front;
    space = !m_valid || m_ready;
    expect_pop = '0;
    if (model_locked) begin
      if (space && head_valid[model_lock_source]) expect_pop[model_lock_source] = 1'b1;
    end else begin
      request = ((frame_ready & head_valid) != '0) ? (frame_ready & head_valid) : head_valid;
      if (space && request != '0) begin
        pick = model_last;
        for (int step = 1; step <= NUM_SOURCES; step++) begin
          if (request[(model_last+step)%NUM_SOURCES]) begin
            pick = (model_last + step) % NUM_SOURCES;
            break;
          end
        end
        expect_pop[pick] = 1'b1;
        model_last = pick;
        picks[pick]++;
      end
    end
    check(pop == expect_pop, $sformatf("merge popped %b, model pops %b", pop, expect_pop));
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (expect_pop[source] && fifo[source].size() != 0) begin
        front = fifo[source].pop_front();
        merge_expect.push_back(front);
        model_locked = !front.last;
        model_lock_source = source;
        started[source] = !front.last;
      end
    end

    // Check the merged stream and its counter pulses
    if (m_valid && m_ready) begin
      check(merge_expect.size() != 0, "merged block with nothing popped");
      if (merge_expect.size() != 0) begin
        front = merge_expect.pop_front();
        check(m_item == front, "merged block differs from the popped head");
      end
      check(frame_sent == (m_item.last ? NUM_SOURCES'(1) << m_item.source : '0),
            "frame pulse differs from the block taken");
      check(abort_sent == m_item.is_abort, "abort pulse differs from the block taken");
    end else begin
      check(frame_sent == '0 && !abort_sent, "counter pulse without a take");
    end
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (frame_sent[source]) frame_pulses[source]++;
    end
    if (abort_sent) abort_pulses++;

    // Let blocks arrive at the FIFOs
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (pending[source].size() != 0 && fifo[source].size() < SRC_DEPTH && $urandom_range(
              0, 99
          ) < arrive_percent) begin
        fifo[source].push_back(pending[source].pop_front());
      end
    end
  endfunction

  // Drive the sources and the serializers
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      check(lane_valid == '0, "block offered during reset");
      restart_receiver();
      model_locked = 0;
      model_last   = NUM_SOURCES - 1;
    end else begin
      watch_lanes();
      run_receiver();
      watch_merge();
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (ind_valid[lane] && ind_ready[lane]) begin
          ind_sent[lane].push_back(ind_queue[lane].pop_front());
        end
      end
      if (m_valid && m_ready) begin
        check(!state.mode.prbs || (cmd_valid && cmd.cmd == CMD_PRBS_OFF),
              "merged block taken during PRBS mode");
      end
      if (marker_round) marker_pulses++;
      if (cmd_done) begin
        done_pulses++;
        check(cmd_valid, "done pulse without a command");
        check((lane_valid & ~prev_valid) != '0, "done pulse outside the offer of a round");
      end
    end

    // Present the FIFO heads and the independent blocks
    for (int source = 0; source < NUM_SOURCES; source++) begin
      head_valid[source] <= fifo[source].size() != 0;
      if (fifo[source].size() != 0) head[source] <= fifo[source][0];
      frame_ready[source] <= fifo_frame_ready(source);
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!(ind_valid[lane] && !ind_ready[lane])) begin
        ind_valid[lane] <= rst_n && ind_queue[lane].size() != 0;
        if (ind_queue[lane].size() != 0) ind[lane] <= ind_queue[lane][0];
      end
      prev_block[lane] = lane_block[lane];
      lane_ready[lane] <= $urandom_range(0, 99) < ready_percent;
    end
    prev_valid = lane_valid & {NUM_LANES{rst_n}};
    prev_ready = lane_ready;
  end

  // Run one lane command to its done pulse
  task automatic run_cmd(bond_cmd_e kind, lanes_e lanes);
    int guard;
    bond_state_t entry_state;
    entry_state = state;
    $display("tb_agg_bond: command %s, lanes code %0d", kind.name(), lanes);
    if (kind == CMD_RESIZE) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if ((lanes == LANES_4 || (lanes == LANES_2 && lane < 2)) && !entry_state.lane_on[lane]) begin
          idle_allowed[lane] = 1;
          came_on[lane] = 1;
        end
      end
    end
    cmd_valid <= 1'b1;
    cmd <= '{cmd: kind, lanes: lanes};
    guard = 0;
    @(posedge clk);
    while (!cmd_done && guard < GUARD) begin
      @(posedge clk);
      guard++;
    end
    check(guard < GUARD, $sformatf("command %s not done", kind.name()));
    cmd_valid <= 1'b0;
    unique case (kind)
      CMD_BOND, CMD_RESIZE: begin
        check(state.mode.bonded && state.mode.lanes == lanes && !state.mode.prbs,
              "mode in force after the command");
        check(
            state.lane_on == ((lanes == LANES_1) ? 4'b0001 : (lanes == LANES_2) ? 4'b0011 :
                                4'b1111),
            "lanes on after the command");
      end
      CMD_UNBOND: begin
        check(!state.mode.bonded && state.lane_on == 4'b1111, "independent mode after the command");
      end
      CMD_PRBS_ON: check(state.mode.prbs, "PRBS mode not in force");
      default: check(!state.mode.prbs, "PRBS mode still in force");
    endcase
    @(posedge clk);
  endtask

  // Wait until a condition or the guard
  task automatic wait_frames();
    int guard;
    guard = 0;
    while (guard < GUARD) begin
      bit busy;
      busy = m_busy;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        busy = busy || pending[source].size() != 0 || fifo[source].size() != 0
            || expected[source].size() != 0;
      end
      if (!busy) break;
      @(posedge clk);
      guard++;
    end
    check(guard < GUARD, "frames not delivered");
  endtask

  task automatic wait_fifos();
    int guard;
    guard = 0;
    while (guard < GUARD) begin
      bit busy;
      busy = m_busy;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        busy = busy || pending[source].size() != 0 || fifo[source].size() != 0;
      end
      if (!busy) break;
      @(posedge clk);
      guard++;
    end
    check(guard < GUARD, "FIFOs not drained");
  endtask

  task automatic wait_ind();
    int guard;
    guard = 0;
    while (guard < GUARD) begin
      bit busy;
      busy = ind_valid != '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        busy = busy || ind_queue[lane].size() != 0 || ind_sent[lane].size() != 0;
      end
      if (!busy) break;
      @(posedge clk);
      guard++;
    end
    check(guard < GUARD, "independent blocks not delivered");
  endtask

  task automatic wait_lanes();
    int guard;
    guard = 0;
    while (lane_valid != '0 && guard < GUARD) begin
      @(posedge clk);
      guard++;
    end
    @(posedge clk);
    check(guard < GUARD, "lanes not emptied");
  endtask

  task automatic add_all_frames(int count, int max_data);
    for (int source = 0; source < NUM_SOURCES; source++) add_frames(source, count, max_data);
  endtask

  initial begin
    int start_rounds;
    int start_slots;
    int start_used;
    int start_markers;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      head[source] = '0;
      started[source] = 0;
      frames_made[source] = 0;
      frame_pulses[source] = 0;
      rx_frames[source] = 0;
      picks[source] = 0;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ind[lane] = '0;
      rx_handovers[lane] = 0;
      prev_block[lane] = '0;
      last_take[lane] = 0;
      offer_cycle[lane] = 0;
      came_on_offer[lane] = 0;
    end
    restart_receiver();

    $display("tb_agg_bond: reset, idle round, independent lanes");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    ready_percent = 70;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      add_ind(lane, 3, 1);
    end
    wait_ind();
    repeat (10) @(posedge clk);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      add_ind(lane, 12, 0);
    end
    wait_ind();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      check(rx_handovers[lane] == 1, $sformatf(
            "%0d handover markers on lane %0d, expected 1", rx_handovers[lane], lane));
    end

    $display("tb_agg_bond: bonded at N = 1 with stalls");
    run_cmd(CMD_BOND, LANES_1);
    add_all_frames(10, 8);
    repeat (400) @(posedge clk);
    run_cmd(CMD_RESIZE, LANES_2);
    add_all_frames(10, 8);
    repeat (300) @(posedge clk);

    $display("tb_agg_bond: grow to N = 4 inside the stream");
    run_cmd(CMD_RESIZE, LANES_4);
    add_all_frames(20, 12);
    repeat (200) @(posedge clk);

    $display("tb_agg_bond: bonded PRBS with frames waiting");
    run_cmd(CMD_PRBS_ON, LANES_4);
    repeat (400) @(posedge clk);
    run_cmd(CMD_PRBS_OFF, LANES_4);
    run_cmd(CMD_PRBS_ON, LANES_4);
    repeat (100) @(posedge clk);
    run_cmd(CMD_PRBS_OFF, LANES_4);
    wait_frames();

    $display("tb_agg_bond: block slots at N = 4 with ready frames");
    ready_percent  = 100;
    arrive_percent = 100;
    add_all_frames(60, 20);
    repeat (100) @(posedge clk);
    start_rounds = frame_rounds;
    start_slots = frame_slots;
    start_used = frame_slots_used;
    start_markers = rx_marker_rounds;
    repeat (1800) @(posedge clk);
    $display(
        "tb_agg_bond: %0d of %0d slots of %0d frame rounds carried frame blocks, %0d marker rounds",
        frame_slots_used - start_used, frame_slots - start_slots, frame_rounds - start_rounds,
        rx_marker_rounds - start_markers);
    check((frame_slots_used - start_used) * 100 >= (frame_slots - start_slots) * 95,
          "fewer than 95 % of the frame round slots used with frames waiting");
    check(frame_rounds - start_rounds >= 250, "rounds not offered every six cycles");
    wait_frames();

    $display("tb_agg_bond: sparse arrivals at N = 4, frames run dry");
    ready_percent  = 90;
    arrive_percent = 3;
    start_rounds   = idle_rounds;
    add_all_frames(6, 10);
    repeat (300) @(posedge clk);
    run_cmd(CMD_RESIZE, LANES_2);
    repeat (200) @(posedge clk);
    run_cmd(CMD_RESIZE, LANES_4);
    repeat (200) @(posedge clk);
    run_cmd(CMD_PRBS_ON, LANES_4);
    repeat (60) @(posedge clk);
    run_cmd(CMD_PRBS_OFF, LANES_4);
    wait_frames();
    check(idle_rounds - start_rounds >= 20, $sformatf(
          "%0d idle rounds with sparse arrivals", idle_rounds - start_rounds));

    $display("tb_agg_bond: shrink to N = 1, then leave");
    ready_percent  = 70;
    arrive_percent = 40;
    add_all_frames(8, 6);
    repeat (150) @(posedge clk);
    run_cmd(CMD_RESIZE, LANES_1);
    wait_fifos();
    run_cmd(CMD_UNBOND, LANES_1);
    wait_frames();

    $display("tb_agg_bond: independent lanes after bonded mode");
    for (int lane = 0; lane < NUM_LANES; lane++) add_ind(lane, 10, 0);
    wait_ind();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      check(rx_handovers[lane] == 1, $sformatf(
            "handover marker on lane %0d after a last marker", lane));
    end

    $display("tb_agg_bond: bonded at N = 4 with independent blocks still waiting");
    ready_percent = 100;
    repeat (10) @(posedge clk);
    for (int lane = 0; lane < NUM_LANES; lane++) add_ind(lane, 3, 0);
    repeat (2) @(posedge clk);
    run_cmd(CMD_BOND, LANES_4);
    ready_percent = 70;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      check(ind_queue[lane].size() == 0, $sformatf("lane %0d bonded with a block waiting", lane));
    end
    add_all_frames(12, 10);
    wait_fifos();
    run_cmd(CMD_UNBOND, LANES_4);
    wait_frames();
    for (int lane = 0; lane < NUM_LANES; lane++) add_ind(lane, 4, 0);
    wait_ind();

    $display("tb_agg_bond: core reset");
    repeat (20) @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) add_ind(lane, 2, 1);
    wait_ind();
    repeat (20) @(posedge clk);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      check(!first_block[lane], $sformatf("no idle on lane %0d after the core reset", lane));
    end

    $display("tb_agg_bond: core reset, then bonded at N = 2 at once");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_cmd(CMD_BOND, LANES_2);
    add_all_frames(6, 8);
    wait_fifos();
    run_cmd(CMD_UNBOND, LANES_2);
    wait_frames();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      check(!first_block[lane], $sformatf("no idle on lane %0d after the second reset", lane));
    end
    wait_lanes();

    // Compare the totals
    for (int source = 0; source < NUM_SOURCES; source++) begin
      check(rx_frames[source] == frames_made[source], $sformatf(
            "source %0d: %0d frames received, %0d made",
            source,
            rx_frames[source],
            frames_made[source]
            ));
      check(frame_pulses[source] == frames_made[source], $sformatf(
            "source %0d: %0d frame pulses, %0d frames made",
            source,
            frame_pulses[source],
            frames_made[source]
            ));
    end
    check(abort_pulses == aborts_made && rx_aborts == aborts_made, $sformatf(
          "%0d abort pulses, %0d aborts received, %0d made", abort_pulses, rx_aborts, aborts_made));
    check(marker_pulses == rx_marker_total, "marker round pulses differ from the rounds");
    check(prbs_rounds > 0, "no PRBS round received");
    check(done_pulses == 17, $sformatf("%0d done pulses, expected 17", done_pulses));
    $display("tb_agg_bond: %0d cycles, %0d frame rounds with %0d idle slots, %0d idle rounds",
             cycle, frame_rounds, frame_slots - frame_slots_used, idle_rounds);
    $display("tb_agg_bond: %0d PRBS rounds, %0d marker rounds, picks %0d %0d %0d %0d", prbs_rounds,
             rx_marker_total, picks[0], picks[1], picks[2], picks[3]);
    $display("tb_agg_bond: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
