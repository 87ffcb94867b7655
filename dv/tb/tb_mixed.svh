// Mixed random test

  // Run state
  longint mixed_done = 0;
  int mixed_latency;
  int mixed_window;
  bit mixed_prbs = 0;
  longint mixed_prbs_until = 0;
  bit mixed_monitor = 0;
  longint mixed_monitor_until = 0;
  longint unsigned mixed_monitor_off_blocks = 0;
  longint mixed_stall_until = -1;
  longint mixed_core_resets[$];
  longint mixed_double_from[2];
  longint mixed_double_to[2];
  longint mixed_apb_reset_at;
  bit mixed_flipped[int];
  longint unsigned mixed_stored_base = 0;

  // Stimulus tallies
  typedef struct {
    int episodes;
    int hit_rates;
    int trigger_rates;
    int bursts;
    int stalls;
    int long_stalls;
    int config_writes;
    int bcrs;
    int close_bcrs;
    int ecrs;
    int cals;
    int single_flips;
    int double_flips;
    int readbacks;
    int monitor_periods;
    int prbs_periods;
    int clears;
    int reads;
    int core_resets;
    int apb_resets;
    int fine_writes;
    int fine_refused;
    int fine_on_bcr;
    int narrow_fine;
  } mixed_tally_t;

  mixed_tally_t mixed_count = '{default: 0};

  // Error outcomes seen over the whole run
  longint unsigned mixed_flist_reads = 0;
  longint unsigned mixed_leaked_reads = 0;

  function automatic void note(string what);
    if (verbose) info(what);
  endfunction

  function automatic int draw_latency();
    int pick;
    pick = int'(urange(0, 9));
    if (pick < 5) return int'(urange(LAT_MIN, 64));
    if (pick < 8) return int'(urange(65, 200));
    return int'(urange(201, LAT_MAX));
  endfunction

  function automatic logic [31:0] lane_ctrl_value();
    return {30'd0, mixed_monitor, mixed_prbs};
  endfunction

  // Redraw the hit rate, the drain delay and the range of fine times
  // A narrow range around a gate edge puts many hits on the edge.
  task automatic mixed_hits();
    /* verilator no_inline_task */
    int center;
    fine_cfg_t programmed;
    hits_mean = 4.0 + real'(urange(0, 160)) / 10.0;
    drain = int'(urange(0, 64));
    mixed_count.hit_rates++;
    programmed = scoreboard_h.model.prog_fine;
    if (urange(0, 5) == 0) begin
      case (urange(0, 3))
        0: center = 0;
        1: center = FINE_MAX;
        2: center = int'(programmed.start) % 256;
        default: center = (int'(programmed.start) + int'(programmed.length)) % 256;
      endcase
      u_matrix.fine_low  = center > 0 ? center - 1 : 0;
      u_matrix.fine_high = center < FINE_MAX ? center + 1 : FINE_MAX;
      mixed_count.narrow_fine++;
    end else begin
      u_matrix.fine_low  = 0;
      u_matrix.fine_high = FINE_MAX;
    end
  endtask

  // Redraw the trigger rate or send a burst
  task automatic mixed_triggers();
    /* verilator no_inline_task */
    if (urange(0, 2) == 0) begin
      u_fast_cmd.burst_left = int'(urange(2, 40));
      note($sformatf("burst of %0d triggers", u_fast_cmd.burst_left));
      mixed_count.bursts++;
    end else begin
      trig_spacing = int'(urange(4, 60));
      mixed_count.trigger_rates++;
    end
  endtask

  // Redraw the back-pressure or stall the lane for a while
  task automatic mixed_stall();
    /* verilator no_inline_task */
    if (urange(0, 3) == 0) begin
      u_lane.force_stall = 1;
      mixed_stall_until = mixed_done + longint'(urange(20, 300));
      mixed_count.long_stalls++;
    end else begin
      stall_percent = int'(urange(0, 4)) * 10;
      mixed_count.stalls++;
    end
  endtask

  // Program LATENCY, WINDOW or both, now and then out of range
  task automatic mixed_config();
    /* verilator no_inline_task */
    int pick;
    pick = int'(urange(0, 9));
    if (pick == 0) begin
      apb_write(REG_LATENCY, urange(0, 1) ? LAT_MIN - 1 : LAT_MAX + 1);
    end else if (pick == 1) begin
      apb_write(REG_WINDOW, urange(0, 1) ? 0 : WIN_MAX + 1);
    end else begin
      if (pick < 7) begin
        mixed_latency = draw_latency();
        apb_write(REG_LATENCY, mixed_latency);
      end
      if (pick > 4) begin
        mixed_window = int'(urange(1, WIN_MAX));
        apb_write(REG_WINDOW, mixed_window);
      end
    end
    note($sformatf("LATENCY %0d WINDOW %0d programmed", mixed_latency, mixed_window));
    mixed_count.config_writes++;
  endtask

  // Draw a gate start, mostly at an edge of a crossing or of the window
  function automatic int draw_gate_start();
    int edges[8];
    edges = '{0, 1, 255, 256, 512, 767, 768, GATE_START_MAX};
    case (urange(0, 3))
      0: return int'(urange(0, GATE_START_MAX));
      1: return 256 * mixed_window - int'(urange(0, 1));
      default: return edges[urange(0, 7)];
    endcase
  endfunction

  // Draw a gate length, mostly one that ends at an edge
  function automatic int draw_gate_length(int start);
    int length;
    case (urange(0, 5))
      0: length = int'(urange(GATE_LENGTH_MIN, GATE_LENGTH_MAX));
      1: length = GATE_LENGTH_MIN;
      2: length = GATE_LENGTH_MAX;
      3: length = 256 * mixed_window - start + int'(urange(0, 2)) - 1;
      4: length = 256 * int'(urange(1, 4)) - start % 256;
      default: length = 256 * int'(urange(1, 2));
    endcase
    if (length < GATE_LENGTH_MIN) length = GATE_LENGTH_MIN;
    if (length > GATE_LENGTH_MAX) length = GATE_LENGTH_MAX;
    return length;
  endfunction

  // Program new fine-time settings, now and then out of range
  // The next BCR activates them, mostly while triggers are in flight. A
  // write can also complete in the cycle of a BCR strobe, which keeps the
  // old value for that BCR.
  task automatic mixed_fine();
    /* verilator no_inline_task */
    int pick;
    int start;
    int length;
    logic [31:0] control;
    pick = int'(urange(0, 9));
    start = draw_gate_start();
    length = draw_gate_length(start);
    control = {30'd0, urange(0, 9) < 6, urange(0, 1) == 1};
    case (pick)
      0: begin
        case (urange(0, 3))
          0: apb_write(REG_FINE_CTRL, 32'd1 << urange(2, 31));
          1: apb_write(REG_GATE_START, urange(GATE_START_MAX + 1, GATE_START_MAX + 5000));
          2: apb_write(REG_GATE_LENGTH, 0);
          default: apb_write(REG_GATE_LENGTH, urange(GATE_LENGTH_MAX + 1, 4095));
        endcase
        mixed_count.fine_refused++;
      end
      1: begin
        write_on_strobe(FC_BCR, REG_FINE_CTRL, control);
        mixed_count.bcrs++;
        mixed_count.fine_on_bcr++;
      end
      2: apb_write(REG_FINE_CTRL, control);
      3: apb_write(REG_GATE_START, start);
      4: apb_write(REG_GATE_LENGTH, length);
      default: begin
        apb_write(REG_FINE_CTRL, control);
        apb_write(REG_GATE_START, start);
        apb_write(REG_GATE_LENGTH, length);
      end
    endcase
    note($sformatf("fine time programmed: %s", fine_text(scoreboard_h.model.prog_fine)));
    mixed_count.fine_writes++;
  endtask

  // Send a BCR, sometimes followed by more inside the open window
  task automatic mixed_bcr();
    /* verilator no_inline_task */
    int extra;
    u_fast_cmd.send(FC_BCR);
    note("BCR");
    mixed_count.bcrs++;
    extra = urange(0, 2) == 0 ? int'(urange(1, 3)) : 0;
    for (int i = 0; i < extra; i++) begin
      u_fast_cmd.wait_strobes(urange(0, 3) == 0 ? int'(urange(0, 4)) : int'(urange(
                              0, mixed_latency + mixed_window)));
      u_fast_cmd.send(FC_BCR);
      note("BCR inside the open window");
      mixed_count.bcrs++;
      mixed_count.close_bcrs++;
    end
  endtask

  // Arm a calibration trigger, mostly with the CAL crossing in its window
  task automatic mixed_cal();
    /* verilator no_inline_task */
    int delay;
    if (urange(0, 9) < 7) delay = mixed_latency + int'(urange(0, mixed_window - 1));
    else delay = int'(urange(1, 511));
    if (delay > 511) delay = 511;
    apb_write(REG_CAL_DELAY, delay);
    apb_write(REG_CAL_TAG, urange(0, 31));
    u_fast_cmd.send(FC_CAL);
    note($sformatf("CAL with CAL_DELAY %0d", delay));
    if (urange(0, 3) == 0) begin
      u_fast_cmd.wait_strobes(urange(0, delay));
      u_fast_cmd.send(FC_CAL);
    end
    mixed_count.cals++;
  endtask

  // Pick a link word, mostly one of a recently stored record
  // While a group still hands out fresh entries in order after a core reset,
  // the entries a little below the stored count hold lists of open crossings,
  // which triggers walk. Later every entry is drawn alike.
  function automatic int flip_entry();
    longint frontier;
    longint span;
    longint entry;
    frontier = longint'(scoreboard_h.model.stored_total - mixed_stored_base) / NUM_GROUPS;
    span = longint'(hits_mean * real'(mixed_latency + mixed_window) / real'(NUM_GROUPS)) + 16;
    entry = frontier - longint'(urange(8, 32'(span)));
    if (frontier >= GROUP_ENTRIES || entry < 0 || urange(0, 3) == 0) begin
      entry = longint'(urange(0, GROUP_ENTRIES - 1));
    end
    return int'(entry);
  endfunction

  // Flip link bits of one word not flipped since the last core reset
  task automatic mixed_flip(int bits);
    /* verilator no_inline_task */
    int group;
    int entry;
    int first;
    int second;
    logic [LINK_W-1:0] mask;
    do begin
      group = int'(urange(0, NUM_GROUPS - 1));
      entry = flip_entry();
    end while (mixed_flipped.exists(group * GROUP_ENTRIES + entry));
    mixed_flipped[group*GROUP_ENTRIES+entry] = 1;
    first = int'(urange(0, LINK_W - 1));
    mask = LINK_W'(1) << first;
    if (bits == 2) begin
      do second = int'(urange(0, LINK_W - 1)); while (second == first);
      mask |= LINK_W'(1) << second;
    end

    // Write between clock edges so no design write races the upset
    @(negedge clk);
`ifdef TGR_LINK_PATH_PLACEHOLDER
    check(0, "link word path not set, the fault cannot be injected");
`endif
    case (group)
      0: `TGR_LINK_WORD(0, entry) = `TGR_LINK_WORD(0, entry) ^ mask;
      1: `TGR_LINK_WORD(1, entry) = `TGR_LINK_WORD(1, entry) ^ mask;
      2: `TGR_LINK_WORD(2, entry) = `TGR_LINK_WORD(2, entry) ^ mask;
      default: `TGR_LINK_WORD(3, entry) = `TGR_LINK_WORD(3, entry) ^ mask;
    endcase
    scoreboard_h.model.link_flip(bits);
    if (bits == 1) mixed_count.single_flips++;
    else mixed_count.double_flips++;
    if (verbose) info($sformatf("%0d bits flipped in link word %0d of group %0d", bits, entry, group));
  endtask

  // Queue readback frames, some of them refused
  task automatic mixed_readback();
    /* verilator no_inline_task */
    int count;
    logic [31:0] target;
    bit error;
    count = int'(urange(1, 6));
    for (int i = 0; i < count; i++) begin
      case (urange(0, 9))
        0: target = 32'(REG_READBACK);
        1: target = 32'(urange(0, 4095));
        default: target = 32'(READABLE_REGS[urange(0, $size(READABLE_REGS) - 1)]);
      endcase
      u_apb.write(REG_READBACK, target, error);
      mixed_count.readbacks++;
    end
  endtask

  // Turn monitoring on with a new period, or off
  task automatic mixed_monitor_toggle();
    /* verilator no_inline_task */
    if (!mixed_monitor) begin
      apb_write(REG_MON_PERIOD, urange(32, 300));
      mixed_monitor = 1;
      scoreboard_h.monitor_allowed = 1;
      scoreboard_h.model.monitor_lingering = 1;
      apb_write(REG_LANE_CTRL, lane_ctrl_value());
      mixed_monitor_until = mixed_done + longint'(urange(50, 2000));
      mixed_count.monitor_periods++;
    end else begin
      mixed_monitor = 0;
      apb_write(REG_LANE_CTRL, lane_ctrl_value());
      mixed_monitor_off_blocks = u_lane.blocks - u_lane.prbs_blocks;
    end
  endtask

  // Keep accepting monitor frames until the queue has surely emptied
  // A frame queued before monitoring was turned off can wait behind four
  // others, and the lane sends no service frame in PRBS mode.
  function automatic void mixed_monitor_settle();
    if (!mixed_monitor && scoreboard_h.monitor_allowed &&
        u_lane.blocks - u_lane.prbs_blocks > mixed_monitor_off_blocks + 6 * SERVICE_SPACING) begin
      scoreboard_h.monitor_allowed = 0;
      scoreboard_h.model.monitor_lingering = 0;
    end
  endfunction

  // Wait for STATUS.PRBS to read a value
  task automatic wait_prbs_status(bit value);
    /* verilator no_inline_task */
    logic [31:0] status;
    int waited;
    waited = 0;
    do begin
      u_fast_cmd.wait_strobes(1);
      waited++;
      apb_read(REG_STATUS, status);
    end while (status[2] != value && waited < 400);
    check(status[2] == value, $sformatf(
          "STATUS.PRBS reads %0d %0d crossings after LANE_CTRL.PRBS was %s",
          status[2],
          waited,
          value ? "set" : "cleared"
          ));
  endtask

  task automatic mixed_prbs_enter();
    /* verilator no_inline_task */
    mixed_release_stall();
    u_lane.prbs_allowed = 1;
    mixed_prbs = 1;
    apb_write(REG_LANE_CTRL, lane_ctrl_value());
    note("LANE_CTRL.PRBS set");
    wait_prbs_status(1);
    mixed_prbs_until = mixed_done + longint'(urange(5, 150));
    mixed_count.prbs_periods++;
  endtask

  // Leave PRBS mode and wait for the lane to send the first block after it
  task automatic mixed_prbs_leave(bit write_register);
    /* verilator no_inline_task */
    int waited;
    mixed_release_stall();
    mixed_prbs = 0;
    if (write_register) apb_write(REG_LANE_CTRL, lane_ctrl_value());
    note("LANE_CTRL.PRBS cleared");
    wait_prbs_status(0);
    waited = 0;
    while (u_lane.in_prbs && waited < 100) begin
      u_fast_cmd.wait_strobes(1);
      waited++;
    end
    check(!u_lane.in_prbs, "lane still sends PRBS blocks after STATUS.PRBS cleared");
    u_lane.prbs_allowed = 0;
  endtask

  task automatic mixed_release_stall();
    /* verilator no_inline_task */
    u_lane.force_stall = 0;
    mixed_stall_until = -1;
  endtask

  // Read a register and bound a counter by the model's tallies
  task automatic mixed_read();
    /* verilator no_inline_task */
    logic [11:0] addr;
    logic [31:0] value;
    bit error;
    longint gated_low;
    longint unsigned clears;
    addr = urange(0, 19) == 0 ? 12'(urange(0, 4095)) : READABLE_REGS[urange(0, $size(READABLE_REGS) - 1)];

    // Take the gated hits of the events received before the read begins
    gated_low = scoreboard_h.gated_low();
    clears = scoreboard_h.model.clears;
    u_apb.read(addr, value, error);
    if (!error) scoreboard_h.check_bound("APB read", 16'(addr), value);
    if (!error && addr == REG_GATED_HITS && clears == scoreboard_h.model.clears) begin
      check(longint'(value) >= gated_low, $sformatf(
            "GATED_HITS reads %0d, the events received before the read counted %0d",
            value,
            gated_low
            ));
    end
    if (!error && addr == REG_STATUS && value[1]) mixed_flist_reads++;
    if (!error && addr == REG_LEAKED && value != 0) mixed_leaked_reads++;
    mixed_count.reads++;
  endtask

  task automatic mixed_clear();
    /* verilator no_inline_task */
    apb_write(REG_COUNTER_CLEAR, 1);
    counter_slack = scoreboard_h.model.pending.size() + 2;
    mixed_count.clears++;
    @(negedge clk);
    info($sformatf(
         "COUNTER_CLEAR with %0d triggers pending, %0d late records and %0d events just before it",
         scoreboard_h.model.pending.size(),
         scoreboard_h.model.late_slack,
         scoreboard_h.model.events_slack
         ));
  endtask

  // Reset the core alone, with an ECR and a record waiting for the first cycle after it
  task automatic mixed_core_reset();
    /* verilator no_inline_task */
    int crossings_low;
    if (mixed_prbs) mixed_prbs_leave(1);
    crossings_low = int'(urange(1, 5));
    info($sformatf("core reset for %0d crossings", crossings_low));
    core_reset_pulse(crossings_low, 1);
    mixed_flipped.delete();
    mixed_count.core_resets++;

    // Synchronize again after a while
    u_fast_cmd.wait_strobes(urange(0, 100));
    u_fast_cmd.send(FC_BCR);
    mixed_stored_base = scoreboard_h.model.stored_total;
    mixed_count.bcrs++;
  endtask

  // Reset the register file alone, with a read in the first cycle after it
  task automatic mixed_apb_reset();
    /* verilator no_inline_task */
    logic [31:0] value;
    bit error;
    info("register-file reset");
    counter_slack = scoreboard_h.model.pending.size() + 2;
    @(negedge clk);
    presetn = 0;
    repeat (urange(1, 10)) @(negedge clk);
    presetn = 1;
    u_apb.transfer(0, REG_LATENCY, 0, 0, value, error, 1);
    check(value == LAT_RESET && !error, $sformatf(
          "LATENCY reads %0d error %0d in the first cycle after the register-file reset", value,
          error));
    mixed_latency = LAT_RESET;
    mixed_window = WIN_RESET;
    if (mixed_monitor) begin
      mixed_monitor = 0;
      mixed_monitor_off_blocks = u_lane.blocks - u_lane.prbs_blocks;
    end
    if (mixed_prbs) mixed_prbs_leave(0);
    mixed_count.apb_resets++;
  endtask

  // Close long periods that are due
  task automatic mixed_expire();
    /* verilator no_inline_task */
    if (mixed_stall_until >= 0 && mixed_done >= mixed_stall_until) mixed_release_stall();
    if (mixed_prbs && mixed_done >= mixed_prbs_until) mixed_prbs_leave(1);
    if (mixed_monitor && mixed_done >= mixed_monitor_until) mixed_monitor_toggle();
    mixed_monitor_settle();
  endtask

  // Double-bit flips only between two close core resets
  // A cut free list stays short until the next core reset rebuilds the lists,
  // so the loose checks that double-bit flips need end there.
  function automatic bit double_flip_window();
    foreach (mixed_double_from[i]) begin
      if (mixed_done > mixed_double_from[i] && mixed_done < mixed_double_to[i]) return 1;
    end
    return 0;
  endfunction

  function automatic void mixed_report();
    info($sformatf(
         "drawn: %0d episodes, %0d hit rates, %0d trigger rates, %0d bursts, %0d stall rates, %0d long stalls",
         mixed_count.episodes,
         mixed_count.hit_rates,
         mixed_count.trigger_rates,
         mixed_count.bursts,
         mixed_count.stalls,
         mixed_count.long_stalls
         ));
    info($sformatf(
         "drawn: %0d config writes, %0d BCRs (%0d close), %0d ECRs, %0d CALs, %0d reads, %0d clears",
         mixed_count.config_writes,
         mixed_count.bcrs,
         mixed_count.close_bcrs,
         mixed_count.ecrs,
         mixed_count.cals,
         mixed_count.reads,
         mixed_count.clears
         ));
    info($sformatf(
         "drawn: %0d single and %0d double link flips, %0d READBACK writes, %0d monitor and %0d PRBS periods, %0d core and %0d register-file resets",
         mixed_count.single_flips,
         mixed_count.double_flips,
         mixed_count.readbacks,
         mixed_count.monitor_periods,
         mixed_count.prbs_periods,
         mixed_count.core_resets,
         mixed_count.apb_resets
         ));
    info($sformatf(
         "drawn: %0d fine-time writes, %0d of them out of range and %0d in the cycle of a BCR, %0d narrow ranges of fine times",
         mixed_count.fine_writes,
         mixed_count.fine_refused,
         mixed_count.fine_on_bcr,
         mixed_count.narrow_fine
         ));
    info($sformatf(
         "seen: %0d events with the fine time, %0d gated, %0d skipped with flags, %0d hits gated, %0d events with every hit gated, %0d hits on a gate edge, %0d settings changes with triggers in flight",
         model_h.points.fine_events,
         model_h.points.gate_events,
         model_h.points.skipped_with_flags,
         model_h.points.gated_seen,
         model_h.points.all_gated_events,
         model_h.points.gate_edge_hits,
         model_h.points.fine_changes_in_flight
         ));
    info($sformatf(
         "seen: %0d events corrected, %0d truncated, %0d records missing for entries, STATUS.FLIST_ERR read set %0d times, LEAKED read above 0 %0d times",
         scoreboard_h.corrected_events,
         scoreboard_h.truncated_events,
         scoreboard_h.missing_total,
         mixed_flist_reads,
         mixed_leaked_reads
         ));
    info($sformatf(
         "seen: %0d BCRs inside an old schedule, %0d old-schedule closes, %0d capacity skips, %0d lost triggers, at most %0d triggers on one crossing",
         model_h.points.bcr_in_old_schedule,
         model_h.points.old_schedule,
         model_h.points.capacity_skip,
         model_h.points.lost,
         model_h.points.most_refs
         ));
    info($sformatf(
         "checked: %0d counter values bounded, %0d readback and %0d monitor frames",
         scoreboard_h.bounded_frames,
         scoreboard_h.readback_frames,
         scoreboard_h.monitor_frames
         ));

    // Check that records with an empty hitmap reached the lane
    if (empty_hitmap_percent > 0) begin
      info($sformatf(
           "empty hitmaps: %0d records drawn at %0d %%, %0d hits received",
           u_matrix.empty_generated,
           empty_hitmap_percent,
           u_lane.empty_hits
           ));
      check(u_lane.empty_hits > 0, "no hit with an empty hitmap received");
    end
  endfunction

  task automatic test_mixed();
    /* verilator no_inline_task */
    int action;
    int step;
    longint next_report;
    allow_capacity_skip = 1;

    // Plan two pairs of core resets with double-bit flips inside each pair
    for (int pair = 0; pair < 2; pair++) begin
      mixed_double_from[pair] = longint'(urange(crossings * (10 + 45 * pair) / 100,
                                                crossings * (35 + 45 * pair) / 100));
      mixed_double_to[pair] = mixed_double_from[pair] + longint'(urange(800, 1500));
      mixed_core_resets.push_back(mixed_double_from[pair]);
      mixed_core_resets.push_back(mixed_double_to[pair]);
    end
    mixed_apb_reset_at = longint'(urange(crossings / 10, crossings * 9 / 10));
    info($sformatf(
         "%0d crossings, core resets at %0d, %0d, %0d and %0d, register-file reset at %0d",
         crossings,
         mixed_core_resets[0],
         mixed_core_resets[1],
         mixed_core_resets[2],
         mixed_core_resets[3],
         mixed_apb_reset_at
         ));

    mixed_latency = draw_latency();
    mixed_window = int'(urange(1, WIN_MAX));
    mixed_hits();
    start_up(mixed_latency, mixed_window);
    u_fast_cmd.random_triggers = 1;
    next_report = crossings / 10;

    while (mixed_done < crossings) begin
      step = int'(urange(1, 40));
      u_fast_cmd.wait_strobes(step);
      mixed_done += step;
      mixed_count.episodes++;
      mixed_expire();

      // Planned resets
      if (mixed_core_resets.size() > 0 && mixed_done >= mixed_core_resets[0]) begin
        mixed_core_reset();
        void'(mixed_core_resets.pop_front());
      end
      if (mixed_apb_reset_at >= 0 && mixed_done >= mixed_apb_reset_at) begin
        mixed_apb_reset();
        mixed_apb_reset_at = -1;
      end

      // Draw one action, weights out of 200
      action = int'(urange(0, 199));
      if (action < 8) mixed_hits();
      else if (action < 22) mixed_triggers();
      else if (action < 34) mixed_stall();
      else if (action < 46) mixed_config();
      else if (action < 60) mixed_bcr();
      else if (action < 68) begin
        u_fast_cmd.send(FC_ECR);
        mixed_count.ecrs++;
      end else if (action < 76) mixed_cal();
      else if (action < 84) mixed_flip(1);
      else if (action < 112) begin
        if (double_flip_window()) mixed_flip(2);
      end else if (action < 122) mixed_readback();
      else if (action < 126) mixed_monitor_toggle();
      else if (action < 130) begin
        if (!mixed_prbs) mixed_prbs_enter();
      end else if (action < 131) mixed_clear();
      else if (action < 151) mixed_read();
      else if (action < 163) mixed_fine();

      if (mixed_done >= next_report) begin
        info($sformatf(
             "crossing %0d of %0d: %0d records, %0d events, %0d link flips",
             mixed_done,
             crossings,
             scoreboard_h.model.tally.records_taken,
             u_lane.events_seen,
             mixed_count.single_flips + mixed_count.double_flips
             ));
        next_report += crossings / 10;
      end
    end

    // Quiet the lane and let every event out
    if (mixed_prbs) mixed_prbs_leave(1);
    mixed_release_stall();
    stall_percent = 0;
    drain_events();
    mixed_report();
    check_counters();
  endtask
