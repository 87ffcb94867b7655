// Core resets at arbitrary cycles

  localparam int RESET_HISTORY = 4096;
  localparam int EDGE_REACH = 4;

  // Records taken and late records of the model, per cycle
  longint unsigned reset_taken_cycle = 0;
  int reset_taken_count = 0;
  longint unsigned reset_late_history[RESET_HISTORY];
  int reset_taken_history[RESET_HISTORY];
  bit reset_rst_history[RESET_HISTORY];
  bit reset_strobe_history[RESET_HISTORY];
  logic [NUM_PORTS-1:0] reset_offered_history[RESET_HISTORY];

  // Cycle of the latest completed APB access, and the accesses next to a reset
  longint unsigned reset_apb_cycle = 0;
  logic [31:0] reset_access_value;
  bit reset_access_error;
  bit reset_access_done = 0;
  logic [31:0] reset_read_value;
  bit reset_read_error;

  // Record watched by the directed sweep
  rec_t sweep_record;
  int sweep_port = 0;
  longint unsigned sweep_taken_cycle = 0;
  bit sweep_taken = 0;

  // Cycle of the first strobe seen, the others follow every 12 cycles
  longint unsigned reset_strobe_base = 0;

  // Edges of the core resets and what the checks found
  int reset_rounds_done = 0;
  int reset_exact_checks = 0;
  int reset_near_strobe = 0;
  int reset_every_port = 0;
  int reset_mismatches = 0;

  // LATE_HITS less the model's count at the last exact check
  // Each round is then judged on its own, after a mismatch too.
  longint reset_offset = 0;

  always @(posedge clk) begin
    reset_taken_cycle = cycle;
    reset_taken_count = rst_n ? $countones(cg_valid & cg_ready) : 0;
    reset_rst_history[cycle%RESET_HISTORY] = rst_n;
    reset_strobe_history[cycle%RESET_HISTORY] = fc_strobe;
    reset_offered_history[cycle%RESET_HISTORY] = cg_valid;
    if (psel && penable && pready) reset_apb_cycle = cycle;
    if (rst_n && cg_valid[sweep_port] && cg_ready[sweep_port] &&
        cg_record[sweep_port] == sweep_record) begin
      sweep_taken_cycle = cycle;
      sweep_taken = 1;
    end
  end

  // Note the model's count after it has taken the records of the cycle
  always @(negedge clk) begin
    if (scoreboard_h != null) begin
      reset_late_history[reset_taken_cycle%RESET_HISTORY] = scoreboard_h.model.tally.late_hits;
      reset_taken_history[reset_taken_cycle%RESET_HISTORY] = reset_taken_count;
    end
  end

  // Model count after the records of a cycle
  function automatic longint model_late_after(longint unsigned at);
    return longint'(reset_late_history[at%RESET_HISTORY]);
  endfunction

  // Count late records taken in the last cycle before a core reset
  longint reset_late_before = 0;

  always @(posedge clk) begin
    if (!rst_n && cycle >= 2 && reset_rst_history[(cycle-1)%RESET_HISTORY]) begin
      reset_late_before += model_late_after(cycle - 1) - model_late_after(cycle - 2);
    end
  end

  // One of two texts
  function automatic string pick_text(bit first, string first_text, string second_text);
    return first ? first_text : second_text;
  endfunction

  // Signed offset as text
  function automatic string signed_text(int value);
    return value >= 0 ? $sformatf("+%0d", value) : $sformatf("%0d", value);
  endfunction

  // Offset of a cycle from the nearest strobe
  function automatic int strobe_offset(longint unsigned at);
    int phase;
    phase = int'((at - reset_strobe_base) % CROSSING_CYCLES);
    return phase > CROSSING_CYCLES / 2 ? phase - CROSSING_CYCLES : phase;
  endfunction

  // Cycle of the first strobe at or after a cycle
  function automatic longint unsigned strobe_from(longint unsigned at);
    longint unsigned phase;
    phase = (at - reset_strobe_base) % CROSSING_CYCLES;
    return phase == 0 ? at : at + CROSSING_CYCLES - phase;
  endfunction

  // Return just after the rising edge of the cycle before a target cycle
  // A value driven at the next falling edge is sampled in the target cycle.
  task automatic reach(longint unsigned target);
    /* verilator no_inline_task */
    check(cycle + 2 <= target, $sformatf("cycle %0d too close to reach", target));
    do @(posedge clk); while (cycle + 1 < target);
  endtask

  // Print the records taken and judged late around an edge
  task automatic print_edge(string what, longint unsigned edge_cycle);
    /* verilator no_inline_task */
    longint unsigned at;
    string line;
    line = "";
    for (int offset = -EDGE_REACH; offset <= EDGE_REACH; offset++) begin
      at = edge_cycle + longint'(offset);
      line = {line, $sformatf(" %s:%0d/%0d%s%s", signed_text(offset), reset_taken_history[at%RESET_HISTORY],
                              model_late_after(at) - model_late_after(at - 1),
                              pick_text(reset_rst_history[at%RESET_HISTORY], "", "R"),
                              pick_text(reset_strobe_history[at%RESET_HISTORY], "S", ""))};
    end
    info($sformatf("%s at strobe%s, taken/late per cycle:%s", what,
                   signed_text(strobe_offset(edge_cycle)),
                   line));
  endtask

  // Wait until the model has judged no record late for COUNTER_LAG + 4 cycles
  task automatic wait_late_quiet(int limit);
    /* verilator no_inline_task */
    longint unsigned last;
    int still;
    int waited;
    last = scoreboard_h.model.tally.late_hits;
    still = 0;
    waited = 0;
    while (still < COUNTER_LAG + 4 && waited < limit) begin
      @(negedge clk);
      waited++;
      if (scoreboard_h.model.tally.late_hits != last) begin
        last  = scoreboard_h.model.tally.late_hits;
        still = 0;
      end else begin
        still++;
      end
    end
    check(still >= COUNTER_LAG + 4, $sformatf(
          "late records still arriving after %0d cycles", waited));
  endtask

  // Read LATE_HITS and LOST_HITS with no late record in flight and compare exactly
  // A late record taken during the reads makes the pair inexact, so read again.
  task automatic compare_late_exact(string what);
    /* verilator no_inline_task */
    logic [31:0] late_hits;
    logic [31:0] lost_hits;
    longint unsigned expected;
    for (int attempt = 0; attempt < 8; attempt++) begin
      wait_late_quiet(20000);
      expected = scoreboard_h.model.tally.late_hits;
      apb_read(REG_LATE_HITS, late_hits);
      apb_read(REG_LOST_HITS, lost_hits);
      if (scoreboard_h.model.tally.late_hits == expected) break;
    end
    reset_exact_checks++;
    check(longint'(late_hits) == longint'(expected) + reset_offset && lost_hits == late_hits,
          $sformatf(
          "%s: LATE_HITS %0d LOST_HITS %0d, the model counts %0d late records, %0d expected",
          what,
          late_hits,
          lost_hits,
          expected,
          longint'(expected) + reset_offset
          ));
    if (longint'(late_hits) != longint'(expected) + reset_offset) begin
      reset_mismatches++;
      reset_offset = longint'(late_hits) - longint'(expected);
    end
  endtask

  // Queue four records on every port, stamped open or stale at random
  task automatic offer_every_port(int latency, int window);
    /* verilator no_inline_task */
    logic [BCID_W-1:0] stamp;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < 4; i++) begin
        if (urange(0, 3) == 0) stamp = u_fast_cmd.chip_bcid - BCID_W'(latency + window + 4);
        else stamp = u_fast_cmd.chip_bcid - BCID_W'(urange(0, 2));
        u_matrix.directed[p].push_back(port_record(p, stamp));
      end
    end
  endtask

  // Draw an edge cycle, often the strobe cycle or a cycle next to it
  function automatic longint unsigned pick_edge(longint unsigned earliest);
    longint unsigned strobe;
    strobe = strobe_from(earliest + EDGE_REACH + 1);
    case (urange(0, 3))
      0: return strobe + longint'(urange(0, 2)) - 1;
      1: return strobe + longint'(urange(0, 2 * EDGE_REACH)) - EDGE_REACH;
      default: return earliest + longint'(urange(0, CROSSING_CYCLES - 1));
    endcase
  endfunction

  // Pick a write that the model can predict
  function automatic void pick_write(output logic [11:0] addr, output logic [31:0] data);
    case (urange(0, 3))
      0: begin
        addr = REG_LATENCY;
        data = urange(24, 60);
      end
      1: begin
        addr = REG_WINDOW;
        data = urange(1, WIN_MAX);
      end
      2: begin
        addr = REG_CAL_TAG;
        data = urange(0, 31);
      end
      default: begin
        addr = REG_READBACK;
        data = 32'(COUNTER_REGS[urange(0, 3)]);
      end
    endcase
  endfunction

  // One core reset with both edges at drawn cycles in mid-traffic
  task automatic random_reset_round(int round);
    /* verilator no_inline_task */
    longint unsigned assert_cycle;
    longint unsigned release_cycle;
    longint unsigned read_cycle;
    logic [11:0] read_addr;
    logic [11:0] write_addr;
    logic [31:0] write_data;
    logic [31:0] value;
    bit error;
    bit write_first;
    bit early_bcr;
    longint before_reset;
    longint lower;
    string what;
    string bcr_text;

    // Draw the edges
    assert_cycle = pick_edge(cycle + 8);
    case (urange(0, 3))
      0: release_cycle = assert_cycle + longint'(urange(1, 6));
      1: release_cycle = assert_cycle + longint'(urange(COUNTER_LAG + 12, 90));
      default: release_cycle = pick_edge(assert_cycle + longint'(urange(1, 60)));
    endcase
    if (release_cycle <= assert_cycle) release_cycle = assert_cycle + 1;
    read_cycle = release_cycle > assert_cycle + COUNTER_LAG + 10 ? assert_cycle + COUNTER_LAG + 4 : 0;
    if (strobe_offset(assert_cycle) >= -1 && strobe_offset(assert_cycle) <= 1 &&
        strobe_offset(release_cycle) >= -1 && strobe_offset(release_cycle) <= 1) begin
      reset_near_strobe++;
    end
    read_addr = COUNTER_REGS[urange(0, 3)];
    pick_write(write_addr, write_data);
    write_first = urange(0, 1);
    early_bcr = urange(0, 2) == 0;
    reset_access_done = 0;

    // Walk the cycles from just before the assertion to the release
    // Records wait on every port across both edges, and the first access
    // of the APB pair has its access phase in the first cycle after the reset.
    reach(assert_cycle - 2);
    for (longint unsigned t = assert_cycle - 2; t <= release_cycle; t++) begin
      if (t == assert_cycle - 2 || (t == release_cycle - 2 && t > assert_cycle)) begin
        offer_every_port(scoreboard_h.model.act_latency, scoreboard_h.model.act_window);
      end
      if (t == release_cycle && early_bcr && u_fast_cmd.directed.size() == 0) begin
        void'(u_fast_cmd.push(FC_BCR));
      end else if (t == release_cycle) begin
        early_bcr = 0;
      end
      @(negedge clk);
      if (t == assert_cycle) begin
        rst_n = 0;
        before_reset = longint'(scoreboard_h.model.tally.late_hits) + reset_offset;
      end
      if (t == read_cycle) begin
        fork
          begin
            u_apb.transfer(0, REG_LATE_HITS, 0, 4'h0, reset_read_value, reset_read_error, 1);
            reset_exact_checks++;
            check(longint'(reset_read_value) == before_reset, $sformatf(
                  "reset %0d asserted at strobe%s: LATE_HITS %0d during the reset, expected %0d, %0d of them taken in the cycle before the reset",
                  round,
                  signed_text(strobe_offset(assert_cycle)),
                  reset_read_value,
                  before_reset,
                  model_late_after(assert_cycle - 1) - model_late_after(assert_cycle - 2)
                  ));
          end
        join_none
      end
      if (t == release_cycle - 1) begin
        fork
          begin
            if (write_first) begin
              u_apb.transfer(1, write_addr, write_data, 4'hF, reset_access_value,
                             reset_access_error, 1);
            end else begin
              u_apb.transfer(0, read_addr, 0, 4'h0, reset_access_value, reset_access_error, 1);
            end
            reset_access_done = 1;
          end
        join_none
      end
      if (t == release_cycle) rst_n = 1;
      @(posedge clk);
    end

    // Check the access in the first cycle after the reset
    while (!reset_access_done) @(negedge clk);
    check(reset_apb_cycle == release_cycle, $sformatf(
          "reset %0d: APB access completed in cycle %0d, the reset ended in cycle %0d",
          round,
          reset_apb_cycle,
          release_cycle
          ));
    if (!write_first) begin
      check(!reset_access_error, $sformatf(
            "read of 0x%03h in the first cycle after the reset refused", read_addr));
      if (read_addr == REG_LATE_HITS || read_addr == REG_LOST_HITS) begin
        lower = model_late_after(release_cycle - COUNTER_LAG - 1) + reset_offset;
        if (lower > before_reset) lower = before_reset;
        check(longint'(reset_access_value) <= before_reset &&
                  longint'(reset_access_value) >= lower, $sformatf(
              "reset %0d: %s %0d in the first cycle after a reset of %0d cycles, expected %0d to %0d",
              round,
              pick_text(read_addr == REG_LATE_HITS, "LATE_HITS", "LOST_HITS"),
              reset_access_value,
              release_cycle - assert_cycle,
              lower,
              before_reset
              ));
      end
      apb_write(write_addr, write_data);
    end else begin
      apb_read(read_addr, value);
    end
    if (write_addr == REG_LATENCY || write_addr == REG_WINDOW) begin
      info($sformatf("reset %0d: %s %0d written after the release", round,
                     pick_text(write_addr == REG_LATENCY, "LATENCY", "WINDOW"), write_data));
    end

    // Synchronize after a while, then wait for the stale records to pass
    if (!early_bcr) begin
      u_fast_cmd.wait_strobes(urange(0, 12));
      u_fast_cmd.send(FC_BCR);
    end
    bcr_text = pick_text(early_bcr, ", BCR on the first strobe", "");
    what = $sformatf(
        "reset %0d asserted at strobe%s, released at strobe%s after %0d cycles%s, %0d late records in the cycle before it",
        round,
        signed_text(strobe_offset(assert_cycle)),
        signed_text(strobe_offset(release_cycle)),
        release_cycle - assert_cycle,
        bcr_text,
        model_late_after(assert_cycle - 1) - model_late_after(assert_cycle - 2)
    );
    info(what);
    u_fast_cmd.wait_strobes(drain + 2);
    compare_late_exact(what);
    if (verbose || reset_mismatches > 0) begin
      print_edge("assertion", assert_cycle);
      print_edge("release", release_cycle);
    end
    if (reset_offered_history[assert_cycle%RESET_HISTORY] == '1 &&
        reset_offered_history[release_cycle%RESET_HISTORY] == '1) begin
      reset_every_port++;
    end
    reset_rounds_done++;
  endtask

  task automatic test_core_reset_random();
    /* verilator no_inline_task */
    int rounds;
    rounds = 150;
    start_up(int'(urange(24, 60)), int'(urange(1, WIN_MAX)));
    u_fast_cmd.wait_strobes(1);
    reset_strobe_base = cycle;
    u_fast_cmd.random_triggers = 1;
    run_crossings(60);
    compare_late_exact("before the first reset");
    for (int round = 0; round < rounds; round++) begin
      random_reset_round(round);
      u_fast_cmd.wait_strobes(urange(5, 40));
    end
    drain_events();
    check_counters();
    info($sformatf(
         "cover: %0d core resets, %0d with every port offering at both edges, %0d with both edges within one cycle of a strobe, %0d exact late checks, %0d mismatched",
         reset_rounds_done,
         reset_every_port,
         reset_near_strobe,
         reset_exact_checks,
         reset_mismatches
         ));
    info($sformatf("cover: late before reset %0d", reset_late_before));
    check(reset_near_strobe > 0, "no core reset with both edges next to a strobe");
    check(reset_every_port > 0, "no core reset with every port offering at both edges");
  endtask

  // One record at a chosen offset from an edge of a core reset
  // Edge 0 is the assertion and edge 1 the release; the strobe falls in
  // the cycle edge + strobe_at, and a BCR follows the release on the first
  // strobe after it.
  task automatic sweep_case(int latency, int window, bit release_edge, int strobe_at, int offset,
                            bit stale, output int model_late, output int design_late);
    /* verilator no_inline_task */
    longint unsigned edge_cycle;
    longint unsigned assert_cycle;
    longint unsigned release_cycle;
    longint unsigned offer_cycle;
    longint model_before;
    logic [31:0] design_before;
    logic [31:0] design_after;
    logic [31:0] lost_after;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    logic [BCID_W-1:0] stamp;
    int waited;

    // Start synchronized, with stale crossings closed and nothing late in flight
    wait_late_quiet(20000);
    apb_read(REG_LATE_HITS, design_before);
    model_before = longint'(scoreboard_h.model.tally.late_hits);

    // Place the edges
    edge_cycle = strobe_from(cycle + 40) - longint'(strobe_at);
    if (release_edge) begin
      assert_cycle  = edge_cycle - 30;
      release_cycle = edge_cycle;
    end else begin
      assert_cycle  = edge_cycle;
      release_cycle = edge_cycle + 30;
    end
    offer_cycle = edge_cycle + longint'(offset);

    // Walk the cycles, driving the record, the BCR and the reset edges
    // A record offered before the assertion carries a stamp of the running
    // crossings, one offered later a stamp for the crossings of the BCR.
    sweep_taken = 0;
    first_cycle = offer_cycle < assert_cycle ? offer_cycle : assert_cycle;
    last_cycle = offer_cycle > release_cycle ? offer_cycle : release_cycle;
    reach(first_cycle);
    for (longint unsigned t = first_cycle; t <= last_cycle; t++) begin
      if (t == offer_cycle) begin
        if (t < assert_cycle) begin
          stamp = u_fast_cmd.chip_bcid - BCID_W'(stale ? latency + window + 4 : 1);
        end else begin
          stamp = stale ? BCID_W'(BCID_SPAN - latency - window - 4) : '0;
        end
        sweep_record = port_record(sweep_port, stamp);
        u_matrix.directed[sweep_port].push_back(sweep_record);
      end
      if (t == release_cycle) void'(u_fast_cmd.push(FC_BCR));
      @(negedge clk);
      if (t == assert_cycle) rst_n = 0;
      if (t == release_cycle) rst_n = 1;
      @(posedge clk);
    end

    // Wait for the record, the BCR and the close of stale crossings
    waited = 0;
    while (!sweep_taken && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    check(sweep_taken, "sweep record not taken");
    while (u_fast_cmd.directed.size() > 0) u_fast_cmd.wait_strobes(1);
    u_fast_cmd.wait_strobes(latency + window + 6);
    wait_late_quiet(20000);
    apb_read(REG_LATE_HITS, design_after);
    apb_read(REG_LOST_HITS, lost_after);
    model_late = int'(longint'(scoreboard_h.model.tally.late_hits) - model_before);
    design_late = int'(design_after - design_before);
    reset_exact_checks++;
    check(design_late == model_late && lost_after == design_after, $sformatf(
          "%s at strobe%s, %s record offered at edge%s, taken at edge%s: LATE_HITS rose by %0d, the model counts %0d (LATE_HITS %0d, LOST_HITS %0d)",
          pick_text(release_edge, "release", "assertion"),
          signed_text(-strobe_at),
          pick_text(stale, "stale", "open"),
          signed_text(offset),
          signed_text(int'(longint'(sweep_taken_cycle) - longint'(edge_cycle))),
          design_late,
          model_late,
          design_after,
          lost_after
          ));
    if (design_late != model_late) reset_mismatches++;
    if (verbose || design_late != model_late) begin
      print_edge(pick_text(release_edge, "release", "assertion"), edge_cycle);
    end
  endtask

  // One record at every offset from -4 to +4 around both edges of a core reset
  task automatic test_core_reset_sweep();
    /* verilator no_inline_task */
    int latency = 20;
    int window = 1;
    int model_late;
    int design_late;
    string line;
    start_up(latency, window);
    u_fast_cmd.wait_strobes(1);
    reset_strobe_base = cycle;
    u_fast_cmd.period = 4;
    run_crossings(latency + window + 6);
    for (int release_edge = 0; release_edge < 2; release_edge++) begin
      for (int strobe_at = -1; strobe_at <= 1; strobe_at++) begin
        for (int stale = 0; stale < 2; stale++) begin
          line = "";
          for (int offset = -EDGE_REACH; offset <= EDGE_REACH; offset++) begin
            sweep_port = (sweep_port + 1) % NUM_PORTS;
            sweep_case(latency, window, release_edge[0], strobe_at, offset, stale[0], model_late,
                       design_late);
            line = {line, $sformatf(" %s:%0d/%0d", signed_text(offset), model_late, design_late)};
          end
          info($sformatf("%s with the strobe at edge%s, %s records, model/design late:%s",
                         pick_text(release_edge, "release", "assertion"), signed_text(strobe_at),
                         pick_text(stale, "stale", "open"), line));
        end
      end
    end
    drain_events();
    check_counters();
    info($sformatf("cover: %0d exact late checks, %0d mismatched", reset_exact_checks,
                   reset_mismatches));
    info($sformatf("cover: late before reset %0d", reset_late_before));
  endtask
