// Chip tests

  localparam int LOAD_LATENCY = 500;
  localparam int LOAD_WINDOW = 4;
  localparam int LOAD_GATE_START = 256;
  localparam int LOAD_GATE_LENGTH = 512;
  localparam int LATE_FRAME_CROSSINGS = 100;
  localparam int LANE_COUNTS[3] = '{1, 2, 4};

  localparam logic [11:0] READABLE_REGS[22] = '{
      REG_ID,
      REG_STATUS,
      REG_LATENCY,
      REG_WINDOW,
      REG_CAL_DELAY,
      REG_CAL_TAG,
      REG_LANE_CTRL,
      REG_MON_PERIOD,
      REG_LOST_HITS,
      REG_LATE_HITS,
      REG_TRIG_LOST,
      REG_SKIPPED,
      REG_EVENTS,
      REG_CORRECTED,
      REG_UNCORRECTABLE,
      REG_LEAKED,
      REG_TRUNCATED,
      REG_SCRUBBED,
      REG_FINE_CTRL,
      REG_GATE_START,
      REG_GATE_LENGTH,
      REG_GATED_HITS
  };

  // Pulse the core reset of one instance
  task automatic instance_reset(int k, int cycles_low);
    /* verilator no_inline_task */
    @(negedge clk);
    rst_n[k] = 1'b0;
    repeat (cycles_low) @(negedge clk);
    rst_n[k] = 1'b1;
    info($sformatf("instance %0d left its core reset after %0d cycles", k, cycles_low));
  endtask

  // Queue readback frames on one instance
  task automatic readbacks(int k, int count);
    /* verilator no_inline_task */
    bit error;
    for (int i = 0; i < count; i++) begin
      u_apb.write({3'(k), REG_READBACK}, 32'(READABLE_REGS[urange(0, $size(READABLE_REGS) - 1)]),
                  error);
    end
  endtask

  // Monitor frames of one instance on or off
  // The standalone instance takes the same writes, and a monitor frame can
  // stay in its queue while tgr_agg takes no scrambled blocks from the chip.
  task automatic monitor(int k, bit on, int period = 64);
    /* verilator no_inline_task */
    boards[k].monitor_allowed = 1;
    models[k].monitor_lingering = 1;
    boards[INSTANCES+k].monitor_allowed = 1;
    models[INSTANCES+k].monitor_lingering = 1;
    if (on) inst_write(k, REG_MON_PERIOD, period);
    inst_write(k, REG_LANE_CTRL, on ? 32'd2 : 32'd0);
  endtask

  // Arm a calibration trigger on every instance
  task automatic calibration(int delay);
    /* verilator no_inline_task */
    all_write(REG_CAL_DELAY, delay);
    all_write(REG_CAL_TAG, urange(0, 31));
    u_fast_cmd.send(FC_CAL);
  endtask

  // Triggers skipped for capacity or lost and records late in a synchronized instance
  // Skips and late records that follow from the instance's own core reset
  // are left out.
  function automatic longint unsigned misses(int k);
    return models[k].points.capacity_skip + models[k].tally.trig_lost + models[k].late_total -
        models[k].points.late_unsynced - models[k].points.late_unresolved;
  endfunction

  // Independent mode, block for block against four standalone instances
  task automatic test_independent();
    /* verilator no_inline_task */
    int latency;
    int window;
    allow_capacity_skip = 1;
    latency = int'(urange(LAT_MIN, 120));
    window = int'(urange(1, WIN_MAX));
    ref_compare = 1;
    for (int k = 0; k < INSTANCES; k++) g_monitor_fifo(k, 0);
    start_up(latency, window, 0);
    lanes_stall(stall_percent);
    u_fast_cmd.random_triggers = 1;
    run_crossings(crossings / 4);

    // Service frames on two instances
    info("monitor frames on instance 1, readbacks on instance 2");
    monitor(1, 1, 48);
    readbacks(2, 6);
    run_crossings(crossings / 4);

    // Core reset of one instance alone
    instance_reset(0, int'(urange(12, 60)));
    u_fast_cmd.send(FC_BCR);
    readbacks(2, 3);
    run_crossings(crossings / 4);

    // One lane held, then one instance in PRBS mode
    info("lane 3 held");
    lane_hold(3, 1);
    run_crossings(100);
    lane_hold(3, 0);
    info("instance 2 in PRBS mode");
    inst_write(2, REG_LANE_CTRL, 1);
    run_crossings(80);
    inst_write(2, REG_LANE_CTRL, 0);
    run_crossings(crossings / 4);
    monitor(1, 0);
    drain_events();
    for (int k = 0; k < INSTANCES; k++) begin
      info($sformatf("lane %0d: %0d blocks compared with the standalone instance", k,
                     ref_compared[k]));
      check(ref_compared[k] > 100, $sformatf("only %0d blocks compared on lane %0d",
                                             ref_compared[k], k));
      info($sformatf("lane %0d: %0d blocks compared with those tgr_agg took from instance %0d", k,
                     pass_compared[k], k));
      check(pass_compared[k] > 100, $sformatf("only %0d lane blocks compared on lane %0d",
                                              pass_compared[k], k));
      check_counters(k);
    end
    info($sformatf("%0d APB responses and %0d column-group ready vectors compared",
                   ref_apb_compared, ref_ready_compared));
    check(pass_late == 0, $sformatf(
          "%0d lane blocks not offered two cycles after tgr_agg took them or as soon as the lane register was free",
          pass_late));
    check_agg_counters(1);
  endtask

  // Bonded mode with random traffic, lane backpressure and skew
  task automatic test_bonded(int lanes);
    /* verilator no_inline_task */
    int latency;
    int window;
    int done;
    int step;
    int lane;
    allow_capacity_skip = 1;
    latency = int'(urange(LAT_MIN, 150));
    window = int'(urange(1, WIN_MAX));
    start_up(latency, window, lanes);
    lanes_stall(stall_percent);
    u_fast_cmd.random_triggers = 1;
    done = 0;
    while (done < crossings) begin
      step = int'(urange(20, 200));
      run_quiet(step);
      done += step;
      case (urange(0, 7))
        0: begin
          lane = int'(urange(0, lanes - 1));
          info($sformatf("lane %0d held", lane));
          lane_hold(lane, 1);
          run_quiet(int'(urange(30, 200)));
          lane_hold(lane, 0);
        end
        1: readbacks(int'(urange(0, INSTANCES - 1)), int'(urange(1, 5)));
        2: begin
          int k;
          k = int'(urange(0, INSTANCES - 1));
          monitor(k, models[k].prog_lane_ctrl[1] == 0, int'(urange(32, 200)));
        end
        3: u_fast_cmd.send(FC_BCR);
        4: u_fast_cmd.send(FC_ECR);
        5: calibration(latency + int'(urange(0, window - 1)));
        6: u_fast_cmd.burst_left = int'(urange(2, 20));
        default: ;
      endcase
      info($sformatf("crossing %0d of %0d: %0d records, %0d events", done, crossings,
                     records_taken(), events_received()));
    end
    for (int k = 0; k < INSTANCES; k++) monitor(k, 0);
    drain_events();
    for (int k = 0; k < INSTANCES; k++) check_counters(k);
    check_agg_counters(1);
  endtask

  task automatic run_quiet(int count);
    /* verilator no_inline_task */
    u_fast_cmd.wait_strobes(count);
  endtask

  // Operating load on the bonded lanes
  // The fine-time settings of every instance are those of fine_settings.
  task automatic test_load(int lanes);
    /* verilator no_inline_task */
    real fraction;
    real share;
    logic [31:0] value;
    longint unsigned triggers;
    longint unsigned received;
    longint unsigned with_fine;
    allow_capacity_skip = 0;
    info($sformatf(
         "load: N = %0d, %.1f hits per crossing per instance, LATENCY %0d WINDOW %0d, trigger spacing %0d, %0d crossings, %s",
         lanes,
         hits_mean,
         LOAD_LATENCY,
         LOAD_WINDOW,
         trig_spacing,
         crossings,
         fine_text(fine_settings)
         ));
    start_up(LOAD_LATENCY, LOAD_WINDOW, lanes);

    // Fill the buffers through the latency before the first trigger
    run_crossings(LOAD_LATENCY + 20);
    u_fast_cmd.random_triggers = 1;
    round_view(lanes);
    round_measure = 1;
    run_crossings(crossings);
    round_measure = 0;
    drain_events();
    round_view(0);
    fraction = waiting_slots > 0 ? real'(waiting_frame_slots) / real'(waiting_slots) : 0.0;
    info($sformatf(
         "slot efficiency %.4f: %0d of %0d slots carry frame blocks while a frame waits, %0d rounds, %0d marker rounds",
         fraction,
         waiting_frame_slots,
         waiting_slots,
         rounds_seen,
         marker_rounds_seen
         ));
    info($sformatf(
         "slots without a frame block while a frame waits: %0d after the end of a frame in the same round, %0d inside an open frame, %0d between frames",
         idle_after_end,
         idle_in_frame,
         idle_between
         ));
    info($sformatf(
         "ready slot efficiency %.4f: %0d of %0d slots that tgr_agg could fill from blocks it held for %0d cycles carry frame blocks, shortest transit %0d cycles, %0d queue mismatches",
         ready_slots > 0 ? real'(ready_frame_slots) / real'(ready_slots) : 0.0,
         ready_frame_slots,
         ready_slots,
         ready_cycles,
         transit_shortest,
         held_mismatches
         ));
    info($sformatf(
         "slot efficiency while any source holds a ready frame %.4f: %0d of %0d slots carry frame blocks",
         any_ready_slots > 0 ? real'(any_ready_frame_slots) / real'(any_ready_slots) : 0.0,
         any_ready_frame_slots,
         any_ready_slots
         ));
    check(waiting_slots > 0, "no slot taken while a frame waits");
    check(fraction * 100.0 >= real'(SLOT_EFFICIENCY_PERCENT), $sformatf(
          "slot efficiency %.4f below 0.%0d", fraction, SLOT_EFFICIENCY_PERCENT));

    // Lane load per trigger, to compare with the estimate of the event format
    triggers = models[0].trigger_count;
    share = rounds_seen > 0 ? real'(frame_slots) / real'(rounds_seen * lanes) : 0.0;
    info($sformatf(
         "lane load: %0d frame blocks for %0d triggers, %.1f blocks per trigger, %.4f of the bonded slots",
         frame_slots,
         triggers,
         triggers > 0 ? real'(frame_slots) / real'(triggers) : 0.0,
         share
         ));

    // Every hit received carries the fine time of its record when SEND is set
    received = 0;
    with_fine = 0;
    for (int k = 0; k < INSTANCES; k++) begin
      received += boards[k].hits_received;
      with_fine += fine_hits[k];
    end
    info($sformatf("%0d hits received, %0d of them with their fine time compared", received,
                   with_fine));
    check(received > 0, "no hit received");
    if (fine_settings.send) begin
      check(with_fine == received, $sformatf(
            "%0d of %0d hits received without the fine time", received - with_fine, received));
    end
    for (int k = 0; k < INSTANCES; k++) begin
      check(models[k].tally.skipped == 0 && models[k].tally.trig_lost == 0, $sformatf(
            "instance %0d: %0d triggers skipped, %0d lost", k, models[k].tally.skipped,
            models[k].tally.trig_lost));
      check(models[k].tally.late_hits == 0 && models[k].tally.no_entry == 0, $sformatf(
            "instance %0d: %0d records late, %0d without an entry", k, models[k].tally.late_hits,
            models[k].tally.no_entry));
      inst_read(k, REG_LOST_HITS, value);
      check(value == 0, $sformatf("instance %0d: LOST_HITS reads %0d", k, value));
      if (fine_settings.gate) begin
        check(models[k].tally.gated_hits > 0, $sformatf("instance %0d: no hit gated", k));
      end
      check_counters(k);
    end
    check_agg_counters(1);
  endtask

  // Header latency of one trigger on an idle chip
  int first_header_worst = 0;
  int later_header_margin = 1 << 30;

  task automatic judge_headers(int lanes, logic [TAG_W-1:0] tag, longint unsigned strobe_cycle);
    /* verilator no_inline_task */
    frame_note_t notes[$];
    int ahead;
    int latency;
    int allowance;
    for (int k = 0; k < INSTANCES; k++) begin
      foreach (frame_log[k][j]) begin
        if (frame_log[k][j].tag == tag && frame_log[k][j].header_cycle > strobe_cycle) begin
          notes.push_back(frame_log[k][j]);
        end
      end
    end
    check(notes.size() == INSTANCES, $sformatf(
          "trigger tag %0d: %0d events, expected one per instance", tag, notes.size()));
    notes.sort() with (item.header_cycle);
    ahead = 0;
    foreach (notes[j]) begin
      latency = int'(notes[j].header_cycle - strobe_cycle);
      allowance = HEADER_LATENCY_LIMIT + BLOCK_CYCLES * ((ahead + lanes - 1) / lanes);
      check(!notes[j].skipped, $sformatf("trigger tag %0d skipped on instance %0d", tag,
                                         notes[j].source));
      check(latency <= allowance, $sformatf(
            "N = %0d: header %0d of trigger tag %0d (instance %0d) taken %0d cycles after the strobe, allowed %0d",
            lanes,
            j,
            tag,
            notes[j].source,
            latency,
            allowance
            ));
      if (j == 0 && latency > first_header_worst) first_header_worst = latency;
      if (allowance - latency < later_header_margin) later_header_margin = allowance - latency;
      if (verbose) begin
        info($sformatf("header %0d of instance %0d: %0d cycles, %0d blocks ahead, allowed %0d", j,
                       notes[j].source, latency, ahead, allowance));
      end
      ahead += notes[j].blocks;
    end
  endtask

  // Wait until every instance has delivered the event of a trigger
  // The last of four large events at N = 1 can need more than 20 crossings,
  // and its header latency is judged all the same.
  task automatic wait_frames(logic [TAG_W-1:0] tag, longint unsigned strobe_cycle);
    /* verilator no_inline_task */
    int found;
    int waited;
    waited = 0;
    do begin
      found = 0;
      for (int k = 0; k < INSTANCES; k++) begin
        foreach (frame_log[k][j]) begin
          if (frame_log[k][j].tag == tag && frame_log[k][j].header_cycle > strobe_cycle) found++;
        end
      end
      if (found < INSTANCES) u_fast_cmd.wait_strobes(1);
      waited++;
    end while (found < INSTANCES && waited < LATE_FRAME_CROSSINGS);
  endtask

  // Header latency on an idle chip at N = 1, 2 and 4
  task automatic test_latency();
    /* verilator no_inline_task */
    int windows[2] = '{1, 4};
    longint unsigned strobe_cycle;
    int worst;
    hits_mean = 1;
    drain = 2;
    keep_frames = 1;
    start_up(16, 1, 1);
    foreach (LANE_COUNTS[n]) begin
      if (n > 0) change_mode(LANE_COUNTS[n]);
      worst = 0;
      foreach (windows[w]) begin
        all_write(REG_WINDOW, windows[w]);
        u_fast_cmd.send(FC_BCR);
        run_quiet(30);
        first_header_worst = 0;
        for (int i = 0; i < 5; i++) begin
          for (int k = 0; k < INSTANCES; k++) frame_log[k].delete();
          u_fast_cmd.send(FC_TRIG, TAG_W'(i));
          strobe_cycle = cycle;
          u_fast_cmd.wait_strobes(20);
          wait_frames(TAG_W'(i), strobe_cycle);
          judge_headers(LANE_COUNTS[n], TAG_W'(i), strobe_cycle);
        end
        info($sformatf(
             "N = %0d, LATENCY 16 WINDOW %0d: first header of a trigger at most %0d cycles after its strobe",
             LANE_COUNTS[n],
             windows[w],
             first_header_worst
             ));
        if (first_header_worst > worst) worst = first_header_worst;
      end
      info($sformatf("N = %0d: worst first header %0d cycles, limit %0d", LANE_COUNTS[n], worst,
                     HEADER_LATENCY_LIMIT));
    end
    info($sformatf("later headers: least margin %0d cycles to their allowance",
                   later_header_margin));
    drain_events();
    for (int k = 0; k < INSTANCES; k++) check_counters(k);
  endtask

  // Header latency of a standalone instance in raw mode
  task automatic test_raw_latency();
    /* verilator no_inline_task */
    int latencies[2] = '{16, 500};
    int worst;
    hits_mean = 1;
    drain = 2;
    ref_raw_mode[0] = 1;
    board_active[INSTANCES] = 1;
    g_reference[0].u_ref_rx.enable = 1;
    start_up(16, 1, 0);
    worst = 0;
    foreach (latencies[l]) begin
      for (int window = 1; window <= WIN_MAX; window++) begin
        if (latencies[l] == 500 && window < WIN_MAX) continue;
        all_write(REG_LATENCY, latencies[l]);
        all_write(REG_WINDOW, window);
        u_fast_cmd.send(FC_BCR);
        run_quiet(latencies[l] + 20);
        boards[INSTANCES].header_latency_worst = 0;
        for (int i = 0; i < 5; i++) begin
          u_fast_cmd.send(FC_TRIG, TAG_W'(i));
          u_fast_cmd.wait_strobes(20);
        end
        info($sformatf(
             "raw mode, LATENCY %0d WINDOW %0d: worst header latency %0d cycles",
             latencies[l],
             window,
             boards[INSTANCES].header_latency_worst
             ));
        check(boards[INSTANCES].header_latency_worst > 0, "no raw header latency measured");
        check(boards[INSTANCES].header_latency_worst <= HEADER_LATENCY_LIMIT, $sformatf(
              "raw mode header latency %0d cycles, limit %0d",
              boards[INSTANCES].header_latency_worst, HEADER_LATENCY_LIMIT));
        if (boards[INSTANCES].header_latency_worst > worst) begin
          worst = boards[INSTANCES].header_latency_worst;
        end
      end
    end
    info($sformatf("raw mode: worst header latency %0d cycles, limit %0d, %0d raw frames", worst,
                   HEADER_LATENCY_LIMIT, g_reference[0].u_ref_rx.frames));
    drain_events();
    for (int k = 0; k < INSTANCES; k++) check_counters(k);
  endtask

  // Mode changes in mid-traffic in every direction
  task automatic test_mode_changes();
    /* verilator no_inline_task */
    int path[13] = '{0, 1, 2, 4, 1, 4, 2, 1, 0, 2, 0, 4, 0};
    int latency;
    int window;
    allow_capacity_skip = 1;
    latency = int'(urange(LAT_MIN, 100));
    window = int'(urange(1, WIN_MAX));
    start_up(latency, window, 0);
    lanes_stall(10);
    u_fast_cmd.random_triggers = 1;
    run_quiet(100);

    // Every ordered pair of modes
    for (int i = 1; i < $size(path); i++) begin
      change_mode(path[i]);
      if (urange(0, 2) == 0) readbacks(int'(urange(0, INSTANCES - 1)), 2);
      run_quiet(int'(urange(20, 150)));
    end

    // PRBS on, off, across a change of N and into independent mode
    change_mode(2);
    run_quiet(40);
    change_mode(2, 1);
    run_quiet(int'(urange(10, 60)));
    change_mode(2);
    run_quiet(40);
    change_mode(4, 1);
    run_quiet(int'(urange(10, 60)));
    change_mode(1, 1);
    run_quiet(int'(urange(10, 60)));
    change_mode(0);
    run_quiet(60);

    // A second MODE write while a step runs
    for (int i = 0; i < 6; i++) begin
      int first;
      int second;
      first = LANE_COUNTS[urange(0, 2)];
      if (mode_lanes != 0 && urange(0, 1) == 0) first = 0;
      second = urange(0, 3) == 0 ? 0 : LANE_COUNTS[urange(0, 2)];
      set_mode(first);
      repeat (urange(0, 60)) @(negedge clk);
      set_mode(second);
      wait_mode();
      run_quiet(int'(urange(20, 100)));
    end
    // Enter and leave while a long event of one instance streams
    u_fast_cmd.random_triggers = 0;
    for (int i = 0; i < 8; i++) begin
      int k;
      int waited;
      longint unsigned headers_before;
      k = i % INSTANCES;
      if (i % 2 == 1 && mode_lanes == 0) change_mode(LANE_COUNTS[urange(0, 2)]);
      if (i % 2 == 0 && mode_lanes != 0) change_mode(0);
      run_quiet(latency + window + 10);
      headers_before = headers_taken[k];
      big_event(k, latency);
      waited = 0;
      while (headers_taken[k] == headers_before && waited < 4000) begin
        @(negedge clk);
        waited++;
      end
      check(headers_taken[k] > headers_before, $sformatf(
            "no header of instance %0d within 4000 cycles of its trigger", k));
      repeat (urange(0, 40)) @(negedge clk);
      info($sformatf("MODE written while a long event of instance %0d streams", k));
      change_mode(i % 2 == 0 ? LANE_COUNTS[urange(0, 2)] : 0);
      run_quiet(latency + window + 10);
    end
    u_fast_cmd.random_triggers = 1;
    run_quiet(60);
    change_mode(0);
    drain_events();
    for (int k = 0; k < INSTANCES; k++) check_counters(k);
    check_agg_counters(1);
  endtask

  // One instance held in core reset while the mode changes
  task automatic test_held_reset();
    /* verilator no_inline_task */
    int path[5] = '{2, 4, 0, 1, 0};
    longint unsigned previous[INSTANCES];
    int held;
    allow_capacity_skip = 0;
    start_up(int'(urange(LAT_MIN, 80)), int'(urange(1, WIN_MAX)), 0);
    u_fast_cmd.random_triggers = 1;
    run_quiet(100);
    foreach (path[i]) begin
      held = int'(urange(0, INSTANCES - 1));
      for (int k = 0; k < INSTANCES; k++) previous[k] = misses(k);
      info($sformatf("instance %0d held in core reset", held));
      @(negedge clk);
      rst_n[held] = 1'b0;
      run_quiet(int'(urange(1, 20)));
      change_mode(path[i]);
      run_quiet(int'(urange(10, 40)));
      @(negedge clk);
      rst_n[held] = 1'b1;
      u_fast_cmd.send(FC_BCR);
      run_quiet(int'(urange(60, 150)));
      for (int k = 0; k < INSTANCES; k++) begin
        if (k != held) begin
          check(misses(k) == previous[k], $sformatf(
                "instance %0d lost %0d triggers or records while instance %0d was held", k,
                misses(k) - previous[k], held));
        end
      end
    end
    drain_events();
    for (int k = 0; k < INSTANCES; k++) check_counters(k);
    check_agg_counters(1);
  endtask

  // Check the lane mode that one instance shows
  task automatic check_instance_mode(int k, bit raw, bit prbs);
    /* verilator no_inline_task */
    logic [31:0] value;
    inst_read(k, REG_STATUS, value);
    check(value[3] == raw && value[2] == prbs, $sformatf(
          "instance %0d STATUS shows RAW %0d PRBS %0d, expected %0d %0d", k, value[3], value[2],
          raw, prbs));
  endtask

  // One instance in PRBS mode while the mode changes
  task automatic test_prbs_hold();
    /* verilator no_inline_task */
    int path[4] = '{2, 4, 1, 2};
    longint unsigned previous[INSTANCES];
    int prbs_instance;
    int prbs_latency;
    allow_capacity_skip = 1;
    prbs_latency = int'(urange(LAT_MIN, 80));
    start_up(prbs_latency, int'(urange(1, WIN_MAX)), 0);
    u_fast_cmd.random_triggers = 1;
    run_quiet(60);
    foreach (path[i]) begin
      prbs_instance = int'(urange(0, INSTANCES - 1));
      for (int k = 0; k < INSTANCES; k++) previous[k] = misses(k);
      if (mode_lanes != 0) change_mode(0);
      info($sformatf("instance %0d in PRBS mode", prbs_instance));
      inst_write(prbs_instance, REG_LANE_CTRL, 1);
      run_quiet(40);
      check_instance_mode(prbs_instance, 0, 1);
      change_mode(path[i]);
      if (path[i] != 0) check_instance_mode(prbs_instance, 1, 0);
      run_quiet(int'(urange(40, 100)));
      change_mode(0);
      run_quiet(20);
      check_instance_mode(prbs_instance, 0, 1);
      inst_write(prbs_instance, REG_LANE_CTRL, 0);
      run_quiet(40);
      for (int k = 0; k < INSTANCES; k++) begin
        if (k != prbs_instance) begin
          check(misses(k) == previous[k], $sformatf(
                "instance %0d lost %0d triggers or records while instance %0d was in PRBS mode",
                k, misses(k) - previous[k], prbs_instance));
        end
      end
    end
    // PRBS asked for while an event streams, then the change
    u_fast_cmd.random_triggers = 0;
    run_quiet(120);
    for (int k = 0; k < INSTANCES; k++) begin
      int waited;
      longint unsigned headers_before;
      headers_before = headers_taken[k];
      big_event(k, prbs_latency);
      waited = 0;
      while (headers_taken[k] == headers_before && waited < 4000) begin
        @(negedge clk);
        waited++;
      end
      check(headers_taken[k] > headers_before, $sformatf(
            "no header of instance %0d within 4000 cycles of its trigger", k));
      repeat (urange(0, 30)) @(negedge clk);
      info($sformatf("instance %0d asked for PRBS mode in mid-event, then MODE written", k));
      inst_write(k, REG_LANE_CTRL, 1);
      repeat (urange(0, 30)) @(negedge clk);
      change_mode(LANE_COUNTS[k % 3]);
      run_quiet(60);
      change_mode(0);
      inst_write(k, REG_LANE_CTRL, 0);
      run_quiet(prbs_latency + 10);
    end
    drain_events();
    for (int k = 0; k < INSTANCES; k++) check_counters(k);
    check_agg_counters(1);
  endtask

  // Core reset of tgr_agg in each phase of entering and leaving bonded mode
  int agg_phase_hits[2][4];

  task automatic agg_reset_pulse(int cycles_low, int lanes_after);
    /* verilator no_inline_task */
    logic [31:0] value;
    bit error;
    agg_status_t status;
    @(negedge clk);
    agg_rst_n = 0;
    for (int l = 0; l < LANES; l++) lane_hold(l, 0);
    repeat (cycles_low - 1) @(negedge clk);
    if (lanes_after != mode_lanes) begin
      mode_lanes = lanes_after;
      mode_prbs  = 0;
      u_apb.write({SELECT_AGG, tgr_agg_pkg::AGG_REG_MODE}, mode_value(lanes_after), error);
    end
    lanes_may_run();
    @(negedge clk);
    agg_rst_n = 1;

    // Read STATUS in the first cycle after the reset
    u_apb.transfer(0, {SELECT_AGG, tgr_agg_pkg::AGG_REG_STATUS}, 0, 0, value, error, 1);
    status = decode_status(value);
    check(!error && !status.bonded && status.lane_on == 4'hF && status.change, $sformatf(
          "STATUS 0x%08h in the first cycle after the tgr_agg reset", value));
    info($sformatf("tgr_agg reset for %0d cycles, recovery toward %s", cycles_low,
                   mode_text(lanes_after)));
    wait_mode();
  endtask

  // Wait until a held lane offers a block and its input stage has refilled
  task automatic lane_settle(int l);
    /* verilator no_inline_task */
    int waited;
    waited = 0;
    while (!lane_valid[l] && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    repeat (3 * tgr_agg_pkg::BLOCK_CYCLES) @(negedge clk);
  endtask

  // Let a held lane take exactly one block, then hold it again
  task automatic lane_take_one(int l);
    /* verilator no_inline_task */
    int waited;
    bit taken;
    @(negedge clk);
    lane_hold(l, 0);
    taken  = 0;
    waited = 0;
    while (!taken && waited < 100) begin
      @(posedge clk);
      taken = lane_valid[l] && lane_ready[l];
      waited++;
    end

    // Hold the lane again at the next falling edge. A ready that stays high
    // one cycle longer takes nothing, because the lane offers no block within
    // six cycles of a take.
    @(negedge clk);
    lane_hold(l, 1);
    check(taken, $sformatf("held lane %0d took no block in the 100 cycles after its release", l));
  endtask

  task automatic test_agg_reset();
    /* verilator no_inline_task */
    agg_status_t status;
    int lanes;
    int polls;
    int steps;
    bit seen;
    bit seen_change;
    allow_capacity_skip = 1;
    foreach (agg_phase_hits[c, p]) agg_phase_hits[c][p] = 0;
    start_up(int'(urange(LAT_MIN, 80)), int'(urange(1, WIN_MAX)), 0);
    u_fast_cmd.random_triggers = 1;
    run_quiet(60);
    for (int round = 0; round < 3; round++) begin
      for (int leave = 0; leave < 2; leave++) begin
        for (int phase = 0; phase < 4; phase++) begin
          lanes = LANE_COUNTS[urange(0, 2)];

          // Start from the other side of the change
          if (leave == 1 && mode_lanes == 0) change_mode(lanes);
          if (leave == 0 && mode_lanes != 0) change_mode(0);
          run_quiet(int'(urange(20, 60)));

          // Phase 0 right after the write, 1 and 2 while the levels move or
          // have moved, 3 right after the step. A held lane keeps phases 1
          // and 2 open while STATUS is polled.
          if (phase == 1 || phase == 2) lane_hold(0, 1);
          set_mode(leave ? 0 : lanes);
          seen = phase == 0;
          seen_change = 0;
          steps = 0;
          if (phase == 0) repeat (urange(0, 4)) @(negedge clk);
          polls = 0;
          while (!seen && polls < 400) begin
            read_status(status);
            polls++;
            seen_change |= status.change;
            case (phase)
              1: seen = status.change && (leave ? status.raw == 4'hF : status.raw != 4'hF);
              2: seen = status.change && (leave ? status.raw != 4'hF : status.raw == 4'hF);
              default: seen = seen_change && !status.change;
            endcase
            if (seen_change && !status.change && phase != 3) break;

            // Step the held lane while only instance 0 shows scrambled
            // Let one block go at a time, because a scrambled block in the
            // input stage keeps the staged level scrambled until it moves into
            // the lane register, where the hold then keeps the step running.
            // Blocks pass an empty stage within a few cycles, so STATUS is
            // read again once the lane and the stage have refilled.
            if (!seen && phase == 2 && !leave && status.change && status.raw == 4'hE) begin
              lane_settle(0);
              read_status(status);
              if (status.change && status.raw == 4'hE) begin
                lane_take_one(0);
                steps++;
              end
            end
          end
          if (seen) agg_phase_hits[leave][phase]++;
          if (steps > 0) begin
            info($sformatf("enter: held lane 0 took %0d %s one at a time", steps,
                           pick(steps == 1, "block", "blocks")));
          end
          info($sformatf("%s: phase %0d %s", pick(leave, "leave", "enter"), phase,
                         pick(seen, "seen", "passed before it was seen")));
          agg_reset_pulse(int'(urange(1, 20)), urange(0, 1) ? 0 : LANE_COUNTS[urange(0, 2)]);
          run_quiet(int'(urange(30, 80)));
        end
      end
    end

    // Steady modes
    change_mode(4);
    run_quiet(40);
    agg_reset_pulse(5, 4);
    run_quiet(40);
    agg_reset_pulse(3, 0);
    run_quiet(40);
    for (int c = 0; c < 2; c++) begin
      for (int p = 0; p < 4; p++) begin
        info($sformatf("%s phase %0d hit %0d times", pick(c, "leave", "enter"), p,
                       agg_phase_hits[c][p]));
        check(agg_phase_hits[c][p] > 0, $sformatf("%s phase %0d never hit", pick(c, "leave", "enter"),
                                                   p));
      end
    end
    drain_events();
    for (int k = 0; k < INSTANCES; k++) check_counters(k);
    check_agg_counters(0);
  endtask

  // Core reset of one instance in mid-frame
  task automatic big_event(int k, int latency);
    /* verilator no_inline_task */
    case (k)
      0: begin
        g_instance[0].u_matrix.extra_hits = 60;
        g_instance[0].u_matrix.extra_crossings = 4;
      end
      1: begin
        g_instance[1].u_matrix.extra_hits = 60;
        g_instance[1].u_matrix.extra_crossings = 4;
      end
      2: begin
        g_instance[2].u_matrix.extra_hits = 60;
        g_instance[2].u_matrix.extra_crossings = 4;
      end
      default: begin
        g_instance[3].u_matrix.extra_hits = 60;
        g_instance[3].u_matrix.extra_crossings = 4;
      end
    endcase
    u_fast_cmd.wait_strobes(4);
    u_fast_cmd.wait_strobes(latency - 1);
    u_fast_cmd.send(FC_TRIG, TAG_W'(urange(0, 31)));
  endtask

  task automatic test_instance_reset();
    /* verilator no_inline_task */
    int modes[4] = '{0, 2, 1, 4};
    int latency = 20;
    longint unsigned previous[INSTANCES];
    longint unsigned headers_before;
    longint unsigned aborts_before;
    int waited;
    allow_capacity_skip = 1;
    hits_mean = 2;
    start_up(latency, 4, 0);
    run_quiet(latency + 10);
    foreach (modes[m]) begin
      if (modes[m] != mode_lanes) change_mode(modes[m]);
      for (int k = 0; k < INSTANCES; k++) begin
        for (int j = 0; j < INSTANCES; j++) previous[j] = misses(j);
        headers_before = headers_taken[k];
        aborts_before = aborted_frames[k][2];
        big_event(k, latency);

        // Reset the instance once its header has been taken
        waited = 0;
        while (headers_taken[k] == headers_before && waited < 4000) begin
          @(negedge clk);
          waited++;
        end
        check(headers_taken[k] > headers_before, $sformatf(
              "no header of instance %0d within 4000 cycles of its trigger", k));
        repeat (urange(0, 60)) @(negedge clk);
        instance_reset(k, int'(urange(12, 48)));
        u_fast_cmd.send(FC_BCR);
        run_quiet(latency + 20);
        for (int j = 0; j < INSTANCES; j++) begin
          if (j != k) begin
            check(misses(j) == previous[j], $sformatf(
                  "instance %0d lost %0d triggers or records in the core reset of instance %0d",
                  j, misses(j) - previous[j], k));
          end
        end
        if (modes[m] != 0) begin
          check(aborted_frames[k][2] > aborts_before, $sformatf(
                "%s: no abort for the frame of instance %0d cut by its core reset",
                mode_text(modes[m]), k));
        end
      end
    end
    change_mode(0);
    drain_events();
    for (int k = 0; k < INSTANCES; k++) check_counters(k);
    check_agg_counters(1, u_rx.aborts);
  endtask

  // Lanes stalled for long stretches
  task automatic test_stall();
    /* verilator no_inline_task */
    longint unsigned previous[INSTANCES];
    int lane;
    allow_capacity_skip = 1;
    start_up(int'(urange(LAT_MIN, 80)), int'(urange(1, WIN_MAX)), 0);
    u_fast_cmd.random_triggers = 1;
    run_quiet(60);

    // Independent: only the instance of the held lane waits
    lane = int'(urange(0, LANES - 1));
    for (int k = 0; k < INSTANCES; k++) previous[k] = misses(k);
    info($sformatf("independent lane %0d held", lane));
    lane_hold(lane, 1);
    run_quiet(300);
    lane_hold(lane, 0);
    run_quiet(60);
    for (int k = 0; k < INSTANCES; k++) begin
      if (k != lane) begin
        check(misses(k) == previous[k], $sformatf(
              "instance %0d lost %0d triggers or records while independent lane %0d was held", k,
              misses(k) - previous[k], lane));
      end
    end

    // Bonded: one lane stops every lane
    foreach (LANE_COUNTS[n]) begin
      change_mode(LANE_COUNTS[3-1-n]);
      run_quiet(40);
      lane = int'(urange(0, LANE_COUNTS[3-1-n] - 1));
      info($sformatf("bonded lane %0d held", lane));
      lane_hold(lane, 1);
      run_quiet(int'(urange(150, 400)));
      lane_hold(lane, 0);
      run_quiet(60);
      lanes_stall(30);
      run_quiet(200);
      lanes_stall(0);
    end
    change_mode(0);
    drain_events();
    for (int k = 0; k < INSTANCES; k++) check_counters(k);
    check_agg_counters(1);
  endtask

  // Register resets, decode and first accesses
  task automatic expect_read(logic [QUAD_ADDR_BITS-1:0] addr, bit error_expected,
                             logic [31:0] value_expected, bit now = 0);
    /* verilator no_inline_task */
    logic [31:0] value;
    bit error;
    u_apb.transfer(0, addr, 0, 0, value, error, now);
    check(error == error_expected && (error || value == value_expected), $sformatf(
          "read of 0x%04h returned 0x%08h error %0d, expected 0x%08h error %0d", addr, value, error,
          value_expected, error_expected));
  endtask

  task automatic expect_write(logic [QUAD_ADDR_BITS-1:0] addr, logic [31:0] data,
                              bit error_expected, logic [3:0] strobe_bits = 4'hF);
    /* verilator no_inline_task */
    bit error;
    u_apb.write_strobe(addr, data, strobe_bits, error);
    check(error == error_expected, $sformatf(
          "write of 0x%08h to 0x%04h (strobe %b) answered error %0d, expected %0d", data, addr,
          strobe_bits, error, error_expected));
  endtask

  task automatic test_regs();
    /* verilator no_inline_task */
    logic [31:0] value;
    logic [11:0] agg_regs[11] = '{
        tgr_agg_pkg::AGG_REG_ID,
        tgr_agg_pkg::AGG_REG_STATUS,
        tgr_agg_pkg::AGG_REG_MODE,
        tgr_agg_pkg::AGG_REG_AM_PERIOD,
        tgr_agg_pkg::AGG_REG_START_LEVEL,
        tgr_agg_pkg::AGG_REG_COUNTER_CLEAR,
        tgr_agg_pkg::AGG_REG_FRAMES0,
        tgr_agg_pkg::AGG_REG_PROTO_ERRORS0,
        tgr_agg_pkg::AGG_REG_ABORTS,
        tgr_agg_pkg::AGG_REG_MARKER_ROUNDS,
        tgr_agg_pkg::AGG_REG_SCRUBBED
    };
    start_up(40, 2, 0);

    // Every select value
    info("APB decode");
    for (int select = 0; select < 8; select++) begin
      if (select < INSTANCES) expect_read({3'(select), REG_ID}, 0, ID_VALUE);
      else if (select == int'(SELECT_AGG)) expect_read({3'(select), 12'h000}, 0, tgr_agg_pkg::AGG_ID_VALUE);
      else begin
        expect_read({3'(select), 12'h000}, 1, 0);
        expect_read({3'(select), REG_LATENCY}, 1, 0);
        expect_write({3'(select), REG_LATENCY}, 100, 1);
        expect_write({3'(select), tgr_agg_pkg::AGG_REG_MODE}, mode_value(2), 1);
        expect_write({3'(select), 12'(urange(0, 4095)) & 12'hFFC}, $urandom, 1);
      end
    end

    // Nothing changed behind the unmapped selects
    for (int k = 0; k < INSTANCES; k++) expect_read({3'(k), REG_LATENCY}, 0, 40);
    expect_read({SELECT_AGG, tgr_agg_pkg::AGG_REG_MODE}, 0, 0);

    // Fine-time registers of every instance through the chip map
    info("fine-time registers");
    for (int k = 0; k < INSTANCES; k++) begin
      expect_read({3'(k), REG_FINE_CTRL}, 0, 0);
      expect_read({3'(k), REG_GATE_START}, 0, 0);
      expect_read({3'(k), REG_GATE_LENGTH}, 0, GATE_LENGTH_RESET);
      expect_read({3'(k), REG_GATED_HITS}, 0, 0);
      expect_write({3'(k), REG_FINE_CTRL}, 4, 1);
      expect_write({3'(k), REG_GATE_START}, GATE_START_MAX + 1, 1);
      expect_write({3'(k), REG_GATE_LENGTH}, 0, 1);
      expect_write({3'(k), REG_GATE_LENGTH}, GATE_LENGTH_MAX + 1, 1);
      expect_write({3'(k), REG_GATED_HITS}, 1, 1);
      expect_write({3'(k), REG_GATE_START}, 100, 1, 4'b0011);
      expect_write({3'(k), REG_FINE_CTRL}, k, 0);
      expect_write({3'(k), REG_GATE_START}, 300 * k + 1, 0);
      expect_write({3'(k), REG_GATE_LENGTH}, 1024 - 100 * k, 0);
    end
    for (int k = 0; k < INSTANCES; k++) begin
      expect_read({3'(k), REG_FINE_CTRL}, 0, k);
      expect_read({3'(k), REG_GATE_START}, 0, 300 * k + 1);
      expect_read({3'(k), REG_GATE_LENGTH}, 0, 1024 - 100 * k);
    end
    expect_write({3'(5), REG_FINE_CTRL}, 1, 1);
    expect_read({3'(0), REG_FINE_CTRL}, 0, 0);

    // Register rules of tgr_agg
    info("tgr_agg register rules");
    foreach (agg_regs[i]) agg_read(agg_regs[i], value);
    for (int k = 1; k < INSTANCES; k++) begin
      agg_read(tgr_agg_pkg::AGG_REG_FRAMES0 + 12'(4 * k), value);
      agg_read(tgr_agg_pkg::AGG_REG_PROTO_ERRORS0 + 12'(4 * k), value);
    end
    agg_read(12'h028, value);
    agg_read(12'h100, value);
    agg_read(12'hFFC, value);
    agg_read(12'h006, value);
    agg_write(tgr_agg_pkg::AGG_REG_ID, 0);
    agg_write(tgr_agg_pkg::AGG_REG_STATUS, 1);
    agg_write(tgr_agg_pkg::AGG_REG_FRAMES0, 1);
    agg_write(tgr_agg_pkg::AGG_REG_MARKER_ROUNDS, 1);
    agg_write(12'h100, 1);
    agg_write(tgr_agg_pkg::AGG_REG_MODE, 32'h6);
    agg_write(tgr_agg_pkg::AGG_REG_MODE, 32'h8);
    agg_write(tgr_agg_pkg::AGG_REG_MODE, 32'h10);
    agg_write(tgr_agg_pkg::AGG_REG_MODE, 32'h8000_0001);
    agg_write(tgr_agg_pkg::AGG_REG_AM_PERIOD, tgr_agg_pkg::AM_PERIOD_MIN - 1);
    agg_write(tgr_agg_pkg::AGG_REG_AM_PERIOD, tgr_agg_pkg::AM_PERIOD_MAX + 1);
    agg_write(tgr_agg_pkg::AGG_REG_START_LEVEL, 0);
    agg_write(tgr_agg_pkg::AGG_REG_START_LEVEL, tgr_agg_pkg::START_LEVEL_MAX + 1);
    agg_write(tgr_agg_pkg::AGG_REG_COUNTER_CLEAR, 2);
    expect_write({SELECT_AGG, tgr_agg_pkg::AGG_REG_AM_PERIOD}, 100, 1, 4'b0111);
    expect_write({SELECT_AGG, tgr_agg_pkg::AGG_REG_MODE}, mode_value(1), 1, 4'b0001);
    foreach (agg_regs[i]) agg_read(agg_regs[i], value);
    agg_write(tgr_agg_pkg::AGG_REG_AM_PERIOD, tgr_agg_pkg::AM_PERIOD_MIN);
    agg_write(tgr_agg_pkg::AGG_REG_AM_PERIOD, tgr_agg_pkg::AM_PERIOD_MAX);
    agg_write(tgr_agg_pkg::AGG_REG_START_LEVEL, tgr_agg_pkg::START_LEVEL_MIN);
    agg_write(tgr_agg_pkg::AGG_REG_START_LEVEL, tgr_agg_pkg::START_LEVEL_MAX);
    agg_write(tgr_agg_pkg::AGG_REG_COUNTER_CLEAR, 1);
    foreach (agg_regs[i]) agg_read(agg_regs[i], value);

    // Bonded traffic with short marker periods, then the register reset alone
    agg_write(tgr_agg_pkg::AGG_REG_AM_PERIOD, 20);
    agg_write(tgr_agg_pkg::AGG_REG_START_LEVEL, 4);
    u_fast_cmd.random_triggers = 1;
    change_mode(2);
    run_quiet(150);
    info("register-file reset alone while bonded");
    counter_slack = 4;
    lanes_may_run();
    @(negedge clk);
    presetn = 0;
    repeat (urange(1, 10)) @(negedge clk);
    presetn = 1;
    expect_read({SELECT_AGG, tgr_agg_pkg::AGG_REG_MODE}, 0, 0, 1);
    expect_read({3'(1), REG_LATENCY}, 0, LAT_RESET);
    expect_read({3'(3), REG_FINE_CTRL}, 0, 0);
    expect_read({3'(3), REG_GATE_START}, 0, 0);
    expect_read({3'(3), REG_GATE_LENGTH}, 0, GATE_LENGTH_RESET);
    expect_read({SELECT_AGG, tgr_agg_pkg::AGG_REG_AM_PERIOD}, 0, tgr_agg_pkg::AM_PERIOD_RESET);
    expect_read({SELECT_AGG, tgr_agg_pkg::AGG_REG_START_LEVEL}, 0,
                tgr_agg_pkg::START_LEVEL_RESET);
    mode_lanes = 0;
    mode_prbs  = 0;
    lanes_may_run();
    wait_mode();
    run_quiet(100);

    // An access in the first cycle after each core reset
    for (int k = 0; k < INSTANCES; k++) begin
      @(negedge clk);
      rst_n[k] = 1'b0;
      repeat (urange(2, 30)) @(negedge clk);
      rst_n[k] = 1'b1;
      expect_read({3'(k), REG_WINDOW}, 0, WIN_RESET, 1);
    end
    u_fast_cmd.send(FC_BCR);
    agg_reset_pulse(int'(urange(1, 10)), 0);
    change_mode(4);
    run_quiet(60);
    agg_reset_pulse(int'(urange(1, 10)), 4);
    run_quiet(60);
    drain_events();
    for (int k = 0; k < INSTANCES; k++) check_counters(k);
    check_agg_counters(0);
  endtask
