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

  // Raw blocks on the independent lanes in the recovery

  localparam int RAW_TAKE_DEPTH = 8;
  localparam int RAW_WINDOW = 12;
  localparam int RAW_ROUNDS = RAW_WINDOW;
  localparam int RAW_EXTRA_HITS = 20;
  localparam int RAW_HEADER_WAIT = 200;

  // Raw block that tgr_agg took from an instance
  typedef struct {
    block_bits_t block;
    longint unsigned cycle;
  } raw_take_t;

  raw_take_t raw_takes[INSTANCES][$];
  block_bits_t raw_dropped[INSTANCES][$];
  logic [SCRAMBLER_BITS-1:0] raw_history[LANES];
  logic [LANES-1:0] raw_held = '0;
  logic [INSTANCES-1:0] raw_rst_before = '1;
  longint unsigned raw_reset_cycle[INSTANCES];
  int raw_open_blocks[LANES];
  longint unsigned raw_left_behind = 0;

  // Outcome of one trial per instance
  bit raw_armed[INSTANCES];
  bit raw_judged[INSTANCES];
  bit raw_hit[INSTANCES];
  block_kind_e raw_hit_kind[INSTANCES];
  int raw_cut_expected[INSTANCES];

  initial begin
    for (int k = 0; k < INSTANCES; k++) begin
      raw_history[k] = '1;
      raw_reset_cycle[k] = 0;
      raw_open_blocks[k] = 0;
      raw_armed[k] = 0;
      raw_judged[k] = 0;
      raw_hit[k] = 0;
      raw_hit_kind[k] = KIND_OTHER;
      raw_cut_expected[k] = 0;
    end
  end

  // Follow the raw blocks of each instance from its port to its lane
  // A block that leaves the input stage in cycle t is offered on the lane
  // from cycle t + 1, so the raw head that leaves in the first cycle R of an
  // instance reset is a new offer in cycle R + 1 of a raw block taken before R.
  always @(posedge clk) begin
    logic [SCRAMBLER_BITS-1:0] history;
    block_bits_t block;
    block_kind_e kind;
    int found;
    bit judge;
    for (int k = 0; k < INSTANCES; k++) begin
      if (!agg_rst_n) begin
        raw_history[k] = '1;
        raw_takes[k].delete();
        raw_dropped[k].delete();
        raw_open_blocks[k] = 0;
        raw_held[k] = 0;
        raw_rst_before[k] = rst_n[k];
        continue;
      end
      if (!rst_n[k] && raw_rst_before[k]) raw_reset_cycle[k] = cycle;
      judge = raw_armed[k] && !raw_judged[k] && !rst_n[k] && cycle == raw_reset_cycle[k] + 1;

      // Match a new offer with the raw blocks taken, descrambled with the lane history
      if (lane_valid[k] && !raw_held[k]) begin
        history = raw_history[k];
        block = {descramble(history, lane_block[k][65:2]), lane_block[k][1:0]};
        found = -1;
        foreach (raw_takes[k][i]) begin
          if (raw_takes[k][i].block == block) begin
            found = i;
            break;
          end
        end
        if (found >= 0) begin
          kind = block_kind(block);
          case (kind)
            KIND_HEADER: raw_open_blocks[k] = 1;
            KIND_DATA: if (raw_open_blocks[k] > 0) raw_open_blocks[k]++;
            KIND_TRAILER: raw_open_blocks[k] = 0;
            default: ;
          endcase
          if (judge && raw_takes[k][found].cycle < raw_reset_cycle[k]) begin
            raw_hit[k] = 1;
            raw_hit_kind[k] = kind;
          end
          repeat (found + 1) void'(raw_takes[k].pop_front());
        end
        foreach (raw_dropped[k][i]) begin
          check(raw_dropped[k][i] != block, $sformatf(
                "lane %0d offers raw block %017h in cycle %0d, dropped at the reset in cycle %0d",
                k, block, cycle, raw_reset_cycle[k]));
        end
      end

      // Note the open event and set aside the raw blocks that the stage drops
      if (judge) begin
        raw_judged[k] = 1;
        raw_cut_expected[k] = raw_open_blocks[k];
        while (raw_takes[k].size() != 0 && raw_takes[k][0].cycle < raw_reset_cycle[k]) begin
          raw_dropped[k].push_back(raw_takes[k].pop_front().block);
          raw_left_behind++;
        end
      end
      if (rst_n[k]) raw_dropped[k].delete();

      // Note the raw blocks taken and follow the lane descrambler
      if (rst_n[k] && probe_valid[k] && probe_ready[k] && probe_raw[k]) begin
        raw_takes[k].push_back('{probe_block[k], cycle});
        if (raw_takes[k].size() > RAW_TAKE_DEPTH) void'(raw_takes[k].pop_front());
      end
      if (lane_valid[k] && lane_ready[k]) void'(descramble(raw_history[k], lane_block[k][65:2]));
      raw_held[k] = lane_valid[k] && !lane_ready[k];
      raw_rst_before[k] = rst_n[k];
    end
  end

  // Add hits to the next crossings of one matrix
  task automatic load_matrix(int k, int hits, int crossings);
    /* verilator no_inline_task */
    case (k)
      0: begin
        g_instance[0].u_matrix.extra_hits = hits;
        g_instance[0].u_matrix.extra_crossings = crossings;
      end
      1: begin
        g_instance[1].u_matrix.extra_hits = hits;
        g_instance[1].u_matrix.extra_crossings = crossings;
      end
      2: begin
        g_instance[2].u_matrix.extra_hits = hits;
        g_instance[2].u_matrix.extra_crossings = crossings;
      end
      default: begin
        g_instance[3].u_matrix.extra_hits = hits;
        g_instance[3].u_matrix.extra_crossings = crossings;
      end
    endcase
  endtask

  // Enter the core reset of an instance a number of cycles after the first take on its lane
  task automatic reset_after_first_take(int k, int offset);
    /* verilator no_inline_task */
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(lane_valid[k] && lane_ready[k]) && waited < 100);
    check(waited < 100, $sformatf(
          "lane %0d took no block in the 100 cycles after the tgr_agg reset", k));
    raw_armed[k] = 1;
    raw_judged[k] = 0;
    raw_hit[k] = 0;
    repeat (offset) @(negedge clk);
    rst_n[k] = 1'b0;
  endtask

  // (e) An instance reset while the raw head of its input stage leaves toward its lane
  task automatic test_stage_reset_raw();
    /* verilator no_inline_task */
    int offsets[INSTANCES];
    int trials;
    int hits;
    int header_hits;
    int data_hits;
    longint unsigned cuts_before[INSTANCES];
    longint unsigned events_before[INSTANCES];
    string what;
    trials = 0;
    hits = 0;
    header_hits = 0;
    data_hits = 0;
    cut_start();
    lanes_stall(0);
    run_quiet(CUT_LATENCY + 10);
    for (int round = 0; round < RAW_ROUNDS; round++) begin
      what = $sformatf("round %0d", round);
      settle(what);
      for (int k = 0; k < INSTANCES; k++) begin
        cuts_before[k] = cut_events[k];
        events_before[k] = events_delivered[k];
        offsets[k] = 1 + (round + 3 * k) % RAW_WINDOW;
        load_matrix(k, RAW_EXTRA_HITS, WIN_MAX);
      end

      // Trigger a long event inside a core reset of tgr_agg
      // Each instance holds an idle on offer through the reset, so its
      // header follows that idle, raw, once the reset has ended.
      u_fast_cmd.wait_strobes(4);
      u_fast_cmd.wait_strobes(CUT_LATENCY - 2);
      @(negedge clk);
      agg_rst_n = 0;
      u_fast_cmd.send(FC_TRIG, TAG_W'(urange(0, 31)));
      repeat (RAW_HEADER_WAIT + urange(0, 8)) @(negedge clk);
      agg_rst_n = 1;
      info($sformatf("%s: instance resets %0d, %0d, %0d and %0d cycles after the first lane take",
                     what, offsets[0], offsets[1], offsets[2], offsets[3]));

      // Reset each instance at its own point of its raw event
      fork
        reset_after_first_take(0, offsets[0]);
        reset_after_first_take(1, offsets[1]);
        reset_after_first_take(2, offsets[2]);
        reset_after_first_take(3, offsets[3]);
      join
      repeat (4) @(negedge clk);
      for (int k = 0; k < INSTANCES; k++) begin
        trials++;
        check(raw_judged[k], $sformatf("%s: instance %0d reset not judged", what, k));
        if (raw_hit[k]) begin
          hits++;
          if (raw_hit_kind[k] == KIND_HEADER) header_hits++;
          if (raw_hit_kind[k] == KIND_DATA) data_hits++;
          info($sformatf("%s: raw %s left input stage %0d in the first cycle of the reset", what,
                         raw_hit_kind[k].name(), k));
        end
        raw_armed[k] = 0;
      end

      // End the recovery, leave the resets and send the next event of every instance
      wait_mode();
      u_fast_cmd.wait_strobes(1);
      repeat (CROSSING_CYCLES) @(negedge clk);
      rst_n = '1;
      u_fast_cmd.send(FC_BCR);
      u_fast_cmd.wait_strobes(CUT_LATENCY + WIN_MAX);
      u_fast_cmd.send(FC_TRIG, TAG_W'(urange(0, 31)));
      run_quiet(CUT_LATENCY + 20);
      settle(what);

      // The cut event holds every block of it that the lane carried up to the reset
      for (int k = 0; k < INSTANCES; k++) begin
        if (raw_cut_expected[k] > 0) begin
          check(cut_events[k] == cuts_before[k] + 1 && cut_blocks[k] == raw_cut_expected[k],
                $sformatf(
                "%s: %0d events of instance %0d cut, the last of %0d blocks, expected one of %0d",
                what,
                cut_events[k] - cuts_before[k],
                k,
                cut_blocks[k],
                raw_cut_expected[k]
                ));
        end else begin
          check(cut_events[k] == cuts_before[k], $sformatf(
                "%s: %0d events of instance %0d cut, none of its blocks was on the lane", what,
                cut_events[k] - cuts_before[k], k));
        end
        check(events_delivered[k] > events_before[k], $sformatf(
              "%s: no event of instance %0d after its reset", what, k));
      end
    end
    info($sformatf("raw head left in the first cycle of the reset in %0d of %0d trials", hits,
                   trials));
    info($sformatf("hits: %0d headers, %0d data blocks", header_hits, data_hits));
    info($sformatf("%0d raw blocks left in the input stages after that cycle, none of them sent",
                   raw_left_behind));
    check(hits > 0, "no trial reset an instance in the cycle its raw head left the input stage");
    drain_events();
    for (int k = 0; k < INSTANCES; k++) check_counters(k);
    check_agg_counters(0);
  endtask
