// Register, progress and round checks

  // Count cycles between falling edges so every sampling process sees one value
  always @(negedge clk) cycle++;

  // Register file of tgr_agg and the unmapped selects
  longint unsigned agg_writes = 0;
  longint unsigned agg_reads = 0;
  longint unsigned unmapped_accesses = 0;

  // Mode in force as the bench knows it
  // It is known from a STATUS read that shows no step running and the mode
  // that MODE holds, until MODE is written, tgr_agg is reset or a
  // register-file reset starts a Leave.
  bit force_known = 0;
  int force_lanes = 0;

  function automatic void note_status(logic [31:0] value);
    bit bonded;
    int lanes;
    bonded = value[tgr_agg_pkg::STATUS_BONDED_BIT];
    lanes = 1 << value[tgr_agg_pkg::STATUS_LANES_LSB+:2];
    if (value[tgr_agg_pkg::STATUS_CHANGE_BIT]) return;
    if (bonded != agg_model.mode[0]) return;
    if (bonded && (value[tgr_agg_pkg::STATUS_LANES_LSB+:2] != agg_model.mode[2:1] ||
                   value[tgr_agg_pkg::STATUS_PRBS_BIT] != agg_model.mode[3])) begin
      return;
    end
    force_known = 1;
    force_lanes = bonded ? lanes : 0;
  endfunction

  always @(posedge clk) begin
    if (!agg_rst_n) force_known = 0;
  end

  // Give each chip model the bound of the mode in force and its lane level
  always @(negedge clk) begin
    for (int k = 0; k < INSTANCES; k++) begin
      if (models[k] != null) begin
        models[k].lane_frames = held_frames_bound(force_known, force_lanes);
        models[k].lane_raw = probe_raw[k];
      end
    end
  end

  always @(posedge clk) begin
    logic [31:0] value;
    logic [31:0] mask;
    bit error;
    if (!presetn) begin
      if (force_lanes != 0) force_known = 0;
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
          if (paddr[11:0] == tgr_agg_pkg::AGG_REG_MODE && !pslverr) force_known = 0;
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
    blocks = 0;
    idle_seen = 0;
    for (int l = 0; l < round_lanes; l++) begin
      case (round[l].kind)
        KIND_IDLE: idle_seen = 1;
        KIND_HEADER: begin
          stream_open = 1;
          stream_source = int'(round[l].block[53:52]);
          blocks++;
        end
        KIND_TRAILER, KIND_ABORT: begin
          stream_open = 0;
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
