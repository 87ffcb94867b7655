// Events cut by an instance reset on an independent lane

  localparam int CUT_LATENCY = 20;

  // Counts of the receiver before one cut
  typedef struct {
    longint unsigned cuts;
    longint unsigned discarded;
    longint unsigned after_notice[tb_agg_pkg::NOTICE_NEXT_KINDS];
  } cut_counts_t;

  function automatic cut_counts_t cut_counts(int k);
    cut_counts_t counts;
    counts.cuts = cut_events[k];
    counts.discarded = u_rx.discarded;
    foreach (counts.after_notice[i]) counts.after_notice[i] = u_rx.after_notice[i];
    return counts;
  endfunction

  // Check that one event was cut and what followed its notice
  function automatic void check_cut(int k, cut_counts_t earlier, tb_agg_pkg::notice_next_e next,
                                    string what);
    check(cut_events[k] == earlier.cuts + 1, $sformatf(
          "%s: %0d events of instance %0d cut, expected 1", what, cut_events[k] - earlier.cuts, k));
    for (int i = 0; i < int'(tb_agg_pkg::NOTICE_NEXT_KINDS); i++) begin
      check(u_rx.after_notice[i] - earlier.after_notice[i] == longint'(i == int'(next)), $sformatf(
            "%s: %0d notices followed by %s, expected %0d", what,
            u_rx.after_notice[i] - earlier.after_notice[i], tb_agg_pkg::notice_next_e'(i),
            i == int'(next)));
    end
  endfunction

  // Start a long event on instance k and enter its core reset once its header is on the lane
  // With hold set, lane k is held from the header on, so that the input stage holds a block.
  task automatic reset_in_event(int k, bit hold = 0);
    /* verilator no_inline_task */
    longint unsigned headers_before;
    int waited;
    headers_before = headers_taken[k];
    big_event(k, CUT_LATENCY);
    waited = 0;
    while (headers_taken[k] == headers_before && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    check(headers_taken[k] > headers_before, $sformatf(
          "no header of instance %0d within 4000 cycles of its trigger", k));
    if (hold) lane_hold(k, 1);
    repeat (urange(hold ? 30 : 0, 60)) @(negedge clk);

    // Start in the cycle after a strobe, as the instance tests do
    u_fast_cmd.wait_strobes(1);
    @(negedge clk);
    rst_n[k] = 1'b0;
    info($sformatf("instance %0d enters its core reset in mid-event", k));
  endtask

  // Leave the reset so that a strobe falls in the first cycle after it
  task automatic leave_reset(int k);
    /* verilator no_inline_task */
    u_fast_cmd.wait_strobes(1);
    repeat (CROSSING_CYCLES) @(negedge clk);
    rst_n[k] = 1'b1;
  endtask

  // Leave the reset, synchronize and trigger the next event
  task automatic next_event(int k);
    /* verilator no_inline_task */
    if (!rst_n[k]) leave_reset(k);
    u_fast_cmd.send(FC_BCR);
    u_fast_cmd.wait_strobes(CUT_LATENCY + WIN_MAX);
    u_fast_cmd.send(FC_TRIG, TAG_W'(urange(0, 31)));
    run_quiet(CUT_LATENCY + 20);
  endtask

  // Wait until the events of every instance have arrived
  task automatic settle(string what);
    /* verilator no_inline_task */
    int waited;
    waited = 0;
    while (all_outstanding() > 0 && waited < 200) begin
      u_fast_cmd.wait_strobes(1);
      waited++;
    end
    check(all_outstanding() == 0, $sformatf("%s: %0d events still due", what, all_outstanding()));
  endtask

  // Start up in independent mode
  task automatic cut_start();
    /* verilator no_inline_task */
    allow_capacity_skip = 1;
    hits_mean = 2;
    start_up(CUT_LATENCY, WIN_MAX, 0);
  endtask

  // (a) The idle from all ones, then the next header
  task automatic test_cut_header();
    /* verilator no_inline_task */
    cut_counts_t earlier;
    longint unsigned events_before;
    string what;
    cut_start();
    lanes_stall(10);
    run_quiet(CUT_LATENCY + 10);
    for (int round = 0; round < 8; round++) begin
      int k;
      k = round % INSTANCES;
      what = $sformatf("cut %0d on lane %0d", round, k);
      settle(what);
      earlier = cut_counts(k);
      events_before = events_delivered[k];
      reset_in_event(k);
      repeat (urange(12, 48)) @(negedge clk);
      next_event(k);
      settle(what);
      check_cut(k, earlier, tb_agg_pkg::NOTICE_NEXT_BLOCK, what);
      check(u_rx.discarded == earlier.discarded + 1, $sformatf(
            "%s: %0d blocks discarded, expected the first idle only", what,
            u_rx.discarded - earlier.discarded));
      check(events_delivered[k] > events_before, $sformatf(
            "%s: no event of instance %0d after the cut", what, k));
    end
    drain_events();
    for (int k = 0; k < INSTANCES; k++) check_counters(k);
    check_agg_counters(1);
  endtask

  // (b) The lane held at the reset, so that blocks taken before it are sent after it
  task automatic test_cut_held();
    /* verilator no_inline_task */
    cut_counts_t earlier;
    longint unsigned events_before;
    longint unsigned held_before;
    string what;
    cut_start();
    run_quiet(CUT_LATENCY + 10);
    for (int round = 0; round < 8; round++) begin
      int k;
      k = round % INSTANCES;
      what = $sformatf("cut %0d on held lane %0d", round, k);
      settle(what);
      earlier = cut_counts(k);
      events_before = events_delivered[k];
      held_before = u_rx.held_ahead;
      reset_in_event(k, 1);
      repeat (urange(12, 48)) @(negedge clk);
      lane_hold(k, 0);
      next_event(k);
      settle(what);
      check_cut(k, earlier, tb_agg_pkg::NOTICE_NEXT_BLOCK, what);
      check(u_rx.discarded == earlier.discarded + 1, $sformatf(
            "%s: %0d blocks discarded, expected the first idle only", what,
            u_rx.discarded - earlier.discarded));
      check(u_rx.held_ahead >= held_before + 1, $sformatf(
            "%s: %0d blocks sent ahead of the notice after the reset, expected at least 1", what,
            u_rx.held_ahead - held_before));
      check(events_delivered[k] > events_before, $sformatf(
            "%s: no event of instance %0d after the cut", what, k));
    end
    drain_events();
    for (int k = 0; k < INSTANCES; k++) check_counters(k);
    check_agg_counters(1);
  endtask

  // (c) Enter while the instance is held in its reset
  task automatic test_cut_enter();
    /* verilator no_inline_task */
    int cases[6][2] = '{'{2, 4}, '{2, 1}, '{0, 2}, '{3, 2}, '{1, 4}, '{3, 1}};
    cut_counts_t earlier;
    string what;
    int k;
    int lanes;
    cut_start();
    run_quiet(CUT_LATENCY + 10);
    foreach (cases[c]) begin
      k = cases[c][0];
      lanes = cases[c][1];
      what = $sformatf("cut on lane %0d, then %s", k, mode_text(lanes));
      settle(what);
      earlier = cut_counts(k);
      reset_in_event(k);
      repeat (urange(1, 20)) @(negedge clk);
      change_mode(lanes);
      run_quiet(int'(urange(5, 30)));
      next_event(k);
      settle(what);
      change_mode(0);
      run_quiet(10);

      // Lanes of the group see the marker round next, a lane that went off the first idle
      check_cut(k, earlier, k < lanes ? tb_agg_pkg::NOTICE_NEXT_MARKER :
                tb_agg_pkg::NOTICE_NEXT_BLOCK, what);
    end
    drain_events();
    for (int j = 0; j < INSTANCES; j++) check_counters(j);
    check_agg_counters(1);
  endtask

  // (d) A core reset of tgr_agg while the instance is held in its reset
  task automatic test_cut_agg_reset();
    /* verilator no_inline_task */
    cut_counts_t earlier;
    string what;
    int k;
    int lanes;
    bit release_early;
    cut_start();
    run_quiet(CUT_LATENCY + 10);
    for (int round = 0; round < 8; round++) begin
      k = int'(urange(0, INSTANCES - 1));
      lanes = urange(0, 1) ? 0 : LANE_COUNTS[urange(0, 2)];
      release_early = round % 2 == 0;
      what = $sformatf("cut %0d on lane %0d, then a tgr_agg reset toward %s", round, k,
                       mode_text(lanes));
      settle(what);
      earlier = cut_counts(k);
      reset_in_event(k);
      repeat (urange(12, 40)) @(negedge clk);

      // Leave the instance reset inside the tgr_agg reset or after its recovery
      fork
        agg_reset_pulse(int'(release_early ? urange(30, 40) : urange(8, 20)), lanes);
        if (release_early) leave_reset(k);
      join
      next_event(k);
      if (mode_lanes != 0) change_mode(0);
      run_quiet(10);
      check_cut(k, earlier, tb_agg_pkg::NOTICE_NEXT_RESTART, what);
    end
    drain_events();
    for (int j = 0; j < INSTANCES; j++) check_counters(j);
    check_agg_counters(0);
  endtask
