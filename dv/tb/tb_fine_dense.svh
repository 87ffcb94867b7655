// Directed tests of the gate under dense traffic

  localparam int DENSE_LATENCY = 20;
  localparam int DENSE_RECORDS = 40;
  localparam int DENSE_GATES = 10;
  localparam int DENSE_TRIGGERS = 15;

  // Trigger strobes of a round after its first trigger
  // Eight back to back, then spacings of two and of three crossings.
  localparam int DENSE_SPACING[DENSE_TRIGGERS] = '{
      0, 1, 2, 3, 4, 5, 6, 7, 9, 11, 13, 15, 18, 21, 24
  };

  localparam int CREDIT_LATENCY = 20;
  localparam int CREDIT_GATED_EVENTS = 250;
  localparam int CREDIT_GATED_PERIOD = 12;
  localparam int CREDIT_FULL_EVENTS = 12;
  localparam int CREDIT_FULL_PERIOD = 80;
  localparam int CREDIT_QUIET_CYCLES = WATCHDOG_CYCLES / 2;
  localparam int CREDIT_FILLS = 6;

  localparam int ALTERNATE_LATENCY = LAT_MIN;
  localparam int ALTERNATE_EPOCH = 8;
  localparam int ALTERNATE_EPOCHS = 11;
  localparam int ALTERNATE_FIRST_EPOCH = 3;
  localparam int ALTERNATE_RECORDS = 32;
  localparam int ALTERNATE_WAIT = 1200;
  localparam int ALTERNATE_FIRST_START = 100;
  localparam int ALTERNATE_LAST_START = 800;
  localparam int ALTERNATE_LENGTH = 16;

  localparam int CLEAR_LATENCY = 20;
  localparam int CLEAR_RECORDS = 40;
  localparam int CLEAR_ROUNDS = 60;
  localparam int CLEAR_STEP = 5;

  // Fine times of the records offered in each crossing of a round
  int dense_times[longint][$];

  // Reads of GATED_HITS while events are in flight
  bit dense_polling = 0;
  bit dense_poll_stopped = 1;
  longint unsigned dense_polls = 0;
  longint unsigned dense_polls_inside = 0;

  // Cycles in which the ports handed over four records, and crossings filled
  longint unsigned dense_full_cycles = 0;
  longint unsigned dense_crossings = 0;

  always @(posedge clk) begin
    if (rst_n && $countones(cg_valid & cg_ready) == GRANTS) dense_full_cycles++;
  end

  // Offer a record of the crossing whose strobe was sampled last
  function automatic void dense_offer_now(int fine_time);
    fine_offer(u_fast_cmd.strobes - longint'(u_fast_cmd.chip_bcid), int'(u_fast_cmd.chip_bcid),
               fine_time);
  endfunction

  // Note a record at a hit time of the window that starts in a crossing
  function automatic void dense_place(longint first, int time_value);
    if (time_value < 0 || time_value >= 256 * WIN_MAX) return;
    dense_times[first+longint'(time_value/256)].push_back(time_value % 256);
  endfunction

  // Fill every crossing of a range up to a number of records
  function automatic void dense_fill(longint first, longint last, int records);
    for (longint k = first; k <= last; k++) begin
      while (dense_times[k].size() < records) dense_times[k].push_back(int'(urange(0, FINE_MAX)));
    end
  endfunction

  // Read GATED_HITS over and over and bound it by the events on either side
  // Every gated hit of an event is counted before its trailer is offered and
  // none before its trigger, so a read lies between the gated hits of the
  // events received before it began and those of every event in flight.
  task automatic dense_poll_gated();
    /* verilator no_inline_task */
    logic [31:0] value;
    longint low;
    longint high;
    dense_poll_stopped = 0;
    while (dense_polling) begin
      @(negedge clk);
      low = longint'(model_h.tally.gated_hits);
      apb_read(REG_GATED_HITS, value);
      high = longint'(model_h.tally.gated_hits + model_h.gated_in_flight());
      dense_polls++;
      if (longint'(value) > low) dense_polls_inside++;
      check(longint'(value) >= low && longint'(value) <= high, $sformatf(
            "GATED_HITS reads %0d with events in flight, expected %0d (events received) to %0d",
            value,
            low,
            high
            ));
      repeat (urange(0, 3)) @(negedge clk);
    end
    dense_poll_stopped = 1;
  endtask

  // Compare GATED_HITS with the reference model, which must hold it exactly here
  task automatic dense_check_exact(string what);
    /* verilator no_inline_task */
    logic [31:0] value;
    tally_t tally;
    repeat (COUNTER_LAG + 4) @(negedge clk);
    apb_read(REG_GATED_HITS, value);
    tally = model_h.tally;
    check(tally.gated_short == 0 && tally.gated_extra == 0, $sformatf(
          "%s: the model leaves GATED_HITS loose (%0d short, %0d extra)",
          what,
          tally.gated_short,
          tally.gated_extra
          ));
    check(longint'(value) == longint'(tally.gated_hits), $sformatf(
          "%s: GATED_HITS reads %0d, the reference model counts %0d", what, value, tally.gated_hits
          ));
    info($sformatf("%s: GATED_HITS %0d, reference model %0d", what, value, tally.gated_hits));
  endtask

  // One narrow gate over dense crossings, with triggers back to back and spaced
  // Every event gets one to three hits inside its gate and, now and then, one
  // just before and one just after it.
  task automatic dense_round(fine_cfg_t cfg, logic [TAG_W-1:0] first_tag);
    /* verilator no_inline_task */
    longint unsigned mark;
    longint first;
    longint last;
    int trigger_at[$];
    int stop;
    int reach;
    int next;
    int kept;
    int gated;
    string what;
    what = $sformatf("gate of %0d from %0d", cfg.length, cfg.start);
    fine_script_start();
    dense_times.delete();

    // Place records around the gate of every event
    foreach (DENSE_SPACING[i]) trigger_at.push_back(DENSE_LATENCY + WIN_MAX + DENSE_SPACING[i]);
    stop = int'(cfg.start) + int'(cfg.length);
    reach = stop < 256 * WIN_MAX ? stop : 256 * WIN_MAX;
    foreach (trigger_at[i]) begin
      first = longint'(trigger_at[i] - DENSE_LATENCY - WIN_MAX + 1);
      repeat (urange(1, 3)) dense_place(first, int'(urange(int'(cfg.start), reach - 1)));
      if (urange(0, 1) == 1) dense_place(first, int'(cfg.start) - 1);
      if (urange(0, 1) == 1) dense_place(first, stop);
    end
    last = longint'(trigger_at[$] - DENSE_LATENCY);
    dense_fill(1, last, DENSE_RECORDS);
    dense_crossings += longint'(last);

    // Offer each crossing on its own strobe and trigger on the planned ones
    fine_activate(cfg, mark);
    next = 0;
    for (int k = 1; k <= trigger_at[$]; k++) begin
      u_fast_cmd.wait_strobes(1);
      check(u_fast_cmd.strobes == mark + longint'(k), $sformatf(
            "%s: strobe %0d after the BCR missed", what, k));
      if (dense_times.exists(k)) begin
        foreach (dense_times[k][i]) dense_offer_now(dense_times[k][i]);
      end
      if (next < trigger_at.size() && trigger_at[next] == k + 1) begin
        void'(u_fast_cmd.push(FC_TRIG, TAG_W'(int'(first_tag) + next)));
        fine_expect(TAG_W'(int'(first_tag) + next), mark + longint'(k + 1), DENSE_LATENCY,
                    WIN_MAX, cfg);
        next++;
      end
    end
    kept  = 0;
    gated = 0;
    foreach (fine_script[i]) begin
      kept  += fine_script[i].kept;
      gated += fine_script[i].gated;
    end
    info($sformatf(
         "%s, SEND %0d: %0d records in %0d crossings, %0d events, %0d hits to send, %0d to gate",
         what,
         cfg.send,
         fine_records.size(),
         last,
         fine_script.size(),
         kept,
         gated
         ));
    fine_compare_script(what);
  endtask

  // Narrow gates over dense crossings of WINDOW 4
  task automatic test_fine_gate_dense();
    /* verilator no_inline_task */
    int starts[DENSE_GATES] = '{0, 256, 496, 1008, 250, 767, 600, 1023, 512, 0};
    int lengths[DENSE_GATES] = '{1, 16, 16, 16, 12, 1, 8, 1, 2, 16};
    longint unsigned full_before;
    longint unsigned hits_sent;
    fine_start(DENSE_LATENCY, WIN_MAX);
    full_before = dense_full_cycles;
    dense_polling = 1;
    fork
      dense_poll_gated();
    join_none
    for (int g = 0; g < DENSE_GATES; g++) begin
      dense_round(fine_cfg(g % 2 == 0, 1, starts[g], lengths[g]), TAG_W'(g * DENSE_TRIGGERS));
    end
    dense_polling = 0;
    wait (dense_poll_stopped);
    drain_events();
    fine_check_flags();
    fine_check_gated("after every gate");
    dense_check_exact("after every gate");

    // Check that the stimulus did what it is meant to
    hits_sent = scoreboard_h.hits_received;
    info($sformatf(
         "%0d hits sent, %0d gated, %0d cycles with four records taken, %0d reads of GATED_HITS, %0d of them above the received events",
         hits_sent,
         fine_gated_expected,
         dense_full_cycles - full_before,
         dense_polls,
         dense_polls_inside
         ));
    check(fine_gated_expected > 9 * longint'(hits_sent), $sformatf(
          "only %0d of %0d hits gated", fine_gated_expected, fine_gated_expected + hits_sent));
    check(dense_full_cycles - full_before >= 2 * dense_crossings, $sformatf(
          "four records taken in only %0d cycles over %0d dense crossings",
          dense_full_cycles - full_before,
          dense_crossings
          ));
    check(dense_polls_inside > 0, "no read of GATED_HITS fell inside the counting of an event");
    check_counters();
  endtask

  // Number of stored records in the window of a trigger that its gate keeps
  function automatic int credit_hits_due(tb_trigger trig);
    int count;
    count = 0;
    for (longint c = trig.first_seq; c <= trig.last_seq; c++) begin
      if (model_h.store.exists(c)) count += model_h.store[c].size();
    end
    return count - model_h.gated_in_window(trig);
  endfunction

  // Phase of the credit test and the state of its watchdog
  string credit_phase = "";
  bit credit_watching = 0;

  // Fail once the free lane takes no event block for a while with an event due
  // A walk that stalls, for example on a credit that never came back, stops
  // the event data on the lane. The limit is half that of the testbench
  // watchdog, so this one fires first and names the event it waited for.
  task automatic credit_watch();
    /* verilator no_inline_task */
    longint unsigned last_blocks;
    int quiet;
    string header;
    tb_trigger trig;
    last_blocks = u_lane.event_blocks;
    quiet = 0;
    while (credit_watching) begin
      @(negedge clk);
      if (u_lane.event_blocks != last_blocks || !lane_ready || !model_h.events_due()) quiet = 0;
      else quiet++;
      last_blocks = u_lane.event_blocks;
      if (quiet >= CREDIT_QUIET_CYCLES) begin
        trig = model_h.pending[0];
        if (u_lane.in_event) header = "taken";
        else header = "not taken";
        check(0, $sformatf(
              "watchdog: %s: no event block for %0d cycles while waiting for the event of trigger %0d (tag %0d L1ID %0d, %0d hits due), its header %s, %0d data blocks of it taken",
              credit_phase,
              quiet,
              trig.index,
              trig.tag,
              trig.l1id,
              credit_hits_due(trig),
              header,
              u_lane.in_event ? u_lane.data_blocks : 0
              ));
        end_test();
      end
    end
  endtask

  // Random traffic with a trigger every period crossings, then a drain
  task automatic credit_run(string what, int events, int period);
    /* verilator no_inline_task */
    longint unsigned started;
    credit_phase = what;
    info($sformatf("%s: %0d triggers, one every %0d crossings", what, events, period));
    u_fast_cmd.period = period;
    run_crossings(events * period);
    u_fast_cmd.period = 0;
    started = cycle;
    while (model_h.pending.size() > 0) @(negedge clk);
    info($sformatf("%s: every event arrived, %0d cycles of drain", what, cycle - started));
  endtask

  // Every hit gated for a long run, then full events without a reset
  task automatic test_fine_gate_credit();
    /* verilator no_inline_task */
    longint unsigned mark;
    logic [31:0] gated_first;
    logic [31:0] gated_value;
    int first_event;
    int served;
    int fewest;
    tb_lane_event seen;
    hits_mean = 0;
    drain = 2;
    scoreboard_h.keep_events = 1;
    fine_watch = 1;
    start_up(CREDIT_LATENCY, WIN_MAX);
    credit_watching = 1;
    fork
      credit_watch();
    join_none
    dense_polling = 1;
    fork
      dense_poll_gated();
    join_none

    // Keep only time 1,023, which no record takes
    u_matrix.fine_high = FINE_MAX - 1;
    fine_activate(fine_cfg(1, 1, GATE_START_MAX, 1), mark);
    hits_mean = 30;
    run_crossings(CREDIT_LATENCY + WIN_MAX);
    first_event = scoreboard_h.event_log.size();
    credit_run("every hit gated", CREDIT_GATED_EVENTS, CREDIT_GATED_PERIOD);
    served = 0;
    for (int i = first_event; i < scoreboard_h.event_log.size(); i++) begin
      seen = scoreboard_h.event_log[i];
      if (!seen.skipped) served++;
      check(seen.hit_count == 0, $sformatf(
            "event %0d sends %0d hits under a gate that keeps nothing", i, seen.hit_count));
    end
    check(served == CREDIT_GATED_EVENTS, $sformatf(
          "%0d served events under a gate that keeps nothing", served));
    dense_check_exact("every hit gated");
    apb_read(REG_GATED_HITS, gated_first);
    check(longint'(gated_first) > 100 * longint'(HIT_BUF * NUM_WALKS), $sformatf(
          "only %0d hits gated, too few to wear out the credits", gated_first));

    // Gate off with the narrow gate still programmed
    u_matrix.fine_high = FINE_MAX;
    fine_activate(fine_cfg(0, 0, GATE_START_MAX, 1), mark);
    hits_mean = 40;
    first_event = scoreboard_h.event_log.size();
    credit_run("gate off", CREDIT_FULL_EVENTS, CREDIT_FULL_PERIOD);

    // Gate of the whole window with the fine time sent
    fine_activate(fine_cfg(1, 1, 0, GATE_LENGTH_MAX), mark);
    credit_run("gate of the whole window", CREDIT_FULL_EVENTS, CREDIT_FULL_PERIOD);

    // Check that every full event filled the hit buffer of its walk many times
    fewest = -1;
    served = 0;
    for (int i = first_event; i < scoreboard_h.event_log.size(); i++) begin
      seen = scoreboard_h.event_log[i];
      if (seen.skipped) continue;
      served++;
      if (fewest < 0 || seen.hit_count < fewest) fewest = seen.hit_count;
    end
    info($sformatf("%0d full events, the smallest with %0d hits", served, fewest));
    check(served == 2 * CREDIT_FULL_EVENTS, $sformatf("%0d full events served", served));
    check(fewest >= CREDIT_FILLS * HIT_BUF, $sformatf(
          "an event of %0d hits fills the hit buffer of %0d fewer than %0d times",
          fewest,
          HIT_BUF,
          CREDIT_FILLS
          ));
    dense_polling = 0;
    wait (dense_poll_stopped);
    apb_read(REG_GATED_HITS, gated_value);
    check(gated_value == gated_first, $sformatf(
          "GATED_HITS rose from %0d to %0d with no hit outside the gate", gated_first, gated_value
          ));
    credit_watching = 0;
    drain_events();
    fine_check_flags();
    check_counters();
  endtask

  // Gates of one hit in the first crossing, in the last crossing or at time 1,023
  function automatic fine_cfg_t alternate_gate(int which);
    case (which % 3)
      0: return fine_cfg(1, 1, ALTERNATE_FIRST_START, ALTERNATE_LENGTH);
      1: return fine_cfg(1, 1, ALTERNATE_LAST_START, ALTERNATE_LENGTH);
      default: return fine_cfg(1, 1, GATE_START_MAX, 1);
    endcase
  endfunction

  // Whether a fine time falls in any gate of alternate_gate in some crossing
  function automatic bit alternate_covered(int fine_time);
    int last_fine;
    last_fine = ALTERNATE_LAST_START % 256;
    if (fine_time == GATE_START_MAX % 256) return 1;
    if (fine_time >= ALTERNATE_FIRST_START && fine_time < ALTERNATE_FIRST_START + ALTERNATE_LENGTH)
      return 1;
    return fine_time >= last_fine && fine_time < last_fine + ALTERNATE_LENGTH;
  endfunction

  // Settings of an epoch: a gate that keeps one hit, or GATE clear over the same gate
  function automatic fine_cfg_t alternate_settings(int epoch);
    fine_cfg_t cfg;
    cfg = alternate_gate(epoch / 2);
    if (epoch % 2 == 1) begin
      cfg.gate = 0;
      cfg.send = epoch % 4 == 1;
    end
    return cfg;
  endfunction

  // Draw a fine time that no gate of alternate_gate covers
  function automatic int alternate_fine();
    int value;
    do value = int'(urange(0, FINE_MAX)); while (alternate_covered(value));
    return value;
  endfunction

  // Place the one record that the gate of an event keeps
  function automatic void alternate_place(longint first, fine_cfg_t cfg);
    int start;
    start = int'(cfg.start);
    if (cfg.gate) dense_place(first, int'(urange(start, start + int'(cfg.length) - 1)));
  endfunction

  // Epochs of eight crossings with the gate on and off in turn
  // With pairs clear, one trigger follows each BCR, so consecutive events
  // alternate. With pairs set, triggers also come on the strobe before each
  // BCR, so the two events around a BCR share two crossings.
  task automatic alternate_run(bit pairs, logic [TAG_W-1:0] first_tag);
    /* verilator no_inline_task */
    longint unsigned mark;
    longint last;
    int trigger_at[$];
    int epoch;
    int next;
    int kept_once;
    fine_cfg_t cfg;
    string what;
    what = pairs ? "triggers around each BCR" : "one trigger after each BCR";
    fine_script_start();
    dense_times.delete();

    // Plan the triggers and the records they keep
    for (int e = ALTERNATE_FIRST_EPOCH; e < ALTERNATE_EPOCHS; e++) begin
      if (pairs) trigger_at.push_back(ALTERNATE_EPOCH * e - 1);
      trigger_at.push_back(ALTERNATE_EPOCH * e + 1);
    end
    foreach (trigger_at[i]) begin
      alternate_place(longint'(trigger_at[i] - ALTERNATE_LATENCY - WIN_MAX + 1),
                      alternate_settings(trigger_at[i] / ALTERNATE_EPOCH));
    end
    last = longint'(trigger_at[$] - ALTERNATE_LATENCY);
    for (longint k = 1; k <= last; k++) begin
      while (dense_times[k].size() < ALTERNATE_RECORDS) dense_times[k].push_back(alternate_fine());
    end

    // Run the epochs, programming the next settings early in each
    fine_activate(alternate_settings(0), mark);
    next = 0;
    for (int k = 1; k <= trigger_at[$]; k++) begin
      u_fast_cmd.wait_strobes(1);
      check(u_fast_cmd.strobes == mark + longint'(k), $sformatf(
            "%s: strobe %0d after the first BCR missed", what, k));
      epoch = k / ALTERNATE_EPOCH;
      if (dense_times.exists(k)) begin
        foreach (dense_times[k][i]) dense_offer_now(dense_times[k][i]);
      end
      if ((k + 1) % ALTERNATE_EPOCH == 0) begin
        void'(u_fast_cmd.push(FC_BCR));
      end else if (next < trigger_at.size() && trigger_at[next] == k + 1) begin
        cfg = alternate_settings((k + 1) / ALTERNATE_EPOCH);
        void'(u_fast_cmd.push(FC_TRIG, TAG_W'(int'(first_tag) + next)));
        fine_expect(TAG_W'(int'(first_tag) + next), mark + longint'(k + 1), ALTERNATE_LATENCY,
                    WIN_MAX, cfg);
        next++;
      end
      cfg = alternate_settings(epoch + 1);
      case (k % ALTERNATE_EPOCH)
        2: fine_write(REG_GATE_START, 32'(cfg.start), 4'hF, 0);
        3: fine_write(REG_GATE_LENGTH, 32'(cfg.length), 4'hF, 0);
        4: fine_write(REG_FINE_CTRL, {30'd0, cfg.gate, cfg.send}, 4'hF, 0);
        default: ;
      endcase
    end

    // Check that every gated event keeps exactly its one record
    kept_once = 0;
    foreach (fine_script[i]) begin
      if (!fine_script[i].cfg.gate) continue;
      check(fine_script[i].kept == 1, $sformatf(
            "%s: the script keeps %0d hits of event %0d under %s",
            what,
            fine_script[i].kept,
            i,
            fine_cfg_text(fine_script[i].cfg)
            ));
      kept_once++;
    end
    info($sformatf(
         "%s: %0d events, %0d of them with one hit kept, %0d records",
         what,
         fine_script.size(),
         kept_once,
         fine_records.size()
         ));

    // Give the lane time for the events that send every hit
    wait_events(ALTERNATE_WAIT);
    fine_compare_script(what);
  endtask

  // Gate on and off in turn at BCRs with dense crossings and triggers in flight
  task automatic test_fine_gate_alternate();
    /* verilator no_inline_task */
    fine_start(ALTERNATE_LATENCY, WIN_MAX);
    dense_polling = 1;
    fork
      dense_poll_gated();
    join_none
    alternate_run(0, 5'd0);
    alternate_run(1, 5'd16);
    dense_polling = 0;
    wait (dense_poll_stopped);
    drain_events();
    fine_check_flags();
    fine_check_gated("after both runs");
    dense_check_exact("after both runs");
    info($sformatf(
         "settings changed with triggers in flight %0d times",
         model_h.points.fine_changes_in_flight
         ));
    check(model_h.points.fine_changes_in_flight >= ALTERNATE_EPOCHS, $sformatf(
          "settings changed with triggers in flight only %0d times",
          model_h.points.fine_changes_in_flight
          ));
    check_counters();
  endtask

  // Store four dense crossings whose hits the gate removes and trigger on them
  task automatic clear_event(fine_cfg_t cfg, longint unsigned mark, logic [TAG_W-1:0] tag);
    /* verilator no_inline_task */
    longint unsigned first;
    fine_script_start();
    for (int c = 0; c < WIN_MAX; c++) begin
      u_fast_cmd.wait_strobes(1);
      if (c == 0) first = u_fast_cmd.strobes;
      for (int i = 0; i < CLEAR_RECORDS; i++) dense_offer_now(int'(urange(0, FINE_MAX - 1)));
    end
    fine_trigger(mark, int'(first - mark) + CLEAR_LATENCY + WIN_MAX - 1, tag, CLEAR_LATENCY,
                 WIN_MAX, cfg);
  endtask

  // Clear at a quiet time and check that GATED_HITS reads 0
  task automatic clear_quiet();
    /* verilator no_inline_task */
    apb_write(REG_COUNTER_CLEAR, 1);
    read_expect(REG_GATED_HITS, 0, 0);
  endtask

  // COUNTER_CLEAR swept across the counting of the gated hits of one event
  task automatic test_fine_gate_clear();
    /* verilator no_inline_task */
    longint unsigned mark;
    longint unsigned read_cycle;
    longint unsigned clear_cycle;
    logic [31:0] counted_before;
    logic [31:0] counted_after;
    logic [31:0] again;
    int gated;
    int clears_inside;
    int after_trailer;
    tb_lane_event seen;
    fine_cfg_t cfg;
    cfg = fine_cfg(1, 1, GATE_START_MAX, 1);
    fine_start(CLEAR_LATENCY, WIN_MAX);
    fine_activate(cfg, mark);

    // Reads and refused writes leave the count
    info("GATED_HITS after one event, read twice and written");
    clear_event(cfg, mark, 5'd0);
    fine_compare_script("event before the clears");
    repeat (COUNTER_LAG + 4) @(negedge clk);
    gated = fine_script[0].gated;
    read_expect(REG_GATED_HITS, 0, gated);
    read_expect(REG_GATED_HITS, 0, gated);
    fine_write(REG_GATED_HITS, 0, 4'hF, 1);
    fine_write(REG_COUNTER_CLEAR, 2, 4'hF, 1);
    fine_write(REG_COUNTER_CLEAR, 1, 4'b0001, 1);
    read_expect(REG_GATED_HITS, 0, gated);
    clear_quiet();

    // Sweep the clear over the walk, a step further after the trigger each round
    clears_inside = 0;
    after_trailer = 0;
    for (int round = 0; round < CLEAR_ROUNDS; round++) begin
      clear_event(cfg, mark, TAG_W'(round + 1));
      repeat (round * CLEAR_STEP) @(negedge clk);
      apb_read(REG_GATED_HITS, counted_before);
      read_cycle = fine_apb_cycle;
      apb_write(REG_COUNTER_CLEAR, 1);
      clear_cycle = fine_apb_cycle;
      wait_events(100);
      repeat (COUNTER_LAG + 4) @(negedge clk);
      apb_read(REG_GATED_HITS, counted_after);
      gated = fine_script[0].gated;
      seen  = scoreboard_h.event_log[$];
      if (verbose || round % 10 == 0) begin
        info($sformatf(
             "clear %0d cycles after the trigger: %0d of %0d gated hits counted before, %0d after, trailer %0d cycles after the clear",
             round * CLEAR_STEP,
             counted_before,
             gated,
             counted_after,
             longint'(seen.trailer_cycle) - longint'(clear_cycle)
             ));
      end

      // Hits counted before the read and after the clear are different hits
      check(longint'(counted_before) + longint'(counted_after) <= gated, $sformatf(
            "clear %0d cycles after the trigger: %0d counted before it and %0d after, the event gated %0d",
            round * CLEAR_STEP,
            counted_before,
            counted_after,
            gated
            ));

      // Every hit is counted before the trailer is offered
      if (seen.trailer_cycle < read_cycle) begin
        check(counted_before == gated, $sformatf(
              "GATED_HITS reads %0d after the trailer, the event gated %0d",
              counted_before,
              gated
              ));
      end
      if (seen.trailer_cycle < clear_cycle) begin
        after_trailer++;
        check(counted_after == 0, $sformatf(
              "GATED_HITS reads %0d after a clear that followed the trailer", counted_after));
      end
      if (counted_before > 0 && counted_after > 0) clears_inside++;
      if (counted_after != 0) clear_quiet();
    end
    info($sformatf(
         "%0d clears inside the counting of an event, %0d after its trailer",
         clears_inside,
         after_trailer
         ));
    check(clears_inside >= 3, $sformatf(
          "only %0d clears fell inside the counting of an event", clears_inside));
    check(after_trailer >= 3, $sformatf("only %0d clears came after the trailer", after_trailer));

    // A clear leaves later events counted in full
    clear_event(cfg, mark, 5'd31);
    fine_compare_script("event after the clears");
    repeat (COUNTER_LAG + 4) @(negedge clk);
    apb_read(REG_GATED_HITS, again);
    check(longint'(again) == fine_script[0].gated, $sformatf(
          "GATED_HITS reads %0d after a clear and one event, expected %0d",
          again,
          fine_script[0].gated
          ));
    drain_events();
    fine_check_flags();
    check_counters();
  endtask

  // Preloads of GATED_HITS below 2^32 - 1, the first a few counts below
  localparam int SATURATE_ROUNDS = 4;
  localparam int SATURATE_MARGINS[SATURATE_ROUNDS] = '{6, 1, 2, 3};

  // Stand-in for the GATED_HITS register in the netlist build
  logic [31:0] gated_hits_placeholder = '0;

  // Reads of GATED_HITS near the top of its range
  bit saturate_polling = 0;
  bit saturate_poll_stopped = 1;
  logic [31:0] saturate_floor = '0;
  longint unsigned saturate_polls = 0;
  longint unsigned saturate_polls_busy = 0;
  longint unsigned saturate_polls_top = 0;

  // Steps of the GATED_HITS register from one cycle to the next
  bit saturate_probing = 0;
  logic [31:0] saturate_before = '0;
  logic [31:0] saturate_top_from = '0;
  longint unsigned saturate_step_most = 0;
  longint unsigned saturate_multi_cycles = 0;

  always @(negedge clk) begin
    logic [31:0] now;
    logic [31:0] step;
    now  = `TGR_GATED_HITS;
    step = now - saturate_before;
    if (saturate_probing && now > saturate_before) begin
      if (longint'(step) > saturate_step_most) saturate_step_most = longint'(step);
      if (step > 1) saturate_multi_cycles++;
      if (now == '1) saturate_top_from = saturate_before;
    end
    saturate_before = now;
  end

  function automatic longint saturate_clip(longint value);
    return value > COUNTER_MAX ? COUNTER_MAX : value;
  endfunction

  // Write GATED_HITS between clock edges and check it reads back
  // The write is non-blocking, because Verilator does not build a blocking
  // write into a whole register that the design assigns. The model's tally
  // takes the same value and counts on past 2^32 - 1, so the register must
  // read the clipped tally.
  task automatic saturate_preload(logic [31:0] value);
    /* verilator no_inline_task */
    logic [31:0] reading;
    saturate_probing  = 0;
    saturate_top_from = '0;
    @(negedge clk);
`ifdef TGR_GATED_HITS_PATH_PLACEHOLDER
    check(0, "GATED_HITS path not set, the counter cannot be preloaded");
`endif
    `TGR_GATED_HITS <= value;
    model_h.tally.gated_hits = longint'(value);
    apb_read(REG_GATED_HITS, reading);
    check(reading == value, $sformatf(
          "GATED_HITS reads 0x%08h after the preload, expected 0x%08h", reading, value));
    saturate_probing = 1;
  endtask

  // Read GATED_HITS over and over and bound it by the clipped model
  // A read below the preload or below an earlier read is a counter that
  // wrapped, even when it lies inside the bounds of the model.
  task automatic saturate_poll();
    /* verilator no_inline_task */
    logic [31:0] value;
    logic [31:0] last;
    longint low;
    longint high;
    bit busy;
    saturate_poll_stopped = 0;
    last = saturate_floor;
    while (saturate_polling) begin
      @(negedge clk);
      busy = model_h.pending.size() > 0;
      low  = saturate_clip(longint'(model_h.tally.gated_hits));
      apb_read(REG_GATED_HITS, value);
      high = saturate_clip(longint'(model_h.tally.gated_hits + model_h.gated_in_flight()));
      saturate_polls++;
      if (busy) saturate_polls_busy++;
      if (value == '1) saturate_polls_top++;
      check(value >= last, $sformatf(
            "GATED_HITS reads 0x%08h after 0x%08h, from a preload of 0x%08h",
            value,
            last,
            saturate_floor
            ));
      check(longint'(value) >= low && longint'(value) <= high, $sformatf(
            "GATED_HITS reads 0x%08h, expected 0x%08h (events received) to 0x%08h", value, low, high
            ));
      last = value;
      repeat (urange(0, 3)) @(negedge clk);
    end
    saturate_poll_stopped = 1;
  endtask

  // Compare GATED_HITS twice with the clipped model once the counts have landed
  task automatic saturate_expect_top(string what);
    /* verilator no_inline_task */
    logic [31:0] value;
    longint expected;
    repeat (COUNTER_LAG + 4) @(negedge clk);
    check(model_h.tally.gated_hits > COUNTER_MAX, $sformatf(
          "%s: the model counts 0x%0h, which does not pass 2^32 - 1", what, model_h.tally.gated_hits
          ));
    expected = saturate_clip(longint'(model_h.tally.gated_hits));
    for (int i = 0; i < 2; i++) begin
      apb_read(REG_GATED_HITS, value);
      check(longint'(value) == expected, $sformatf(
            "%s: GATED_HITS reads 0x%08h, expected 0x%08h (model 0x%0h)",
            what,
            value,
            expected,
            model_h.tally.gated_hits
            ));
    end
    info($sformatf("%s: GATED_HITS 0x%08h, model 0x%0h", what, value, model_h.tally.gated_hits));
  endtask

  // Preload below the top, two events of gated hits, then a clear and one more event
  task automatic saturate_round(int round, fine_cfg_t cfg, longint unsigned mark);
    /* verilator no_inline_task */
    logic [31:0] preload;
    string what;
    preload = 32'(COUNTER_MAX - longint'(SATURATE_MARGINS[round]));
    what = $sformatf("preload 0x%08h", preload);

    // Preload at a quiet time so that no count races the write
    wait_events(400);
    repeat (COUNTER_LAG + 4) @(negedge clk);
    info($sformatf("%s, %0d below 2^32 - 1", what, SATURATE_MARGINS[round]));
    saturate_preload(preload);
    saturate_floor   = preload;
    saturate_polling = 1;
    fork
      saturate_poll();
    join_none

    // Cross the top, then count on at it
    clear_event(cfg, mark, TAG_W'(3 * round));
    fine_compare_script($sformatf("%s, event across the top", what));
    info($sformatf("%s: %0d hits gated by the event across the top", what, fine_script[0].gated));
    saturate_expect_top($sformatf("%s, after the event across the top", what));
    info($sformatf(
         "%s: GATED_HITS reached 0x%08h from 0x%08h in one cycle",
         what,
         32'hFFFF_FFFF,
         saturate_top_from
         ));
    clear_event(cfg, mark, TAG_W'(3 * round + 1));
    fine_compare_script($sformatf("%s, event at the top", what));
    saturate_expect_top($sformatf("%s, after an event at the top", what));
    saturate_polling = 0;
    wait (saturate_poll_stopped);

    // Clear at a quiet time and count one event from 0
    apb_write(REG_COUNTER_CLEAR, 1);
    read_expect(REG_GATED_HITS, 0, 0);
    clear_event(cfg, mark, TAG_W'(3 * round + 2));
    fine_compare_script($sformatf("%s, event after the clear", what));
    dense_check_exact($sformatf("%s, event after the clear", what));
    check(longint'(model_h.tally.gated_hits) == longint'(fine_script[0].gated), $sformatf(
          "%s: the model counts %0d gated hits after the clear, the script %0d",
          what,
          model_h.tally.gated_hits,
          fine_script[0].gated
          ));
  endtask

  // GATED_HITS driven past 2^32 - 1 by dense gated events, then cleared
  task automatic test_fine_gate_saturate();
    /* verilator no_inline_task */
    longint unsigned mark;
    fine_cfg_t cfg;
    cfg = fine_cfg(1, 1, GATE_START_MAX, 1);
    fine_start(CLEAR_LATENCY, WIN_MAX);
    fine_activate(cfg, mark);
    for (int round = 0; round < SATURATE_ROUNDS; round++) saturate_round(round, cfg, mark);
    saturate_probing = 0;

    // Check that the reads fell where they are meant to
    info($sformatf(
         "%0d reads of GATED_HITS, %0d with events in flight, %0d at 2^32 - 1",
         saturate_polls,
         saturate_polls_busy,
         saturate_polls_top
         ));
    info($sformatf(
         "GATED_HITS rose by at most %0d in one cycle below the top, by more than one in %0d cycles",
         saturate_step_most,
         saturate_multi_cycles
         ));
    check(saturate_polls_busy > 0, "no read of GATED_HITS fell while an event was in flight");
    check(saturate_polls_top > 0, "no read during the events found GATED_HITS at 2^32 - 1");
    drain_events();
    fine_check_flags();
    check_counters();
  endtask
