// Register, progress and round checks

  // Count cycles between falling edges so every sampling process sees one value
  always @(negedge clk) cycle++;

  // Register file of tgr_agg and the unmapped selects
  longint unsigned agg_writes = 0;
  longint unsigned agg_reads = 0;
  longint unsigned unmapped_accesses = 0;

  // Mode in force in tgr_agg, followed for the survivor bound of a register-file reset
  // A STATUS read with no step running gives the mode. A MODE write, or the
  // MODE reset of a register-file reset, starts the step that applies from
  // the next cycle, and a core reset of tgr_agg starts the recovery toward
  // the MODE of the first cycle after it. A step ends when lane 0 offers its
  // last round: the first marker round of Enter and of the recovery toward
  // bonded mode, the marker round of the new N of a Resize, the last marker
  // round of a Leave, and the first frame or idle round after PRBS off.
  // Where the ports cannot tell two modes apart, the larger figure is kept
  // until a STATUS read shows no step running. A step that starts later
  // than the next cycle holds no more than the mode it leaves. The first
  // PRBS round of PRBS on looks like a frame round, so PRBS on keeps 41 + N
  // in bonded PRBS mode. The recovery toward independent mode ends unseen,
  // so it keeps 5, or 38 of Enter once MODE asks for bonding. A core reset
  // of tgr_agg is taken as 45 while it lasts.
  force_e force_state = FORCE_UNSURE;
  int force_lanes = LANES;
  int force_target = 0;
  bit force_agg_reset = 1;
  longint unsigned force_changes = 0;

  function automatic int mode_lanes_of(logic [31:0] value);
    if (!value[0]) return 0;
    return 1 << value[2:1];
  endfunction

  function automatic void force_set(force_e state, int lanes, int target = 0);
    if (verbose && (state != force_state || lanes != force_lanes)) begin
      info($sformatf("mode in force followed to %s at %0d lanes", state.name(), lanes));
    end
    if (state != force_state) force_changes++;
    force_state  = state;
    force_lanes  = lanes;
    force_target = target;
  endfunction

  // A STATUS read with no step running shows the mode in force
  // The mode followed so far must be that mode, or a step or recovery
  // whose figure is no smaller.
  function automatic void note_status(logic [31:0] value);
    force_e state;
    int lanes;
    bit agrees;
    if (!agg_rst_n || value[tgr_agg_pkg::STATUS_CHANGE_BIT]) return;
    lanes = 1 << value[tgr_agg_pkg::STATUS_LANES_LSB+:2];
    if (!value[tgr_agg_pkg::STATUS_BONDED_BIT]) begin
      state = FORCE_INDEPENDENT;
      lanes = 0;
    end else if (value[tgr_agg_pkg::STATUS_PRBS_BIT]) begin
      state = FORCE_PRBS;
    end else begin
      state = FORCE_BONDED;
    end
    if (force_state inside {FORCE_INDEPENDENT, FORCE_BONDED, FORCE_PRBS}) begin
      agrees = force_state == state && force_lanes == lanes;
    end else begin
      agrees = held_frames_bound(force_state, force_lanes) >= held_frames_bound(state, lanes);
    end
    check(agrees, $sformatf(
          "STATUS 0x%08h shows no step running, the bench followed %s at %0d lanes", value,
          force_state.name(), force_lanes));
    force_set(state, lanes);
  endfunction

  // Follow the mode in force from lane 0 and MODE, once a cycle
  // A marker round of another N than expected leaves the bench unsure below
  // 41 + N of that marker.
  function automatic void force_follow();
    logic [SCRAMBLER_BITS-1:0] history;
    logic [63:0] payload;
    logic [31:0] mode;
    block_kind_e kind;
    bit last;
    int lanes;
    if (!agg_rst_n || agg_model == null) begin
      force_agg_reset = 1;
      force_set(FORCE_UNSURE, LANES);
      return;
    end
    mode = agg_model.mode;
    if (force_agg_reset) begin
      force_agg_reset = 0;
      if (mode[0]) force_set(FORCE_RECOVERY_BONDED, mode_lanes_of(mode));
      else force_set(FORCE_RECOVERY_INDEPENDENT, 0);
    end

    // Read the block offered on lane 0 in this cycle
    kind = KIND_OTHER;
    last = 0;
    lanes = 0;
    if (lane_valid[0]) begin
      history = g_lane[0].u_lane.history;
      payload = descramble(history, lane_block[0][65:2]);
      kind = block_kind({payload, lane_block[0][1:0]});
      last = payload[tgr_agg_pkg::MARKER_LAST_BIT];
      lanes = 1 << payload[tgr_agg_pkg::MARKER_LANES_LSB+:2];
    end

    // End the step whose last round is offered
    if (kind == KIND_MARKER && !last) begin
      case (force_state)
        FORCE_ENTER, FORCE_RECOVERY_BONDED: force_set(FORCE_BONDED, lanes);
        FORCE_RESIZE: if (lanes == force_target) force_set(FORCE_BONDED, lanes);
        FORCE_LEAVE, FORCE_BONDED, FORCE_PRBS, FORCE_PRBS_ON, FORCE_PRBS_OFF:
        if (lanes != force_lanes) force_set(FORCE_UNSURE, lanes);
        default: force_set(FORCE_UNSURE, lanes);
      endcase
    end else if (kind == KIND_MARKER && force_state == FORCE_LEAVE) begin
      force_set(FORCE_INDEPENDENT, 0);
    end else if (lane_valid[0] && kind != KIND_MARKER && kind != KIND_DATA &&
                 force_state == FORCE_PRBS_OFF) begin
      force_set(FORCE_BONDED, force_lanes);
    end

    // Start the step that applies
    case (force_state)
      FORCE_INDEPENDENT, FORCE_RECOVERY_INDEPENDENT: begin
        if (mode[0]) force_set(FORCE_ENTER, 0, mode_lanes_of(mode));
      end
      FORCE_BONDED: begin
        if (!mode[0]) force_set(FORCE_LEAVE, force_lanes);
        else if (mode_lanes_of(mode) != force_lanes)
          force_set(FORCE_RESIZE, force_lanes, mode_lanes_of(mode));
        else if (mode[3]) force_set(FORCE_PRBS_ON, force_lanes);
      end
      FORCE_PRBS: begin
        if (!mode[3] || mode_lanes_of(mode) != force_lanes) force_set(FORCE_PRBS_OFF, force_lanes);
      end
      default: ;
    endcase
  endfunction

  // Give each chip model the bound of the mode in force and its lane level
  // A standalone instance whose frames the bench decodes takes the rule of
  // tgr_top, settled from the offers on its own lane.
  always @(negedge clk) begin
    force_follow();
    for (int k = 0; k < INSTANCES; k++) begin
      if (models[k] != null) begin
        models[k].lane_frames = held_frames_bound(force_state, force_lanes);
        models[k].lane_raw = probe_raw[k];
      end
      if (models[INSTANCES+k] != null && board_active[INSTANCES+k]) begin
        models[INSTANCES+k].lane_raw = ref_lane_raw[k];
        models[INSTANCES+k].lane_frames = ref_lane_raw[k] ? LANE_FRAMES_RAW : LANE_FRAMES_PACED;
        models[INSTANCES+k].lane_watched = 1;
      end
    end
  end

  always @(posedge clk) begin
    logic [31:0] value;
    logic [31:0] mask;
    bit error;
    if (!presetn) begin
      agg_model.apb_reset();
      u_rx.am_period = agg_model.am_period;
      u_rx.am_period_changed = 1;
    end else if (psel && penable && pready) begin
      if (paddr[14:12] == SELECT_AGG) begin
        if (pwrite) begin
          agg_writes++;
          if (paddr[11:0] == tgr_agg_pkg::AGG_REG_AM_PERIOD && !pslverr) begin
            u_rx.am_period = int'(pwdata);
            u_rx.am_period_changed = 1;
          end
          check(agg_model.write(paddr[11:0], pwdata, pstrb, pslverr), $sformatf(
                "tgr_agg: APB write 0x%08h to 0x%03h (strobe %b) answered error %0d",
                pwdata,
                paddr[11:0],
                pstrb,
                pslverr
                ));
        end else begin
          agg_reads++;
          error = !agg_model.read_value(paddr[11:0], value, mask);
          if (paddr[11:0] == tgr_agg_pkg::AGG_REG_STATUS && !pslverr) note_status(prdata);
          check(pslverr == error, $sformatf(
                "tgr_agg: APB read of 0x%03h answered error %0d", paddr[11:0], pslverr));
          if (!error) begin
            check((prdata & mask) == (value & mask), $sformatf(
                  "tgr_agg: APB read of 0x%03h returned 0x%08h, expected 0x%08h mask 0x%08h",
                  paddr[11:0],
                  prdata,
                  value,
                  mask
                  ));
          end
        end
      end else if (paddr[14:12] > SELECT_AGG) begin
        unmapped_accesses++;
        check(pslverr && prdata == 0, $sformatf(
              "APB %s of 0x%04h answered error %0d data 0x%08h",
              pick(pwrite, "write", "read"),
              paddr,
              pslverr,
              prdata
              ));
      end
    end
  end

  a_pready_in_reset :
  assert property (@(posedge clk) !presetn |-> !pready)
  else check(0, "o_pready high during the register-file reset");

  // The lane outputs come from flops, so check them from the second cycle of the reset
  bit agg_rst_seen = 0;

  always @(posedge clk) begin
    if (!agg_rst_n && agg_rst_seen) begin
      check(lane_valid == '0, "o_lane_valid high during the tgr_agg reset");
    end
    agg_rst_seen = !agg_rst_n;
  end

  // Watchdog on frame progress while the lanes are free
  int idle_cycles = 0;
  longint unsigned last_delivered = 0;
  longint unsigned cycle_limit = 64'd60_000_000;
  bit watchdog_pause = 0;

  function automatic bit events_due();
    for (int k = 0; k < BOARDS; k++) begin
      if (board_active[k] && models[k] != null && models[k].events_due()) return 1;
    end
    return 0;
  endfunction

  function automatic longint unsigned frames_delivered();
    longint unsigned total;
    total = 0;
    for (int k = 0; k < BOARDS; k++) total += events_delivered[k] + service_delivered[k];
    return total;
  endfunction

  always @(posedge clk) begin
    longint unsigned delivered;
    delivered = frames_delivered();
    if (!agg_rst_n || watchdog_pause || !lanes_free() || !events_due() ||
        delivered != last_delivered) begin
      idle_cycles = 0;
    end else begin
      idle_cycles++;
    end
    last_delivered = delivered;
    if (idle_cycles > CHIP_WATCHDOG_CYCLES) begin
      check(0, $sformatf(
            "watchdog: no frame for %0d cycles with events due and the lanes free", idle_cycles));
      end_test();
    end
    if (cycle > cycle_limit) begin
      check(0, $sformatf("cycle limit %0d reached", cycle_limit));
      end_test();
    end
  end

  // Round view of the bonded lanes
  // While round_lanes is set, blocks taken on lanes 0 to round_lanes - 1
  // are paired up in rounds, the same place in each lane queue.
  int round_lanes = 0;
  bit round_measure = 0;
  bit stream_open = 0;
  int stream_source = 0;
  longint unsigned rounds_seen = 0;
  longint unsigned marker_rounds_seen = 0;
  longint unsigned prbs_rounds_seen = 0;
  longint unsigned waiting_slots = 0;
  longint unsigned waiting_frame_slots = 0;
  longint unsigned frame_slots = 0;
  longint unsigned striping_errors = 0;

  // Slots without a frame block while a frame waits, by where they fall
  longint unsigned idle_after_end = 0;
  longint unsigned idle_in_frame = 0;
  longint unsigned idle_between = 0;

  // Blocks that tgr_agg holds for the bonded lanes, per source
  // Every raw block taken from an instance is queued with its take cycle
  // and leaves the queue when it appears in the merged stream. A block
  // counts as ready for a round once ready_cycles have passed since its
  // take, which gives tgr_agg two block slots to move it to the lanes.
  int ready_cycles = 2 * BLOCK_CYCLES;

  initial begin
    if ($value$plusargs("ready_cycles=%d", ready_cycles)) begin
    end
  end

  typedef struct {
    longint unsigned cycle;
    block_kind_e kind;
  } held_block_t;

  held_block_t agg_held[INSTANCES][$];
  longint unsigned ready_slots = 0;
  longint unsigned ready_frame_slots = 0;
  longint unsigned any_ready_slots = 0;
  longint unsigned any_ready_frame_slots = 0;
  longint unsigned held_mismatches = 0;
  longint unsigned transit_shortest = 64'hFFFF_FFFF;

  always @(posedge clk) begin
    held_block_t item;
    for (int k = 0; k < INSTANCES; k++) begin
      if (!keep_lane_takes || !agg_rst_n || !rst_n[k]) begin
        agg_held[k].delete();
      end else if (probe_valid[k] && probe_ready[k] && probe_raw[k]) begin
        item.cycle = cycle;
        item.kind = block_kind(probe_block[k]);
        agg_held[k].push_back(item);
      end
    end
  end

  // Take a block of the merged stream off the queue of its source
  function automatic void held_leave(int source, take_t taken);
    held_block_t item;
    if (agg_held[source].size() == 0 || agg_held[source][0].kind != taken.kind) begin
      held_mismatches++;
      agg_held[source].delete();
      return;
    end
    item = agg_held[source].pop_front();
    if (taken.cycle - item.cycle < transit_shortest) transit_shortest = taken.cycle - item.cycle;
  endfunction

  // Ready blocks at the head of a source queue, from the first to the end of its frame
  // A frame that no block has left yet is ready once START_LEVEL of its
  // blocks or all of them are in, as the merge starts it.
  function automatic int held_ready(int source, int first, bit started, longint unsigned at,
                                    output bit complete);
    int count;
    complete = 0;
    count = 0;
    for (int i = first; i < agg_held[source].size(); i++) begin
      if (agg_held[source][i].cycle + longint'(ready_cycles) > at) break;
      count++;
      if (agg_held[source][i].kind inside {KIND_TRAILER, KIND_SERVICE}) begin
        complete = 1;
        break;
      end
    end
    if (!started && !complete && count < agg_model.start_level) return 0;
    return count;
  endfunction

  // Slots of a round that tgr_agg could fill with ready blocks
  function automatic int round_ready_slots(longint unsigned at);
    int slots;
    int best;
    int count;
    int after;
    bit complete;
    slots = 0;
    after = 0;
    complete = 1;
    if (stream_open) begin
      slots = held_ready(stream_source, 0, 1, at, complete);
      after = slots;
    end
    if (complete && slots < round_lanes) begin
      best = 0;
      for (int k = 0; k < INSTANCES; k++) begin
        count = held_ready(k, k == stream_source ? after : 0, 0, at, complete);
        if (count > best) best = count;
      end
      slots += best;
    end
    return slots < round_lanes ? slots : round_lanes;
  endfunction

  // Whether a source other than that of the open frame holds a ready frame
  function automatic bit other_frame_ready(longint unsigned at);
    bit complete;
    for (int k = 0; k < INSTANCES; k++) begin
      if (stream_open && k == stream_source) continue;
      if (held_ready(k, 0, 0, at, complete) > 0) return 1;
    end
    return 0;
  endfunction

  // A source has an event due whose header has not been taken yet
  function automatic bit frame_waiting();
    int due;
    for (int k = 0; k < INSTANCES; k++) begin
      due = 0;
      foreach (models[k].pending[i]) begin
        if (models[k].pending[i].closed &&
            cycle - models[k].pending[i].close_cycle >= WAIT_AFTER_CLOSE) begin
          due++;
        end
      end
      if (due > header_takes[k].size()) return 1;
    end
    return 0;
  endfunction

  function automatic bit round_ready();
    if (round_lanes == 0) return 0;
    for (int l = 0; l < round_lanes; l++) begin
      if (lane_takes[l].size() == 0) return 0;
    end
    return 1;
  endfunction

  // Take one round off the lane queues
  function automatic void take_round();
    take_t round[LANES];
    int markers;
    int blocks;
    bit waiting;
    bit idle_seen;
    bit open_before;
    bit ended;
    int ready;
    bit any_ready;
    markers = 0;
    for (int l = 0; l < round_lanes; l++) begin
      round[l] = lane_takes[l].pop_front();
      if (round[l].kind == KIND_MARKER) markers++;
    end
    rounds_seen++;
    if (markers > 0) begin
      check(markers == round_lanes, $sformatf("round with %0d markers on %0d lanes", markers,
                                              round_lanes));
      marker_rounds_seen++;
      return;
    end
    if (!stream_open && round[0].kind == KIND_DATA) begin
      prbs_rounds_seen++;
      return;
    end

    // Frame round
    waiting = stream_open || frame_waiting();
    ready = round_ready_slots(round[0].cycle);
    any_ready = ready > 0 || other_frame_ready(round[0].cycle);
    open_before = stream_open;
    ended = 0;
    blocks = 0;
    idle_seen = 0;
    for (int l = 0; l < round_lanes; l++) begin
      if (round_measure && waiting && round[l].kind == KIND_IDLE) begin
        if (ended) idle_after_end++;
        else if (open_before) idle_in_frame++;
        else idle_between++;
      end
      case (round[l].kind)
        KIND_IDLE: idle_seen = 1;
        KIND_HEADER: begin
          stream_open = 1;
          stream_source = int'(round[l].block[53:52]);
          held_leave(stream_source, round[l]);
          blocks++;
        end
        KIND_TRAILER, KIND_ABORT: begin
          if (round[l].kind == KIND_TRAILER) held_leave(stream_source, round[l]);
          stream_open = 0;
          ended = 1;
          blocks++;
        end
        KIND_SERVICE: begin
          held_leave(int'(round[l].block[17:16]), round[l]);
          blocks++;
        end
        KIND_DATA: begin
          held_leave(stream_source, round[l]);
          blocks++;
        end
        default: blocks++;
      endcase
      if (round[l].kind != KIND_IDLE && idle_seen) striping_errors++;
    end
    frame_slots += blocks;
    if (round_measure && waiting) begin
      waiting_slots += round_lanes;
      waiting_frame_slots += blocks;
    end
    if (round_measure) begin
      ready_slots += ready;
      ready_frame_slots += blocks < ready ? blocks : ready;
    end
    if (round_measure && any_ready) begin
      any_ready_slots += round_lanes;
      any_ready_frame_slots += blocks;
    end
  endfunction

  always @(negedge clk) begin
    while (round_ready()) take_round();
  end

  // Start or stop the round view
  function automatic void round_view(int lanes);
    for (int l = 0; l < LANES; l++) lane_takes[l].delete();
    keep_lane_takes = lanes > 0;
    round_lanes = lanes;
    stream_open = 0;
  endfunction

  // Late records around a register-file reset
  // The specification gives no counter latency, so records taken up to
  // COUNTER_LAG cycles on either side of the reset may or may not count.
  localparam int COUNTER_LAG = 32;
  localparam int LATE_HISTORY = 1024;
  longint unsigned late_history[INSTANCES][LATE_HISTORY];
  longint unsigned late_before_reset[INSTANCES];
  longint presetn_rise = -1;
  logic presetn_before = 0;
  longint unsigned register_resets = 0;


  function automatic longint unsigned late_at(int k, longint at);
    if (at < 0) return 0;
    return late_history[k][at%LATE_HISTORY];
  endfunction

  always @(negedge clk) begin
    for (int k = 0; k < INSTANCES; k++) begin
      if (models[k] != null) late_history[k][cycle%LATE_HISTORY] = models[k].late_total;
    end
    if (presetn && !presetn_before) begin
      if (presetn_rise >= 0) register_resets++;
      presetn_rise = longint'(cycle);
      for (int k = 0; k < INSTANCES; k++) begin
        late_before_reset[k] = late_at(k, presetn_rise - COUNTER_LAG - 4);
      end
    end
    if (presetn_rise >= 0 && longint'(cycle) == presetn_rise + COUNTER_LAG + 4) begin
      for (int k = 0; k < INSTANCES; k++) begin
        models[k].late_slack = models[k].late_total - late_before_reset[k];
      end
    end
    presetn_before = presetn;
  end
