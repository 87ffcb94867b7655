// Mixed random test of the chip

  typedef struct {
    int episodes;
    int mode_changes;
    int double_writes;
    int prbs_modes;
    int lane_holds;
    int stall_rates;
    int instance_resets;
    int agg_resets;
    int held_changes;
    int instance_prbs;
    int readbacks;
    int monitor_toggles;
    int bcrs;
    int ecrs;
    int cals;
    int config_writes;
    int hit_rates;
    int trigger_rates;
    int register_resets;
    int reads;
    int fine_writes;
    int fine_writes_waiting;
  } quad_tally_t;

  quad_tally_t quad_count = '{default: 0};
  bit mixed_notes = 0;

  function automatic void mixed_note(string what);
    if (mixed_notes) info(what);
  endfunction
  int mixed_latency;
  int mixed_window;

  // Draw a mode, now and then with PRBS
  task automatic mixed_mode();
    /* verilator no_inline_task */
    int lanes;
    bit prbs;
    lanes = urange(0, 3) == 0 ? 0 : LANE_COUNTS[urange(0, 2)];
    prbs = lanes != 0 && urange(0, 5) == 0;
    if (urange(0, 3) == 0) begin
      set_mode(urange(0, 1) ? 0 : LANE_COUNTS[urange(0, 2)]);
      repeat (urange(0, 80)) @(negedge clk);
      quad_count.double_writes++;
    end
    set_mode(lanes, prbs);
    wait_mode();
    if (prbs) begin
      quad_count.prbs_modes++;
      run_quiet(int'(urange(5, 60)));
      change_mode(lanes);
    end
    quad_count.mode_changes++;
  endtask

  task automatic mixed_hold();
    /* verilator no_inline_task */
    int lane;
    lane = mode_lanes == 0 ? int'(urange(0, LANES - 1)) : int'(urange(0, mode_lanes - 1));
    lane_hold(lane, 1);
    run_quiet(int'(urange(20, 250)));
    lane_hold(lane, 0);
    quad_count.lane_holds++;
  endtask

  task automatic mixed_instance_reset();
    /* verilator no_inline_task */
    instance_reset(int'(urange(0, INSTANCES - 1)), int'(urange(1, 5 * CROSSING_CYCLES)));
    run_quiet(int'(urange(0, 30)));
    u_fast_cmd.send(FC_BCR);
    quad_count.instance_resets++;
  endtask

  task automatic mixed_agg_reset();
    /* verilator no_inline_task */
    int lanes;
    lanes = urange(0, 1) ? 0 : LANE_COUNTS[urange(0, 2)];
    if (urange(0, 1) == 0) begin
      set_mode(urange(0, 1) ? 0 : LANE_COUNTS[urange(0, 2)]);
      repeat (urange(0, 200)) @(negedge clk);
    end
    agg_reset_pulse(int'(urange(1, 20)), lanes);
    quad_count.agg_resets++;
  endtask

  task automatic mixed_held_change();
    /* verilator no_inline_task */
    int held;
    held = int'(urange(0, INSTANCES - 1));
    @(negedge clk);
    rst_n[held] = 1'b0;
    change_mode(mode_lanes == 0 ? LANE_COUNTS[urange(0, 2)] : 0);
    run_quiet(int'(urange(0, 20)));

    // Release the reset at a falling edge. The strobe wait returns at a rising
    // edge, where a write races the flops against what the assertions sample.
    @(negedge clk);
    rst_n[held] = 1'b1;
    u_fast_cmd.send(FC_BCR);
    quad_count.held_changes++;
  endtask

  task automatic mixed_instance_prbs();
    /* verilator no_inline_task */
    int k;
    k = int'(urange(0, INSTANCES - 1));
    inst_write(k, REG_LANE_CTRL, {30'd0, models[k].prog_lane_ctrl[1], 1'b1});
    run_quiet(int'(urange(10, 80)));
    if (urange(0, 1) == 0) mixed_mode();
    inst_write(k, REG_LANE_CTRL, {30'd0, models[k].prog_lane_ctrl[1], 1'b0});
    quad_count.instance_prbs++;
  endtask

  task automatic mixed_config();
    /* verilator no_inline_task */
    mixed_latency = urange(0, 1) ? int'(urange(LAT_MIN, 80)) : int'(urange(81, LAT_MAX));
    mixed_window = int'(urange(1, WIN_MAX));
    all_write(REG_LATENCY, mixed_latency);
    all_write(REG_WINDOW, mixed_window);
    u_fast_cmd.send(FC_BCR);
    quad_count.config_writes++;
  endtask

  // Draw fine-time settings, the ends of each range now and then
  function automatic fine_cfg_t draw_fine();
    int starts[4] = '{0, 256, 768, GATE_START_MAX};
    int lengths[4] = '{GATE_LENGTH_MIN, 256, 512, GATE_LENGTH_MAX};
    fine_cfg_t settings;
    settings.send = 1'(urange(0, 1));
    settings.gate = 1'(urange(0, 1));
    if (urange(0, 2) == 0) settings.start = TIME_W'(starts[urange(0, 3)]);
    else settings.start = TIME_W'(urange(0, GATE_START_MAX));
    if (urange(0, 2) == 0) settings.length = GATE_W'(lengths[urange(0, 3)]);
    else settings.length = GATE_W'(urange(GATE_LENGTH_MIN, GATE_LENGTH_MAX));
    return settings;
  endfunction

  // Write fine-time settings to one instance or all of them
  // Half of the time no BCR follows, so the new settings wait for a later
  // one while the triggers keep the active settings.
  task automatic mixed_fine();
    /* verilator no_inline_task */
    fine_cfg_t settings;
    int first;
    int last;
    first = int'(urange(0, INSTANCES - 1));
    last = first;
    if (urange(0, 2) == 0) begin
      first = 0;
      last  = INSTANCES - 1;
    end
    for (int k = first; k <= last; k++) begin
      settings = draw_fine();
      case (urange(0, 5))
        0: inst_write(k, REG_FINE_CTRL, {30'd0, settings.gate, settings.send});
        1: begin
          inst_write(k, REG_GATE_START, 32'(settings.start));
          inst_write(k, REG_GATE_LENGTH, 32'(settings.length));
        end
        2: begin
          // Refused values change nothing
          inst_write(k, REG_GATE_START, 32'(urange(GATE_START_MAX + 1, 4095)));
          inst_write(k, REG_GATE_LENGTH, urange(0, 1) ? 32'd0 : 32'(GATE_LENGTH_MAX + 1));
          inst_write(k, REG_FINE_CTRL, 32'(urange(4, 15)));
          write_fine(k, settings);
        end
        default: write_fine(k, settings);
      endcase
      mixed_note($sformatf("instance %0d programmed %s", k, fine_text(models[k].prog_fine)));
    end
    if (urange(0, 1) == 0) begin
      u_fast_cmd.send(FC_BCR);
    end else begin
      quad_count.fine_writes_waiting++;
    end
    quad_count.fine_writes++;
  endtask

  // Register-file reset alone; MODE returns to independent
  task automatic mixed_register_reset();
    /* verilator no_inline_task */
    counter_slack = 8;
    for (int k = 0; k < INSTANCES; k++) counter_slack += models[k].pending.size();
    lanes_may_run();
    @(negedge clk);
    presetn = 0;
    repeat (urange(1, 10)) @(negedge clk);
    presetn = 1;
    expect_read({SELECT_AGG, tgr_agg_pkg::AGG_REG_MODE}, 0, 0, 1);
    mode_lanes = 0;
    mode_prbs  = 0;
    lanes_may_run();
    mixed_latency = LAT_RESET;
    mixed_window = WIN_RESET;
    wait_mode();
    quad_count.register_resets++;
  endtask

  task automatic mixed_read();
    /* verilator no_inline_task */
    logic [31:0] value;
    int k;
    k = int'(urange(0, INSTANCES));
    if (k == INSTANCES) agg_read(12'(4 * urange(0, 27)), value);
    else inst_read(k, READABLE_REGS[urange(0, $size(READABLE_REGS) - 1)], value);
    quad_count.reads++;
  endtask

  function automatic void mixed_report();
    longint unsigned drawn;
    longint unsigned received;
    info($sformatf(
         "drawn: %0d episodes, %0d mode changes (%0d with a second write, %0d through PRBS), %0d lane holds, %0d stall rates",
         quad_count.episodes,
         quad_count.mode_changes,
         quad_count.double_writes,
         quad_count.prbs_modes,
         quad_count.lane_holds,
         quad_count.stall_rates
         ));
    info($sformatf(
         "drawn: %0d instance resets, %0d tgr_agg resets, %0d changes with an instance held, %0d instance PRBS periods, %0d register-file resets",
         quad_count.instance_resets,
         quad_count.agg_resets,
         quad_count.held_changes,
         quad_count.instance_prbs,
         quad_count.register_resets
         ));
    info($sformatf(
         "drawn: %0d readback bursts, %0d monitor toggles, %0d BCRs, %0d ECRs, %0d CALs, %0d config writes, %0d hit rates, %0d trigger rates, %0d reads",
         quad_count.readbacks,
         quad_count.monitor_toggles,
         quad_count.bcrs,
         quad_count.ecrs,
         quad_count.cals,
         quad_count.config_writes,
         quad_count.hit_rates,
         quad_count.trigger_rates,
         quad_count.reads
         ));
    info($sformatf("drawn: %0d fine-time writes, %0d of them with no BCR right after",
                   quad_count.fine_writes, quad_count.fine_writes_waiting));

    // Check that records with an empty hitmap reached the lanes
    if (empty_hitmap_percent > 0) begin
      drawn = g_instance[0].u_matrix.empty_generated + g_instance[1].u_matrix.empty_generated +
          g_instance[2].u_matrix.empty_generated + g_instance[3].u_matrix.empty_generated;
      received = 0;
      for (int k = 0; k < INSTANCES; k++) received += empty_hits[k];
      info($sformatf(
           "empty hitmaps: %0d records drawn at %0d %%, %0d hits received",
           drawn,
           empty_hitmap_percent,
           received
           ));
      check(received > 0, "no hit with an empty hitmap received");
    end
  endfunction

  // Fine-time events and gated hits seen by the models
  function automatic void mixed_fine_report();
    longint unsigned fine_events;
    longint unsigned gate_events;
    longint unsigned gated;
    longint unsigned all_gated;
    longint unsigned changes;
    longint unsigned with_fine;
    fine_events = 0;
    gate_events = 0;
    gated = 0;
    all_gated = 0;
    changes = 0;
    with_fine = 0;
    for (int k = 0; k < INSTANCES; k++) begin
      fine_events += models[k].points.fine_events;
      gate_events += models[k].points.gate_events;
      gated += models[k].points.gated_seen;
      all_gated += models[k].points.all_gated_events;
      changes += models[k].points.fine_changes_in_flight;
      with_fine += fine_hits[k];
    end
    info($sformatf(
         "fine time: %0d served events with SEND, %0d with GATE, %0d hits gated, %0d events gated whole, %0d hits with their fine time, %0d setting changes with triggers in flight",
         fine_events,
         gate_events,
         gated,
         all_gated,
         with_fine,
         changes
         ));
  endfunction

  task automatic test_mixed();
    /* verilator no_inline_task */
    int action;
    int step;
    int done;
    longint next_report;
    int k;
    allow_capacity_skip = 1;
    mixed_notes = $test$plusargs("notes");
    mixed_latency = urange(0, 1) ? int'(urange(LAT_MIN, 80)) : int'(urange(81, LAT_MAX));
    mixed_window = int'(urange(1, WIN_MAX));
    hits_mean = 2.0 + real'(urange(0, 60)) / 10.0;
    start_up(mixed_latency, mixed_window, urange(0, 1) ? 0 : LANE_COUNTS[urange(0, 2)]);
    mixed_fine();
    lanes_stall(stall_percent);
    u_fast_cmd.random_triggers = 1;
    done = 0;
    next_report = crossings / 10;
    while (done < crossings) begin
      step = int'(urange(1, 60));
      run_quiet(step);
      done += step;
      quad_count.episodes++;

      // Draw one action, weights out of 200
      action = int'(urange(0, 199));
      mixed_note($sformatf("action %0d", action));
      if (action < 20) mixed_mode();
      else if (action < 30) mixed_hold();
      else if (action < 36) begin
        lanes_stall(int'(urange(0, 3)) * 10);
        quad_count.stall_rates++;
      end else if (action < 44) mixed_instance_reset();
      else if (action < 48) mixed_agg_reset();
      else if (action < 52) mixed_held_change();
      else if (action < 58) mixed_instance_prbs();
      else if (action < 70) begin
        readbacks(int'(urange(0, INSTANCES - 1)), int'(urange(1, 5)));
        quad_count.readbacks++;
      end else if (action < 78) begin
        k = int'(urange(0, INSTANCES - 1));
        monitor(k, models[k].prog_lane_ctrl[1] == 0, int'(urange(32, 300)));
        quad_count.monitor_toggles++;
      end else if (action < 92) begin
        u_fast_cmd.send(FC_BCR);
        quad_count.bcrs++;
      end else if (action < 98) begin
        u_fast_cmd.send(FC_ECR);
        quad_count.ecrs++;
      end else if (action < 104) begin
        calibration(mixed_latency + int'(urange(0, mixed_window - 1)));
        quad_count.cals++;
      end else if (action < 112) mixed_config();
      else if (action < 120) begin
        hits_mean = 1.0 + real'(urange(0, 100)) / 10.0;
        drain = int'(urange(0, 32));
        quad_count.hit_rates++;
      end else if (action < 130) begin
        if (urange(0, 2) == 0) u_fast_cmd.burst_left = int'(urange(2, 30));
        else trig_spacing = int'(urange(6, 60));
        quad_count.trigger_rates++;
      end else if (action < 131) mixed_register_reset();
      else if (action < 150) mixed_read();
      else if (action < 162) mixed_fine();

      if (done >= next_report) begin
        info($sformatf("crossing %0d of %0d: %0d records, %0d events, %s", done, crossings,
                       records_taken(), events_received(), mode_text(mode_lanes, mode_prbs)));
        next_report += crossings / 10;
      end
    end

    // Quiet the chip and let every frame out
    for (int j = 0; j < INSTANCES; j++) begin
      inst_write(j, REG_LANE_CTRL, 0);
    end
    lanes_stall(0);
    if (mode_prbs) change_mode(mode_lanes);
    drain_events();
    mixed_report();
    mixed_fine_report();
    for (int j = 0; j < INSTANCES; j++) check_counters(j);
    check_agg_counters(0);
  endtask
