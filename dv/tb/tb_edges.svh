// Tests of requests that meet and of register edges

  // Event expected by a script
  typedef struct {
    logic [TAG_W-1:0] tag;
    bit skipped;
    int window;
    bit bcid_known;
    logic [BCID_W-1:0] bcid;
  } edge_event_t;

  edge_event_t edge_script[$];

  // APB writes completed in the cycle of a strobe
  longint unsigned strobe_writes = 0;
  logic [2:0] strobe_write_cmd;
  logic [11:0] strobe_write_addr;

  always @(posedge clk) begin
    if (rst_n && fc_strobe && psel && penable && pready && pwrite) begin
      strobe_writes++;
      strobe_write_cmd  = fc_cmd;
      strobe_write_addr = paddr;
    end
  end

  // Late count read over APB and the model's tally at the same time
  logic [31:0] late_read_base;
  longint unsigned late_model_base;

  // Send a command on the strobe a number of strobes after a marked one
  task automatic send_at(longint unsigned mark, int offset, logic [2:0] cmd,
                         logic [TAG_W-1:0] tag = '0);
    /* verilator no_inline_task */
    while (u_fast_cmd.strobes + 1 < mark + longint'(offset)) @(posedge clk);
    check(u_fast_cmd.strobes + 1 == mark + longint'(offset) && u_fast_cmd.directed.size() == 0,
          $sformatf("command for strobe %0d after the mark is late", offset));
    u_fast_cmd.send(cmd, tag);
  endtask

  // Note an expected event, with a BCID of -1 when it is not checked
  function automatic void script_event(logic [TAG_W-1:0] tag, bit skipped, int window,
                                       int bcid = -1);
    edge_script.push_back('{tag, skipped, window, bcid >= 0, BCID_W'(bcid)});
  endfunction

  // Send a TRIG and note its event
  task automatic script_trig(longint unsigned mark, int offset, logic [TAG_W-1:0] tag,
                             bit skipped, int window, int bcid = -1);
    /* verilator no_inline_task */
    send_at(mark, offset, FC_TRIG, tag);
    script_event(tag, skipped, window, bcid);
  endtask

  // BCID of a crossing from a signed count of crossings since a BCR
  function automatic int bcid_of(longint crossings);
    return int'(((crossings % BCID_SPAN) + BCID_SPAN) % BCID_SPAN);
  endfunction

  // Compare the events received with the script
  task automatic compare_script();
    /* verilator no_inline_task */
    int count;
    tb_lane_event seen;
    count = scoreboard_h.event_log.size();
    check(count == edge_script.size(), $sformatf(
          "%0d events, the script expects %0d", count, edge_script.size()));
    if (count > edge_script.size()) count = edge_script.size();
    for (int i = 0; i < count; i++) begin
      seen = scoreboard_h.event_log[i];
      check(seen.tag == edge_script[i].tag && seen.skipped == edge_script[i].skipped &&
                seen.window == edge_script[i].window, $sformatf(
            "event %0d tag %0d skipped %0d window %0d, expected tag %0d skipped %0d window %0d",
            i,
            seen.tag,
            seen.skipped,
            seen.window,
            edge_script[i].tag,
            edge_script[i].skipped,
            edge_script[i].window
            ));
      if (edge_script[i].bcid_known) begin
        check(seen.bcid == edge_script[i].bcid, $sformatf(
              "event %0d tag %0d BCID %0d, expected %0d",
              i,
              seen.tag,
              seen.bcid,
              edge_script[i].bcid
              ));
      end
    end
    info($sformatf("%0d events compared with the script", count));
  endtask

  // Wait for the strobe of a number
  task automatic wait_strobe_number(longint unsigned number);
    /* verilator no_inline_task */
    check(u_fast_cmd.strobes <= number, $sformatf("strobe %0d already passed", number));
    while (!(fc_strobe && u_fast_cmd.strobes == number)) @(posedge clk);
  endtask

  // Complete an APB write in the cycle of the next strobe, which carries a command
  // The setup phase starts 11 cycles after a sampled strobe, so the access
  // phase is sampled together with the following strobe.
  task automatic write_on_strobe(logic [2:0] cmd, logic [11:0] addr, logic [31:0] data);
    /* verilator no_inline_task */
    logic [31:0] unused;
    bit error;
    longint unsigned writes_before;
    while (u_fast_cmd.directed.size() > 0) u_fast_cmd.wait_strobes(1);
    u_fast_cmd.wait_strobes(1);
    void'(u_fast_cmd.push(cmd));
    writes_before = strobe_writes;
    repeat (CROSSING_CYCLES - 1) @(negedge clk);
    u_apb.transfer(1, addr, data, 4'hF, unused, error, 1);
    check(!error, $sformatf("write of %0d to 0x%03h refused", data, addr));
    check(strobe_writes == writes_before + 1 && strobe_write_cmd == cmd &&
              strobe_write_addr == addr, $sformatf(
          "write to 0x%03h did not complete in the cycle of the strobe", addr));
  endtask

  // Offer records of two crossings after the strobe just sampled
  // The crossing of open_age must be stored and the one just older must be
  // late. The model judges them first, so a wrong stimulus fails here and
  // not in the design checks.
  task automatic probe_close(int open_age, string what);
    /* verilator no_inline_task */
    rec_t rec[2];
    int value;
    longint crossing[2];
    longint unsigned older;
    longint unsigned late_before;
    int waited;
    @(negedge clk);
    late_before = scoreboard_h.model.late_total;
    for (int i = 0; i < 2; i++) begin
      crossing[i] = scoreboard_h.model.seq - longint'(open_age + i);
      check(scoreboard_h.model.crossing_bcid(crossing[i], value), $sformatf(
            "%s: crossing of age %0d not tracked", what, open_age + i));
      rec[i].addr = ADDR_W'(i * REGIONS_PER_PORT + int'(urange(0, REGIONS_PER_PORT - 1)));
      rec[i].hitmap = PIXELS'(urange(1, 255));
      rec[i].tot = draw_word();
      rec[i].stamp = BCID_W'(value);

      // Resolve without counting a cover point
      older = scoreboard_h.model.points.older_epoch;
      check(scoreboard_h.model.resolve(rec[i].stamp) == crossing[i], $sformatf(
            "%s: stamp %0d names another crossing than age %0d", what, rec[i].stamp, open_age + i));
      scoreboard_h.model.points.older_epoch = older;
      u_matrix.directed[i].push_back(rec[i]);
    end

    // Wait for both ports to take them
    waited = 0;
    while ((u_matrix.directed[0].size() > 0 || u_matrix.directed[1].size() > 0) && waited < 8) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    check(u_matrix.directed[0].size() == 0 && u_matrix.directed[1].size() == 0, $sformatf(
          "%s: probe records not taken within 8 cycles", what));
    check(scoreboard_h.model.late_total == late_before + 1 &&
              scoreboard_h.model.store.exists(crossing[0]) &&
              scoreboard_h.model.store[crossing[0]][$] == rec[0], $sformatf(
          "%s: the model does not store age %0d and drop age %0d", what, open_age, open_age + 1));
    info($sformatf("%s: records of ages %0d and %0d offered", what, open_age, open_age + 1));
  endtask

  // Note LATE_HITS and the model's tally
  task automatic late_mark();
    /* verilator no_inline_task */
    repeat (COUNTER_LAG + 4) @(negedge clk);
    apb_read(REG_LATE_HITS, late_read_base);
    late_model_base = scoreboard_h.model.tally.late_hits;
  endtask

  // Compare the late records counted since the mark with the model
  task automatic late_compare(string what);
    /* verilator no_inline_task */
    logic [31:0] value;
    longint expected;
    repeat (COUNTER_LAG + 4) @(negedge clk);
    apb_read(REG_LATE_HITS, value);
    expected = longint'(scoreboard_h.model.tally.late_hits - late_model_base);
    check(longint'(value) - longint'(late_read_base) == expected, $sformatf(
          "%s: LATE_HITS rose by %0d, the model counts %0d late records",
          what,
          longint'(value) - longint'(late_read_base),
          expected
          ));
    info($sformatf("%s: %0d late records", what, expected));
  endtask

  // Wait until every trigger has its event
  task automatic wait_events(int limit);
    /* verilator no_inline_task */
    int waited;
    @(negedge clk);
    waited = 0;
    while (scoreboard_h.model.pending.size() > 0 && waited < limit) begin
      u_fast_cmd.wait_strobes(1);
      waited++;
    end
    check(scoreboard_h.model.pending.size() == 0, $sformatf(
          "%0d events missing after %0d crossings", scoreboard_h.model.pending.size(), limit));
  endtask

  // Offer two records of the current crossing on two ports at once
  // Returns whether both were taken in one cycle.
  task automatic offer_pair(int first_port, output bit together);
    /* verilator no_inline_task */
    rec_t rec[2];
    longint taken[2];
    @(negedge clk);
    for (int i = 0; i < 2; i++) begin
      rec[i].addr = ADDR_W'((first_port + i) * REGIONS_PER_PORT +
                            int'(urange(0, REGIONS_PER_PORT - 1)));
      rec[i].hitmap = PIXELS'(urange(1, 255));
      rec[i].tot = draw_word();
      rec[i].stamp = u_fast_cmd.chip_bcid;
      u_matrix.directed[first_port+i].push_back(rec[i]);
      taken[i] = -1;
    end

    // Watch both handshakes
    for (int waited = 0; waited < 8 && (taken[0] < 0 || taken[1] < 0); waited++) begin
      @(posedge clk);
      for (int i = 0; i < 2; i++) begin
        if (taken[i] < 0 && cg_valid[first_port+i] && cg_ready[first_port+i] &&
            cg_record[first_port+i] == rec[i]) begin
          taken[i] = longint'(cycle);
        end
      end
    end
    check(taken[0] >= 0 && taken[1] >= 0, $sformatf(
          "records on ports %0d and %0d not taken within 8 cycles", first_port, first_port + 1));
    together = taken[0] >= 0 && taken[0] == taken[1];
  endtask

  // Two records of one crossing taken on two ports in one cycle
  task automatic test_meet_record_pair();
    /* verilator no_inline_task */
    localparam int ROUNDS = 16;
    longint unsigned sync_bcr;
    longint unsigned mark;
    bit together;
    int pairs;
    hits_mean = 0;
    drain = 0;
    scoreboard_h.keep_events = 1;
    start_up(20, 2);
    sync_bcr = u_fast_cmd.strobes;
    run_crossings(40);

    // One pair on each of 16 strobes, every port pair in turn
    // No other record is offered, so that both ports offer in the same cycle.
    info($sformatf("record pairs of one crossing on %0d strobes", ROUNDS));
    pairs = 0;
    u_fast_cmd.wait_strobes(1);
    mark = u_fast_cmd.strobes;
    for (int round = 0; round < ROUNDS; round++) begin
      wait_strobe_number(mark + longint'(round));
      offer_pair(2 * (round % (NUM_PORTS / 2)), together);
      if (together) pairs++;
    end
    check(pairs == ROUNDS, $sformatf("%0d of %0d pairs taken in one cycle", pairs, ROUNDS));
    info($sformatf("%0d pairs taken in one cycle", pairs));

    // Each trigger covers the crossings of two pairs
    for (int round = 0; round < ROUNDS / 2; round++) begin
      script_trig(mark, 21 + 2 * round, TAG_W'(round), 0, 2,
                  bcid_of(longint'(mark - sync_bcr) + 1 + 2 * round));
    end
    run_crossings(20);
    drain_events();
    compare_script();
    check_counters();
  endtask

  // LATENCY and WINDOW written in the cycle of a BCR strobe
  task automatic test_meet_config_bcr();
    /* verilator no_inline_task */
    longint unsigned first_bcr;
    longint unsigned second_bcr;
    longint unsigned third_bcr;
    longint unsigned fourth_bcr;
    longint unsigned mark;
    int met;
    hits_mean = 3;
    drain = 4;
    scoreboard_h.keep_events = 1;
    start_up(20, 2);
    run_crossings(60);

    // Keep the old LATENCY at the BCR of the write
    info("LATENCY 40 written in the cycle of a BCR strobe");
    write_on_strobe(FC_BCR, REG_LATENCY, 40);
    met = 1;
    first_bcr = u_fast_cmd.strobes;
    script_trig(first_bcr, 30, 5'd1, 0, 2, bcid_of(30 - 20));
    script_trig(first_bcr, 45, 5'd2, 0, 2, bcid_of(45 - 20));

    // Activate LATENCY 40 at the next BCR, which still closes at age 21
    info("plain BCR activating LATENCY 40");
    send_at(first_bcr, 50, FC_BCR);
    second_bcr = u_fast_cmd.strobes;
    script_trig(second_bcr, 1, 5'd3, 1, 2, bcid_of(longint'(second_bcr - first_bcr) + 1 - 40));
    script_trig(second_bcr, 20, 5'd4, 1, 2, bcid_of(longint'(second_bcr - first_bcr) + 20 - 40));
    script_trig(second_bcr, 21, 5'd5, 0, 2, bcid_of(longint'(second_bcr - first_bcr) + 21 - 40));
    script_trig(second_bcr, 22, 5'd6, 0, 2, bcid_of(longint'(second_bcr - first_bcr) + 22 - 40));

    // Load LATENCY 30 and keep WINDOW 2 at the BCR of a WINDOW write
    info("LATENCY 30 programmed, then WINDOW 4 written in the cycle of a BCR strobe");
    u_fast_cmd.wait_strobes(38);
    apb_write(REG_LATENCY, 30);
    write_on_strobe(FC_BCR, REG_WINDOW, 4);
    met++;
    third_bcr = u_fast_cmd.strobes;
    script_trig(third_bcr, 1, 5'd7, 0, 2, bcid_of(longint'(third_bcr - second_bcr) + 1 - 30));
    script_trig(third_bcr, 2, 5'd8, 0, 2, bcid_of(longint'(third_bcr - second_bcr) + 2 - 30));

    // Activate WINDOW 4 at the next BCR, which still closes at age 31
    info("plain BCR activating WINDOW 4");
    send_at(third_bcr, 40, FC_BCR);
    fourth_bcr = u_fast_cmd.strobes;
    script_trig(fourth_bcr, 2, 5'd9, 1, 4, bcid_of(longint'(fourth_bcr - third_bcr) + 2 - 30));
    script_trig(fourth_bcr, 3, 5'd10, 0, 4, bcid_of(longint'(fourth_bcr - third_bcr) + 3 - 30));

    // Load WINDOW 1 with a core reset after a WINDOW write at a BCR
    info("WINDOW 1 written in the cycle of a BCR strobe, then a core reset");
    u_fast_cmd.wait_strobes(38);
    write_on_strobe(FC_BCR, REG_WINDOW, 1);
    met++;
    mark = u_fast_cmd.strobes;
    script_trig(mark, 40, 5'd11, 0, 4, bcid_of(40 - 30));
    wait_events(200);
    core_reset_pulse(2, 1);
    mark = u_fast_cmd.strobes;
    script_trig(mark, 3, 5'd12, 1, 1);
    send_at(mark, 10, FC_BCR);
    mark = u_fast_cmd.strobes;
    script_trig(mark, 40, 5'd13, 0, 1, bcid_of(40 - 30));
    run_crossings(20);
    drain_events();
    compare_script();
    info($sformatf("%0d configuration writes met a BCR strobe", met));
    check_counters();
  endtask

  // A BCR among the old-schedule strobes of an earlier BCR
  task automatic test_meet_bcr_schedule();
    /* verilator no_inline_task */
    longint unsigned mark;
    hits_mean = 2;
    drain = 4;
    scoreboard_h.keep_events = 1;
    start_up(20, 4);
    run_crossings(150);

    // Growing close age with a shorter WINDOW
    // The first BCR keeps age 23 for three strobes, the second one for the
    // two that remain, then age 100 holds every open crossing.
    info("BCR to LATENCY 60 WINDOW 1, then BCR to LATENCY 100 on the next strobe");
    late_mark();
    apb_write(REG_LATENCY, 60);
    apb_write(REG_WINDOW, 1);
    u_fast_cmd.send(FC_BCR);
    mark = u_fast_cmd.strobes;
    apb_write(REG_LATENCY, 100);
    send_at(mark, 1, FC_BCR);
    script_trig(mark, 2, 5'd1, 1, 1);
    probe_close(22, "second strobe after the BCRs");
    wait_strobe_number(mark + 3);
    probe_close(23, "third strobe after the BCRs");
    script_trig(mark, 79, 5'd2, 1, 1);
    script_trig(mark, 80, 5'd3, 0, 1);
    wait_events(200);
    late_compare("LATENCY 20 to 60 to 100");

    // Shrinking close age
    // The second BCR moves the close age to 63, the smaller of the running
    // 103 and the 63 of the values it replaces, for three strobes.
    info("WINDOW 4 at LATENCY 100");
    apb_write(REG_WINDOW, 4);
    u_fast_cmd.send(FC_BCR);
    run_crossings(120);
    info("BCR to LATENCY 60, then BCR to LATENCY 20 on the next strobe");
    late_mark();
    apb_write(REG_LATENCY, 60);
    u_fast_cmd.send(FC_BCR);
    mark = u_fast_cmd.strobes;
    apb_write(REG_LATENCY, 20);
    send_at(mark, 1, FC_BCR);
    probe_close(62, "first strobe after the second BCR");
    script_trig(mark, 2, 5'd4, 0, 4);
    wait_strobe_number(mark + 3);
    probe_close(62, "third strobe after the second BCR");
    wait_strobe_number(mark + 4);
    probe_close(22, "fourth strobe after the second BCR");
    script_trig(mark, 5, 5'd5, 0, 4);
    wait_events(200);
    late_compare("LATENCY 100 to 60 to 20");

    // Growing close age with the old schedule kept for W_old - 1 strobes
    info("BCR to LATENCY 60, then BCR to LATENCY 100 on the next strobe");
    run_crossings(150);
    late_mark();
    apb_write(REG_LATENCY, 60);
    u_fast_cmd.send(FC_BCR);
    mark = u_fast_cmd.strobes;
    apb_write(REG_LATENCY, 100);
    send_at(mark, 1, FC_BCR);
    probe_close(22, "first strobe after the second BCR");
    script_trig(mark, 2, 5'd6, 1, 4);
    wait_strobe_number(mark + 3);
    probe_close(22, "third strobe after the second BCR");
    wait_strobe_number(mark + 4);
    probe_close(23, "fourth strobe after the second BCR");
    script_trig(mark, 83, 5'd7, 1, 4);
    script_trig(mark, 84, 5'd8, 0, 4);
    script_trig(mark, 85, 5'd9, 0, 4);
    wait_events(200);
    late_compare("LATENCY 20 to 60 to 100");

    run_crossings(50);
    drain_events();
    compare_script();
    info($sformatf("BCRs inside an old schedule: %0d", model_h.points.bcr_in_old_schedule));
    check(model_h.points.bcr_in_old_schedule == 3, $sformatf(
          "%0d BCRs met an old schedule, expected 3", model_h.points.bcr_in_old_schedule));
    check_counters();
  endtask

  // Nested BCRs that change LATENCY and WINDOW
  localparam int NESTED_LATENCY = 30;
  localparam int NESTED_WINDOW = 4;
  localparam int NESTED_CASES = 7;
  localparam int NESTED_TRIGGERS = 31;

  int nested_ages[$];
  longint unsigned nested_restore;
  int nested_tag;
  logic [31:0] nested_late_base;
  logic [31:0] nested_lost_base;
  longint unsigned nested_model_late;
  longint unsigned nested_model_lost;
  int nested_meets;
  int nested_meets_one;
  int nested_model_meets_one;

  // Fill the oldest open age of each strobe from the first of two BCRs on
  // The walk ends two strobes after the close edge has settled at the last
  // values. Returns whether the second BCR falls in the old schedule of the
  // first.
  function automatic bit nested_open_ages(int first_age, int first_window, int middle_age,
                                          int middle_window, int last_age, int gap,
                                          output int last);
    int first_end;
    int hold_age;
    int hold_end;
    int age;
    int closed;
    int settled;
    bit in_schedule;
    first_end = first_window - 2;
    in_schedule = gap <= first_end;

    // Pick the close age and the last strobe of the second hold
    if (in_schedule) begin
      hold_age = first_age < middle_age ? first_age : middle_age;
      hold_end = first_end - gap + 1 > middle_window - 1 ? first_end : gap + middle_window - 2;
    end else begin
      hold_age = middle_age;
      hold_end = gap + middle_window - 2;
    end

    // Step the close edge until it rests at the last close age
    nested_ages.delete();
    closed = -first_age;
    settled = -1;
    last = -1;
    for (int t = 0; last < 0; t++) begin
      if (t < gap) age = t <= first_end ? first_age : middle_age;
      else age = t <= hold_end ? hold_age : last_age;
      if (t - age + 1 > closed) closed = t - age + 1;
      nested_ages.push_back(t - closed);
      if (settled < 0 && t > hold_end && t > gap && t - closed == last_age - 1) settled = t;
      if (settled >= 0 && t == settled + 2) last = t;
    end
    return in_schedule;
  endfunction

  // Note LATE_HITS, LOST_HITS and the model's tally
  task automatic nested_mark();
    /* verilator no_inline_task */
    repeat (COUNTER_LAG + 4) @(negedge clk);
    apb_read(REG_LATE_HITS, nested_late_base);
    apb_read(REG_LOST_HITS, nested_lost_base);
    nested_model_late = scoreboard_h.model.tally.late_hits;
    nested_model_lost = scoreboard_h.model.tally.late_hits + scoreboard_h.model.tally.no_entry;
  endtask

  // Compare both counters with the model since the mark
  task automatic nested_compare(string what);
    /* verilator no_inline_task */
    logic [31:0] late;
    logic [31:0] lost;
    tally_t tally;
    longint late_expected;
    longint lost_expected;
    repeat (COUNTER_LAG + 4) @(negedge clk);
    apb_read(REG_LATE_HITS, late);
    apb_read(REG_LOST_HITS, lost);
    tally = scoreboard_h.model.tally;
    late_expected = longint'(tally.late_hits - nested_model_late);
    lost_expected = longint'(tally.late_hits + tally.no_entry - nested_model_lost);
    check(longint'(late) - longint'(nested_late_base) == late_expected, $sformatf(
          "%s: LATE_HITS rose by %0d, the model counts %0d late records",
          what,
          longint'(late) - longint'(nested_late_base),
          late_expected
          ));
    check(longint'(lost) - longint'(nested_lost_base) == lost_expected, $sformatf(
          "%s: LOST_HITS rose by %0d, the model counts %0d lost records",
          what,
          longint'(lost) - longint'(nested_lost_base),
          lost_expected
          ));
    info($sformatf("%s: %0d late and %0d lost records", what, late_expected, lost_expected));
  endtask

  // Offer one record of a crossing that must be closed
  task automatic probe_late(int age, string what);
    /* verilator no_inline_task */
    rec_t rec;
    int value;
    longint crossing;
    longint unsigned older;
    longint unsigned late_before;
    int stored_before;
    int waited;
    @(negedge clk);
    late_before = scoreboard_h.model.late_total;
    crossing = scoreboard_h.model.seq - longint'(age);
    stored_before = 0;
    if (scoreboard_h.model.store.exists(crossing)) begin
      stored_before = scoreboard_h.model.store[crossing].size();
    end
    check(scoreboard_h.model.crossing_bcid(crossing, value), $sformatf(
          "%s: crossing of age %0d not tracked", what, age));
    rec = '0;
    rec.addr = ADDR_W'(2 * REGIONS_PER_PORT + int'(urange(0, REGIONS_PER_PORT - 1)));
    rec.hitmap = PIXELS'(urange(1, 255));
    rec.tot = draw_word();
    rec.stamp = BCID_W'(value);

    // Resolve without counting a cover point
    older = scoreboard_h.model.points.older_epoch;
    check(scoreboard_h.model.resolve(rec.stamp) == crossing, $sformatf(
          "%s: stamp %0d names another crossing than age %0d", what, rec.stamp, age));
    scoreboard_h.model.points.older_epoch = older;
    u_matrix.directed[2].push_back(rec);

    // Wait for the port to take it
    waited = 0;
    while (u_matrix.directed[2].size() > 0 && waited < 8) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    check(u_matrix.directed[2].size() == 0, $sformatf(
          "%s: probe record not taken within 8 cycles", what));
    check(scoreboard_h.model.late_total == late_before + 1 &&
              (scoreboard_h.model.store.exists(crossing) ?
               scoreboard_h.model.store[crossing].size() : 0) == stored_before, $sformatf(
          "%s: the model does not drop age %0d", what, age));
    info($sformatf("%s: record of age %0d offered", what, age));
  endtask

  // Probe the close edge on a strobe of the walk and a crossing well past it
  task automatic nested_probe(int step, int far_age, string what);
    /* verilator no_inline_task */
    string where;
    where = $sformatf("%s, strobe %0d", what, step);
    probe_close(nested_ages[step], where);
    if (far_age > nested_ages[step] + 1) probe_late(far_age, where);
  endtask

  // Send a TRIG on a strobe of the walk and script its event
  // It is served when the oldest crossing of its window was still open after
  // the close of the previous strobe.
  task automatic nested_trig(longint unsigned first, int gap, int step, int latency, int window);
    /* verilator no_inline_task */
    longint unsigned crossing;
    longint unsigned bcr;
    bit skipped;
    skipped = latency + window - 1 > nested_ages[step-1] + 1;
    crossing = first + longint'(step) - longint'(latency);
    if (crossing >= first + longint'(gap)) bcr = first + longint'(gap);
    else if (crossing >= first) bcr = first;
    else bcr = nested_restore;
    script_trig(first, step, TAG_W'(nested_tag), skipped, window,
                bcid_of(longint'(crossing) - longint'(bcr)));
    nested_tag++;
  endtask

  // Walk one pair of BCRs from the steady values of the test
  task automatic nested_case(int middle_latency, int middle_window, int last_latency,
                             int last_window, int gap);
    /* verilator no_inline_task */
    string name;
    string place;
    longint unsigned previous;
    longint unsigned first;
    int first_age;
    int last;
    int triggers;
    bit in_schedule;
    bit running;
    name = $sformatf(
        "%0d %0d to %0d %0d to %0d %0d, gap %0d",
        NESTED_LATENCY,
        NESTED_WINDOW,
        middle_latency,
        middle_window,
        last_latency,
        last_window,
        gap
    );
    first_age = NESTED_LATENCY + NESTED_WINDOW - 1;
    in_schedule = nested_open_ages(first_age, NESTED_WINDOW, middle_latency + middle_window - 1,
                                   middle_window, last_latency + last_window - 1, gap, last);
    triggers = last - 1;
    check(triggers <= NESTED_TRIGGERS, $sformatf(
          "%s: walk of %0d triggers overfills the trigger queue", name, triggers));
    place = "outside";
    if (in_schedule) place = "inside";
    info($sformatf("%s: second BCR %s the old schedule, walk of %0d strobes", name, place, last));
    nested_mark();

    // Program the middle values and send the first BCR after a probe
    apb_write(REG_LATENCY, middle_latency);
    apb_write(REG_WINDOW, middle_window);
    u_fast_cmd.wait_strobes(1);
    probe_close(first_age - 1, $sformatf("%s, strobe before the first BCR", name));
    previous = u_fast_cmd.strobes;
    u_fast_cmd.send(FC_BCR);
    first = u_fast_cmd.strobes;
    check(first == previous + 1, $sformatf(
          "%s: first BCR not on the strobe after the probe", name));

    // Trigger on the strobe between the BCRs
    if (gap == 2) begin
      nested_probe(0, first_age - 1, name);
      nested_trig(first, gap, 1, middle_latency, middle_window);
    end

    // Program the last values and note the model's schedule before the BCR
    apb_write(REG_LATENCY, last_latency);
    apb_write(REG_WINDOW, last_window);
    running = scoreboard_h.model.old_left > 0;
    check(running == in_schedule, $sformatf(
          "%s: the model %s an old schedule at the second BCR",
          name,
          running ? "runs" : "runs no"
          ));
    if (in_schedule) nested_meets++;
    if (in_schedule && middle_window == 1) nested_meets_one++;
    if (running && scoreboard_h.model.act_window == 1) nested_model_meets_one++;
    send_at(first, gap, FC_BCR);

    // Probe and trigger on every strobe of the walk
    for (int step = gap; step <= last; step++) begin
      nested_probe(step, first_age - 1, name);
      if (step < last) nested_trig(first, gap, step + 1, last_latency, last_window);
    end
    wait_events(200);
    nested_compare(name);

    // Return to the steady values
    apb_write(REG_LATENCY, NESTED_LATENCY);
    apb_write(REG_WINDOW, NESTED_WINDOW);
    u_fast_cmd.send(FC_BCR);
    nested_restore = u_fast_cmd.strobes;
    run_crossings(60);
  endtask

  // Second BCR one or two strobes into the old schedule of the first
  task automatic test_meet_bcr_nested();
    /* verilator no_inline_task */
    int cases[NESTED_CASES][4] = '{
        '{22, 1, 29, 1},
        '{20, 2, 28, 1},
        '{18, 1, 30, 4},
        '{25, 3, 16, 1},
        '{22, 1, 22, 1},
        '{40, 4, 20, 2},
        '{16, 1, 40, 4}
    };
    int expected_one;
    hits_mean = 2;
    drain = 4;
    scoreboard_h.keep_events = 1;
    nested_tag = 0;
    nested_meets = 0;
    nested_meets_one = 0;
    nested_model_meets_one = 0;
    start_up(NESTED_LATENCY, NESTED_WINDOW);
    nested_restore = u_fast_cmd.strobes;
    run_crossings(100);

    // Walk every case with both gaps
    expected_one = 0;
    foreach (cases[i]) begin
      for (int gap = 1; gap <= 2; gap++) begin
        nested_case(cases[i][0], cases[i][1], cases[i][2], cases[i][3], gap);
        if (cases[i][1] == 1) expected_one++;
      end
    end

    // Require every second BCR inside a running old schedule
    run_crossings(20);
    drain_events();
    compare_script();
    info($sformatf(
         "BCRs inside an old schedule: %0d, %0d of them with WINDOW 1 before them (model %0d, %0d)",
         nested_meets,
         nested_meets_one,
         model_h.points.bcr_in_old_schedule,
         nested_model_meets_one
         ));
    check(nested_meets == 2 * NESTED_CASES &&
              model_h.points.bcr_in_old_schedule == 2 * NESTED_CASES, $sformatf(
          "%0d BCRs met an old schedule (model %0d), expected %0d",
          nested_meets,
          model_h.points.bcr_in_old_schedule,
          2 * NESTED_CASES
          ));
    check(nested_meets_one == expected_one && nested_model_meets_one == expected_one, $sformatf(
          "%0d BCRs met an old schedule after WINDOW 1 (model %0d), expected %0d",
          nested_meets_one,
          nested_model_meets_one,
          expected_one
          ));
    check_counters();
  endtask

  // READBACK written while the core is in reset
  task automatic test_meet_readback_reset();
    /* verilator no_inline_task */
    logic [31:0] unused;
    bit error;
    longint unsigned frames_before;
    logic [11:0] first_targets[4] = '{REG_LATENCY, REG_ID, REG_STATUS, REG_CAL_DELAY};
    logic [11:0] second_targets[4] = '{REG_ID, REG_LATENCY, REG_CAL_TAG, REG_MON_PERIOD};
    hits_mean = 4;
    drain = 8;
    start_up(20, 2);
    apb_write(REG_CAL_TAG, 17);
    u_fast_cmd.period = 10;
    run_crossings(100);
    check(scoreboard_h.model.readbacks.size() == 0, "readback frames queued before the reset");

    // Write in the second, a middle and the last cycle of the reset
    info("four READBACK writes during a core reset with the lane free");
    frames_before = scoreboard_h.readback_frames;
    u_fast_cmd.wait_strobes(1);
    @(negedge clk);
    rst_n = 0;
    u_apb.transfer(1, REG_READBACK, 32'(first_targets[0]), 4'hF, unused, error, 1);
    check(!error, "READBACK in the second cycle of the core reset refused");
    repeat (20) @(negedge clk);
    u_apb.write(REG_READBACK, 32'(first_targets[1]), error);
    check(!error, "READBACK in the core reset refused");
    u_apb.write(REG_READBACK, 32'(first_targets[2]), error);
    check(!error, "READBACK of STATUS in the core reset refused");

    // SYNCED is clear throughout the reset
    if (scoreboard_h.model.readbacks.size() > 0) begin
      scoreboard_h.model.readbacks[$].value = 0;
      scoreboard_h.model.readbacks[$].value_known = 1;
    end
    repeat (10) @(negedge clk);
    fork
      u_apb.transfer(1, REG_READBACK, 32'(first_targets[3]), 4'hF, unused, error, 1);
      begin
        repeat (2) @(negedge clk);
        rst_n = 1;
      end
    join
    check(!error, "READBACK in the last cycle of the core reset refused");
    check(scoreboard_h.readback_frames == frames_before,
          "readback frame sent during the core reset");

    // None of these frames can have been taken by the lane
    foreach (scoreboard_h.model.readbacks[i]) scoreboard_h.model.readbacks[i].may_lose = 0;
    check(scoreboard_h.model.readbacks.size() == 4, $sformatf(
          "model holds %0d frames, expected 4", scoreboard_h.model.readbacks.size()));
    void'(u_fast_cmd.push(FC_ECR));
    wait_readbacks(2000);
    check(scoreboard_h.readback_frames == frames_before + 4, $sformatf(
          "%0d readback frames after the reset, expected 4",
          scoreboard_h.readback_frames - frames_before
          ));
    u_fast_cmd.send(FC_BCR);
    run_crossings(100);

    // Frames queued behind a stalled lane, then more during the reset
    info("two READBACK writes behind a stalled lane, two more during a core reset");
    wait_readbacks(2000);
    frames_before = scoreboard_h.readback_frames;
    u_lane.force_stall = 1;
    repeat (20) @(negedge clk);
    for (int i = 0; i < 2; i++) begin
      u_apb.write(REG_READBACK, 32'(second_targets[i]), error);
      check(!error, $sformatf("READBACK %0d behind the stalled lane refused", i + 1));
    end
    u_fast_cmd.wait_strobes(1);
    @(negedge clk);
    rst_n = 0;
    repeat (12) @(negedge clk);
    for (int i = 2; i < 4; i++) begin
      u_apb.write(REG_READBACK, 32'(second_targets[i]), error);
      check(!error, $sformatf("READBACK %0d in the core reset refused", i + 1));
    end
    repeat (12) @(negedge clk);
    rst_n = 1;
    void'(u_fast_cmd.push(FC_ECR));
    u_fast_cmd.wait_strobes(2);
    u_lane.force_stall = 0;
    wait_readbacks(2000);
    check(scoreboard_h.readback_frames >= frames_before + 3, $sformatf(
          "%0d readback frames after the reset, expected 3 or 4",
          scoreboard_h.readback_frames - frames_before
          ));
    info($sformatf("%0d of 4 frames arrived", scoreboard_h.readback_frames - frames_before));

    // Events are exact after the resynchronization
    u_fast_cmd.send(FC_BCR);
    run_crossings(150);
    drain_events();
    check_counters();
  endtask

  // Calibration triggers whose window misses the CAL crossing or is closed
  task automatic test_cal_outside_window();
    /* verilator no_inline_task */
    int latency = 30;
    int window = 2;
    longint unsigned mark;
    logic [BCID_W-1:0] cal_bcid;
    bit error;
    hits_mean = 3;
    drain = 4;
    scoreboard_h.keep_events = 1;
    start_up(latency, window);
    run_crossings(latency + 10);

    // Smallest CAL_DELAY, alone and with a TRIG on the firing strobe
    info("CAL_DELAY 1");
    apb_write(REG_CAL_DELAY, 1);
    apb_write(REG_CAL_TAG, 5);
    u_fast_cmd.send(FC_CAL);
    mark = u_fast_cmd.strobes;
    cal_bcid = u_fast_cmd.chip_bcid;
    script_event(5'd5, 0, window, bcid_of(longint'(cal_bcid) + 1 - latency));
    wait_strobe_number(mark + 1);
    apb_write(REG_CAL_TAG, 6);
    u_fast_cmd.send(FC_CAL);
    mark = u_fast_cmd.strobes;
    cal_bcid = u_fast_cmd.chip_bcid;
    script_trig(mark, 1, 5'd20, 0, window, bcid_of(longint'(cal_bcid) + 1 - latency));
    script_event(5'd6, 0, window, bcid_of(longint'(cal_bcid) + 1 - latency));

    // Window just before and just after the CAL crossing
    info("CAL_DELAY LATENCY - 1 and LATENCY + WINDOW");
    apb_write(REG_CAL_DELAY, latency - 1);
    apb_write(REG_CAL_TAG, 7);
    u_fast_cmd.send(FC_CAL);
    mark = u_fast_cmd.strobes;
    cal_bcid = u_fast_cmd.chip_bcid;
    script_event(5'd7, 0, window, bcid_of(longint'(cal_bcid) - 1));
    wait_strobe_number(mark + latency - 1);
    apb_write(REG_CAL_DELAY, latency + window);
    apb_write(REG_CAL_TAG, 8);
    u_fast_cmd.send(FC_CAL);
    mark = u_fast_cmd.strobes;
    cal_bcid = u_fast_cmd.chip_bcid;
    script_event(5'd8, 0, window, bcid_of(longint'(cal_bcid) + window));
    wait_strobe_number(mark + latency + window);

    // Out-of-range CAL_DELAY keeps the programmed one
    info("CAL_DELAY 0 and 512 refused");
    u_apb.write(REG_CAL_DELAY, 0, error);
    check(error, "CAL_DELAY 0 accepted");
    u_apb.write(REG_CAL_DELAY, 512, error);
    check(error, "CAL_DELAY 512 accepted");
    read_expect(REG_CAL_DELAY, 0, latency + window);
    apb_write(REG_CAL_TAG, 9);
    u_fast_cmd.send(FC_CAL);
    mark = u_fast_cmd.strobes;
    cal_bcid = u_fast_cmd.chip_bcid;
    script_event(5'd9, 0, window, bcid_of(longint'(cal_bcid) + window));
    wait_strobe_number(mark + latency + window);

    // Largest CAL_DELAY, a CAL ignored on the way and a TRIG on the firing strobe
    info("CAL_DELAY 511");
    apb_write(REG_CAL_DELAY, 511);
    apb_write(REG_CAL_TAG, 10);
    u_fast_cmd.send(FC_CAL);
    mark = u_fast_cmd.strobes;
    cal_bcid = u_fast_cmd.chip_bcid;
    send_at(mark, 200, FC_CAL);
    script_trig(mark, 511, 5'd21, 0, window, bcid_of(longint'(cal_bcid) + 511 - latency));
    script_event(5'd10, 0, window, bcid_of(longint'(cal_bcid) + 511 - latency));

    // Window closed at the firing strobe by a BCR that raises LATENCY
    info("CAL_DELAY 20 with a BCR to LATENCY 60 before the firing strobe");
    apb_write(REG_CAL_DELAY, 20);
    apb_write(REG_CAL_TAG, 11);
    u_fast_cmd.send(FC_CAL);
    mark = u_fast_cmd.strobes;
    cal_bcid = u_fast_cmd.chip_bcid;
    apb_write(REG_LATENCY, 60);
    send_at(mark, 5, FC_BCR);
    script_trig(mark, 20, 5'd22, 1, window, bcid_of(longint'(cal_bcid) - 40));
    script_event(5'd11, 1, window, bcid_of(longint'(cal_bcid) - 40));
    apb_write(REG_LATENCY, latency);
    u_fast_cmd.wait_strobes(10);
    u_fast_cmd.send(FC_BCR);
    run_crossings(latency + 10);

    // Core reset drops an armed calibration trigger
    info("CAL_DELAY 50, core reset before the firing strobe");
    apb_write(REG_CAL_DELAY, 50);
    apb_write(REG_CAL_TAG, 12);
    wait_events(200);
    u_fast_cmd.send(FC_CAL);
    mark = u_fast_cmd.strobes;
    core_reset_pulse(2, 1);
    wait_strobe_number(mark + 60);

    // Unsynchronized at the firing strobe
    info("CAL_DELAY 5 before synchronization");
    apb_write(REG_CAL_DELAY, 5);
    apb_write(REG_CAL_TAG, 13);
    u_fast_cmd.send(FC_CAL);
    mark = u_fast_cmd.strobes;
    script_event(5'd13, 1, window);
    wait_strobe_number(mark + 5);

    // Armed before the synchronizing BCR, window before it
    info("CAL_DELAY 10 with the synchronizing BCR after the CAL");
    apb_write(REG_CAL_DELAY, 10);
    apb_write(REG_CAL_TAG, 14);
    u_fast_cmd.send(FC_CAL);
    mark = u_fast_cmd.strobes;
    send_at(mark, 3, FC_BCR);
    script_event(5'd14, 1, window, bcid_of(7 - latency));
    wait_strobe_number(mark + 10);

    // Back inside the window
    run_crossings(latency + 10);
    info("CAL_DELAY LATENCY after the resynchronization");
    apb_write(REG_CAL_DELAY, latency);
    apb_write(REG_CAL_TAG, 15);
    u_fast_cmd.send(FC_CAL);
    mark = u_fast_cmd.strobes;
    cal_bcid = u_fast_cmd.chip_bcid;
    script_event(5'd15, 0, window, bcid_of(longint'(cal_bcid)));
    wait_strobe_number(mark + latency);
    run_crossings(20);
    drain_events();
    compare_script();
    if (scoreboard_h.event_log.size() == edge_script.size()) begin
      check(scoreboard_h.event_log[$].hit_count >= u_matrix.cal_hits, $sformatf(
            "calibration event with its CAL crossing carries %0d hits",
            scoreboard_h.event_log[$].hit_count));
    end
    check_counters();
  endtask

  // Monitor frames that find the service queue full
  // The lane sends no service frame in PRBS mode, so the four frames queued
  // first stay and every later one finds the queue full.
  task automatic test_monitor_queue_full();
    /* verilator no_inline_task */
    localparam int PERIOD = 32;
    localparam int HELD_PERIODS = 17;
    longint unsigned on_cycle;
    longint unsigned blocks_on;
    longint unsigned slot;
    int index;
    int first_free;
    int waited;
    bit error;
    hits_mean = 3;
    drain = 4;
    start_up(20, 1);
    run_crossings(40);

    info("PRBS mode, then monitoring with MON_PERIOD 32");
    apb_write(REG_MON_PERIOD, PERIOD);
    u_lane.prbs_allowed = 1;
    apb_write(REG_LANE_CTRL, 1);
    wait_prbs_status(1);
    scoreboard_h.monitor_allowed = 1;
    apb_write(REG_LANE_CTRL, 3);
    on_cycle  = cycle;
    blocks_on = u_lane.blocks;

    // Hold the queue for 17 and a quarter periods
    while (u_lane.blocks < blocks_on + HELD_PERIODS * PERIOD + PERIOD / 4) @(posedge clk);
    check(scoreboard_h.monitor_log.size() == 0, "monitor frame sent in PRBS mode");
    u_apb.write(REG_READBACK, 32'(REG_ID), error);
    check(error, "READBACK accepted while monitor frames fill the queue");
    info($sformatf("%0d blocks in PRBS mode with monitoring on", u_lane.blocks - blocks_on));
    apb_write(REG_LANE_CTRL, 2);
    wait_prbs_status(0);

    // Wait for the held frames and three more
    waited = 0;
    while (scoreboard_h.monitor_log.size() < 7 && waited < 200) begin
      u_fast_cmd.wait_strobes(1);
      waited++;
    end
    check(scoreboard_h.monitor_log.size() >= 7, $sformatf(
          "%0d monitor frames after PRBS mode", scoreboard_h.monitor_log.size()));

    // Four held frames in counter order
    for (int i = 0; i < 4 && i < scoreboard_h.monitor_log.size(); i++) begin
      check(scoreboard_h.monitor_log[i].addr == 16'(REG_LOST_HITS) + 16'(4 * i), $sformatf(
            "held monitor frame %0d of 0x%03h, expected 0x%03h",
            i,
            scoreboard_h.monitor_log[i].addr,
            REG_LOST_HITS + 12'(4 * i)
            ));
    end

    // The first frame after them names the counter of its own period
    // Its period is known to within two from the blocks taken since monitoring
    // started, and a frame that was held back instead would name EVENTS.
    if (scoreboard_h.monitor_log.size() > 4) begin
      first_free = 4;
      slot = (scoreboard_h.monitor_log[first_free].cycle - on_cycle) / BLOCK_CYCLES / PERIOD;
      index = (int'(scoreboard_h.monitor_log[first_free].addr) - int'(REG_LOST_HITS)) / 4;
      info($sformatf(
           "first frame after PRBS mode: 0x%03h, %0d periods after monitoring started",
           scoreboard_h.monitor_log[first_free].addr,
           slot
           ));
      check((slot - 2) % 10 != 4 && (slot - 1) % 10 != 4 && slot % 10 != 4, $sformatf(
            "period count %0d cannot tell a skipped frame from a held one", slot));
      check(index == int'((slot - 2) % 10) || index == int'((slot - 1) % 10) ||
                index == int'(slot % 10), $sformatf(
            "first monitor frame after PRBS mode names counter %0d, expected %0d to %0d",
            index,
            (slot - 2) % 10,
            slot % 10
            ));
      for (int i = first_free + 1; i < scoreboard_h.monitor_log.size(); i++) begin
        check(scoreboard_h.monitor_log[i].addr == (scoreboard_h.monitor_log[i-1].addr ==
                                                       16'(REG_SCRUBBED) ? 16'(REG_LOST_HITS) :
                                                       scoreboard_h.monitor_log[i-1].addr + 16'd4),
              $sformatf(
              "monitor frame %0d of 0x%03h after 0x%03h",
              i,
              scoreboard_h.monitor_log[i].addr,
              scoreboard_h.monitor_log[i-1].addr
              ));
      end
    end

    // Queue free again
    u_apb.write(REG_READBACK, 32'(REG_ID), error);
    check(!error, "READBACK refused after the held frames left");
    apb_write(REG_LANE_CTRL, 0);
    u_lane.prbs_allowed = 0;
    u_fast_cmd.period = 8;
    run_crossings(100);
    drain_events();
    check_counters();
  endtask

  localparam longint COUNTER_MAX = 64'hFFFF_FFFF;

  // Counter indices in address order
  localparam int LOST_HITS_INDEX = 0;
  localparam int LATE_HITS_INDEX = 1;
  localparam int TRIG_LOST_INDEX = 2;
  localparam int SKIPPED_INDEX = 3;
  localparam int EVENTS_INDEX = 4;
  localparam int CORRECTED_INDEX = 5;
  localparam int UNCORRECTABLE_INDEX = 6;
  localparam int LEAKED_INDEX = 7;
  localparam int TRUNCATED_INDEX = 8;
  localparam int SCRUBBED_INDEX = 9;

  // Spare counters for an unset counter path
  logic [31:0] counter_placeholder[10];

  // Write a counter between clock edges and check it reads back
  task automatic preload_counter(int index, logic [31:0] value);
    /* verilator no_inline_task */
    logic [31:0] reading;
    @(negedge clk);
`ifdef TGR_COUNTER_PATH_PLACEHOLDER
    check(0, "counter path not set, the counter cannot be preloaded");
`endif
    `TGR_COUNTER(index) = value;
    apb_read(REG_LOST_HITS + 12'(4 * index), reading);
    check(reading == value, $sformatf(
          "counter 0x%03h reads 0x%08h after the preload, expected 0x%08h",
          REG_LOST_HITS + 12'(4 * index),
          reading,
          value
          ));
  endtask

  // Compare one counter with its saturated expectation
  task automatic expect_saturated(int index, longint low, longint high);
    /* verilator no_inline_task */
    logic [31:0] reading;
    longint clipped_low;
    longint clipped_high;
    apb_read(REG_LOST_HITS + 12'(4 * index), reading);
    clipped_low  = low > COUNTER_MAX ? COUNTER_MAX : low;
    clipped_high = high > COUNTER_MAX ? COUNTER_MAX : high;
    info($sformatf("counter 0x%03h reads 0x%08h", REG_LOST_HITS + 12'(4 * index), reading));
    check(longint'(reading) >= clipped_low && longint'(reading) <= clipped_high, $sformatf(
          "counter 0x%03h reads 0x%08h, expected 0x%08h to 0x%08h",
          REG_LOST_HITS + 12'(4 * index),
          reading,
          clipped_low,
          clipped_high
          ));
  endtask

  // Counters driven past 2^32 - 1 from preloaded values
  // Left inline because it calls latency_upset
  task automatic test_counter_saturate();
    localparam int RECORDS = 40;
    longint unsigned mark;
    longint tail_lost;
    longint late_added;
    int pointer;
    logic [31:0] value;
    tb_lane_event seen;
    bit error;
    hits_mean = 4;
    drain = 40;
    allow_capacity_skip = 1;
    start_up(20, 1);
    u_fast_cmd.period = 6;
    run_crossings(60);
    drain_events();

    // Preload at a quiet time so that no increment races the write
    info("preloading LOST_HITS, LATE_HITS, TRIG_LOST, SKIPPED, EVENTS and SCRUBBED");
    preload_counter(LOST_HITS_INDEX, 32'hFFFF_FF00);
    preload_counter(LATE_HITS_INDEX, 32'hFFFF_FF00);
    preload_counter(TRIG_LOST_INDEX, 32'hFFFF_FFFF);
    preload_counter(SKIPPED_INDEX, 32'hFFFF_FFFE);
    preload_counter(EVENTS_INDEX, 32'hFFFF_FFF0);
    preload_counter(SCRUBBED_INDEX, 32'hFFFF_FFFE);
    scoreboard_h.model.tally.late_hits = 64'hFFFF_FF00;
    scoreboard_h.model.tally.trig_lost = 64'hFFFF_FFFF;
    scoreboard_h.model.tally.skipped = 64'hFFFF_FFFE;
    scoreboard_h.model.tally.events = 64'hFFFF_FFF0;

    // Late records, skipped, lost and served triggers, two upsets
    info("late records and triggers past the limit");
    u_matrix.enable = 1;
    u_fast_cmd.period = 6;
    run_crossings(200);
    u_fast_cmd.period = 0;
    u_lane.force_stall = 1;
    u_fast_cmd.burst_left = 70;
    run_crossings(100);
    u_lane.force_stall = 0;

    // Let a later header carry the count of the triggers lost last
    u_fast_cmd.period = 6;
    run_crossings(40);
`ifdef TGR_LATENCY_PATH_PLACEHOLDER
    check(0, "LATENCY copy path not set, the upset cannot be injected");
`endif
    @(negedge clk);
    latency_upset();
    repeat (10) @(negedge clk);
    latency_upset();
    drain_events();

    // Compare with the saturated tallies
    tail_lost = 0;
    foreach (scoreboard_h.model.pending[i]) begin
      if (scoreboard_h.model.pending[i].may_lose) tail_lost++;
    end
    late_added = longint'(scoreboard_h.model.tally.late_hits) - 64'hFFFF_FF00;
    info($sformatf(
         "model: %0d late records, %0d skipped, %0d lost, %0d events since the preload",
         late_added,
         longint'(scoreboard_h.model.tally.skipped) - 64'hFFFF_FFFE,
         longint'(scoreboard_h.model.tally.trig_lost) - 64'hFFFF_FFFF,
         longint'(scoreboard_h.model.tally.events) - 64'hFFFF_FFF0
         ));
    check(late_added > 256, $sformatf("%0d late records do not reach the limit", late_added));
    check(longint'(scoreboard_h.model.tally.events) - 64'hFFFF_FFF0 > 16,
          "too few events to reach the limit");
    check(longint'(scoreboard_h.model.tally.trig_lost) + tail_lost > 64'hFFFF_FFFF,
          "no trigger lost after the preload");
    check(scoreboard_h.model.tally.skipped >= 64'hFFFF_FFFE + 2,
          "too few skips to reach the limit");
    expect_saturated(LOST_HITS_INDEX, scoreboard_h.model.tally.late_hits,
                     scoreboard_h.model.tally.late_hits);
    expect_saturated(LATE_HITS_INDEX, scoreboard_h.model.tally.late_hits,
                     scoreboard_h.model.tally.late_hits);
    expect_saturated(TRIG_LOST_INDEX, scoreboard_h.model.tally.trig_lost,
                     scoreboard_h.model.tally.trig_lost + tail_lost);
    expect_saturated(SKIPPED_INDEX, scoreboard_h.model.tally.skipped,
                     scoreboard_h.model.tally.skipped);
    expect_saturated(EVENTS_INDEX, scoreboard_h.model.tally.events,
                     scoreboard_h.model.tally.events);
    expect_saturated(SCRUBBED_INDEX, 64'hFFFF_FFFE + 2, 64'hFFFF_FFFE + 2);

    // A readback frame carries the saturated value
    u_apb.write(REG_READBACK, 32'(REG_LATE_HITS), error);
    check(!error, "READBACK of LATE_HITS refused");
    if (!error && scoreboard_h.model.readbacks.size() > 0) begin
      scoreboard_h.model.readbacks[$].value = 32'hFFFF_FFFF;
      scoreboard_h.model.readbacks[$].value_known = 1;
    end
    wait_readbacks(400);

    // Clear from the limit
    info("COUNTER_CLEAR at the limit");
    apb_write(REG_COUNTER_CLEAR, 1);
    foreach (COUNTER_REGS[i]) read_expect(COUNTER_REGS[i], 0, 0);
    u_matrix.enable = 1;
    u_fast_cmd.period = 6;
    run_crossings(100);
    drain_events();
    check_counters();

    // Link error counters past the limit
    // The stimulus of link_error_data: each walk ends at entry 1, so
    // UNCORRECTABLE adds 4, LEAKED 32 and TRUNCATED 1. One bit flipped in
    // word 0 of groups 0 and 1 adds at least 2 to CORRECTED.
    info("link error counters");
    allow_capacity_skip = 0;
    allow_truncation = 1;
    allow_entry_loss = 1;
    allow_corrected = 1;
    hits_mean = 0;
    drain = 0;
    scoreboard_h.keep_events = 1;
    start_up(40, 1);
    run_crossings(4);
    @(negedge clk);
    u_matrix.extra_hits = RECORDS;
    u_matrix.extra_crossings = 1;
    u_fast_cmd.wait_strobes(1);
    mark = u_fast_cmd.strobes;
    run_crossings(5);
`ifdef TGR_LINK_PATH_PLACEHOLDER
    check(0, "link word path not set, the fault cannot be injected");
`endif
    for (int group = 0; group < NUM_GROUPS; group++) begin
      pointer = link_pointer(read_link_word(group, 1));
      check(pointer == 2, $sformatf(
            "group %0d sublist word 1 points at %0d before the fault, expected 2", group, pointer));
      flip_link_word(group, 1, POINTER_BITS);
    end
    note_broken_words(NUM_GROUPS);
    flip_link_word(0, 0, LINK_W'(1 << 5));
    flip_link_word(1, 0, LINK_W'(1 << 5));
    preload_counter(CORRECTED_INDEX, 32'hFFFF_FFFE);
    preload_counter(UNCORRECTABLE_INDEX, 32'hFFFF_FFFE);
    preload_counter(LEAKED_INDEX, 32'hFFFF_FFF0);
    preload_counter(TRUNCATED_INDEX, 32'hFFFF_FFFF);
    scoreboard_h.model.tally.truncated = 64'hFFFF_FFFF;
    send_at(mark, 40, FC_TRIG, 5'd4);
    run_crossings(20);
    check(scoreboard_h.event_log.size() == 1, $sformatf(
          "%0d events after one trigger", scoreboard_h.event_log.size()));
    if (scoreboard_h.event_log.size() > 0) begin
      seen = scoreboard_h.event_log[0];
      check(seen.truncated && seen.corrected && seen.hit_count == 2 * NUM_GROUPS, $sformatf(
            "event truncated %0d corrected %0d with %0d hits, expected truncated, corrected, %0d",
            seen.truncated,
            seen.corrected,
            seen.hit_count,
            2 * NUM_GROUPS
            ));
    end
    expect_saturated(CORRECTED_INDEX, 64'hFFFF_FFFE + 2, 64'hFFFF_FFFE + 4);
    expect_saturated(UNCORRECTABLE_INDEX, 64'hFFFF_FFFE + NUM_GROUPS,
                     64'hFFFF_FFFE + NUM_GROUPS);
    expect_saturated(LEAKED_INDEX, 64'hFFFF_FFF0 + RECORDS - 2 * NUM_GROUPS,
                     64'hFFFF_FFF0 + RECORDS - 2 * NUM_GROUPS);
    expect_saturated(TRUNCATED_INDEX, scoreboard_h.model.tally.truncated,
                     scoreboard_h.model.tally.truncated);

    // Clear from the limit and run on
    // The corrected words are not rewritten, so the free-list prefetch can
    // count them again at any time after the walk.
    apb_write(REG_COUNTER_CLEAR, 1);
    foreach (COUNTER_REGS[i]) begin
      if (i == CORRECTED_INDEX) begin
        apb_read(COUNTER_REGS[i], value);
        check(value <= 2, $sformatf("CORRECTED reads %0d after the clear, expected 0 to 2", value));
      end else begin
        read_expect(COUNTER_REGS[i], 0, 0);
      end
    end
    scoreboard_h.keep_events = 0;
    hits_mean = 4;
    u_fast_cmd.period = 10;
    run_crossings(100);
    drain_events();
    check_counters();
  endtask
