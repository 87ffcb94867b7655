// Close schedule and core-reset BCID tests

  // Served trigger whose window is still open at a BCR that raises LATENCY
  localparam logic [TAG_W-1:0] RAISE_TAG = 5'd29;
  localparam int RAISE_EVENT_LIMIT = 40;
  longint unsigned raise_cases = 0;

  // Send a TRIG and a BCR on the next strobe, then follow the TRIG's event
  // The old schedule must close the rest of the window within W - 1 strobes.
  // Under the new close age it would stay open for about 480 crossings, so
  // an event that is not in within RAISE_EVENT_LIMIT crossings fails.
  task automatic bcr_after_trigger();
    /* verilator no_inline_task */
    tb_trigger trig;
    int old_close_age;
    int waited;
    longint unsigned bcr_cycle;
    while (u_fast_cmd.directed.size() > 0) u_fast_cmd.wait_strobes(1);

    // Take the TRIG under the old values
    u_fast_cmd.send(FC_TRIG, RAISE_TAG);
    @(negedge clk);
    trig = scoreboard_h.model.pending[$];
    old_close_age = scoreboard_h.model.act_latency + scoreboard_h.model.act_window - 1;
    check(trig.tag == RAISE_TAG && trig.verdict == MUST_SERVE && trig.window > 1 && !trig.closed,
          $sformatf("TRIG before the BCR: tag %0d verdict %s window %0d closed %0d",
                    trig.tag, trig.verdict.name(), trig.window, trig.closed));

    // Raise the close age on the next strobe
    void'(u_fast_cmd.push(FC_BCR));
    u_fast_cmd.wait_strobes(1);
    check(fc_cmd == FC_BCR, "strobe after the TRIG does not carry the BCR");
    bcr_cycle = cycle;
    @(negedge clk);
    check(!trig.closed && scoreboard_h.model.act_latency + scoreboard_h.model.act_window - 1 >
          old_close_age, $sformatf(
          "BCR after the TRIG: window closed %0d, close age %0d to %0d",
          trig.closed,
          old_close_age,
          scoreboard_h.model.act_latency + scoreboard_h.model.act_window - 1
          ));

    // Wait for the event
    waited = 0;
    while (!trig.received && waited < RAISE_EVENT_LIMIT) begin
      u_fast_cmd.wait_strobes(1);
      waited++;
    end
    @(negedge clk);
    check(trig.received, $sformatf(
          "event of the TRIG before the BCR not in %0d crossings after it", RAISE_EVENT_LIMIT));
    if (!trig.closed || !trig.received) return;
    raise_cases++;
    info($sformatf(
         "TRIG one crossing before the BCR served, window closed %0d cycles after the BCR, event %0d crossings after it",
         trig.close_cycle - bcr_cycle,
         waited
         ));
  endtask

  // Fail a test that never reached the raise case
  task automatic check_raise_cases(int expected);
    /* verilator no_inline_task */
    check(raise_cases == longint'(expected), $sformatf(
          "%0d served triggers across a LATENCY raise, expected %0d", raise_cases, expected));
    info($sformatf("cover: served across a LATENCY raise %0d", raise_cases));
  endtask

  // Pulse the core reset so that the first strobe after it carries a command
  // A record also waits on its port, and both must be taken in that cycle.
  task automatic core_reset_command(int crossings_low, logic [2:0] cmd, logic [TAG_W-1:0] tag,
                                    output longint unsigned first_strobe);
    /* verilator no_inline_task */
    rec_t rec;
    while (u_fast_cmd.directed.size() > 0) u_fast_cmd.wait_strobes(1);
    u_fast_cmd.wait_strobes(1);
    @(negedge clk);
    rst_n = 0;
    rec.addr = ADDR_W'(urange(0, REGIONS - 1));
    rec.hitmap = PIXELS'(urange(1, 255));
    // Take the ToT and the stamp from one draw, as release 1.1 did
    {rec.tot, rec.stamp} = (PIXELS * TOT_W + BCID_W)'(draw_long_word());
    u_matrix.directed[int'(rec.addr)/REGIONS_PER_PORT].push_back(rec);
    repeat (CROSSING_CYCLES * crossings_low - 2) @(negedge clk);
    void'(u_fast_cmd.push(cmd, tag));
    @(negedge clk);
    rst_n = 1;
    @(posedge clk);
    first_strobe = u_fast_cmd.strobes;
    check(fc_strobe && fc_cmd == cmd, "first strobe after the core reset lost its command");
    check(cg_valid != 0, "no record offered in the first cycle after the core reset");
    check((cg_valid & ~cg_ready) == 0, $sformatf(
          "records offered in the first cycle after the core reset not taken (%b %b)",
          cg_valid,
          cg_ready
          ));
  endtask

  // Core reset with TRIGs before the BCR, headers against the script
  // The BCID restarts at 0 and advances on every strobe, so strobe k after
  // the reset (the first is 1) starts the crossing with BCID k mod 512. Until
  // the first BCR no crossing is tracked and a TRIG there carries BCID
  // (k - L) mod 512.
  task automatic reset_round(int latency, int window, int tag_base, int offsets[$]);
    /* verilator no_inline_task */
    longint unsigned first;
    logic [31:0] status;
    int last;
    u_fast_cmd.random_triggers = 0;
    wait_events(400);
    scoreboard_h.keep_events = 1;
    info($sformatf("core reset with LATENCY %0d WINDOW %0d programmed", latency, window));
    core_reset_command(3, FC_TRIG, TAG_W'(tag_base), first);
    script_event(TAG_W'(tag_base), 1, window, bcid_of(1 - latency));

    // TRIGs at chosen strobes before the BCR
    last = 1;
    foreach (offsets[i]) begin
      script_trig(first, offsets[i] - 1, TAG_W'(tag_base + i + 1), 1, window,
                  bcid_of(offsets[i] - latency));
      last = offsets[i];
    end
    apb_read(REG_STATUS, status);
    check(status[0] == 0, "STATUS.SYNCED set before a BCR");

    // Synchronize, then a TRIG whose window lies before the BCR
    send_at(first, last + 2, FC_BCR);
    script_trig(first, last + 3, TAG_W'(tag_base + offsets.size() + 1), 1, window,
                bcid_of(1 - latency));
    wait_events(400);
    scoreboard_h.keep_events = 0;
    apb_read(REG_STATUS, status);
    check(status[0] == 1, "STATUS.SYNCED clear after the BCR");
  endtask

  task automatic test_core_reset_bcid();
    /* verilator no_inline_task */
    int offsets[$];
    hits_mean = 8;
    drain = 16;
    trig_spacing = 10;
    start_up(40, 3);
    u_fast_cmd.random_triggers = 1;
    run_crossings(300);

    // Wrap of the header BCID at LATENCY 40 and of the BCID itself
    offsets = {2, 39, 40, 41, 200, 511, 512, 513};
    reset_round(40, 3, 0, offsets);
    u_fast_cmd.random_triggers = 1;
    run_crossings(300);

    // LATENCY and WINDOW loaded by the core reset, not by a BCR
    apb_write(REG_LATENCY, 100);
    apb_write(REG_WINDOW, 2);
    run_crossings(20);
    offsets = {3, 99, 100, 101};
    reset_round(100, 2, 12, offsets);
    u_fast_cmd.random_triggers = 1;
    run_crossings(400);
    drain_events();
    compare_script();
    check_counters();
  endtask
