// Test sequences of the tgr_agg testbench

  // Random traffic at one, two and four lanes
  task automatic test_bonded();
    /* verilator no_inline_task */
    int lanes[3];
    int levels[3];
    int longest[3];
    int periods[3];
    lanes = '{1, 2, 4};
    levels = '{8, 1, 32};
    longest = '{12, 20, 45};
    periods = '{AM_PERIOD_RESET, AM_PERIOD_MIN, 100};
    u_rx.stall_percent = 25;
    source_setup(20, 0, 12, 15);
    start(1, 1);
    for (int phase = 0; phase < 3; phase++) begin
      if (phase != 0) begin
        set_mode(1, lanes[phase]);
        wait_mode(1, lanes[phase]);
      end
      reg_write(AGG_REG_START_LEVEL, 32'(levels[phase]));
      reg_write(AGG_REG_AM_PERIOD, 32'(periods[phase]));
      info($sformatf("traffic on %0d lanes, START_LEVEL %0d, AM_PERIOD %0d, up to %0d data blocks a frame",
                     lanes[phase], levels[phase], periods[phase], longest[phase]));
      source_setup(20, 0, longest[phase], 15);
      traffic(1);
      wait_cycles(40000);
      drain($sformatf("%0d lanes", lanes[phase]));
    end
    check(matched > 2000, $sformatf("only %0d frames in the test", matched));
    check(u_rx.marker_rounds > 100, $sformatf("only %0d marker rounds in the test",
                                              u_rx.marker_rounds));
    check_flag_patterns(1);
    check_counters("agg_bonded");
  endtask

  // Independent lanes, bit-exact after the handover marker
  task automatic test_independent();
    /* verilator no_inline_task */
    u_rx.stall_percent = 20;
    if ($value$plusargs("stall=%d", u_rx.stall_percent)) begin
    end
    exact_check = 1;
    source_setup(20, 0, 12, 20);
    start(0, 0, 1);
    wait_cycles(30000);
    drain("independent lanes");
    for (int k = 0; k < NUM_LANES; k++) begin
      check(exact_on[k], $sformatf("lane %0d: no handover marker seen", k));
      check(exact_q[k].size() <= SCRAMBLED_STAGE_BLOCKS + 1, $sformatf(
            "lane %0d: %0d blocks of instance %0d never sent", k, exact_q[k].size(), k));
    end

    // Input stage and lane register between the instance and the lane
    info($sformatf("%0d of %0d instance blocks offered off the cycle due, %0d two cycles after they were taken, %0d to %0d cycles after",
                   exact_late, exact_blocks, exact_on_time, exact_latency_min, exact_latency_max));
    if ($test$plusargs("check_latency")) check(exact_late == 0, $sformatf(
          "%0d of %0d instance blocks not offered two cycles after they were taken or as soon as the lane register was free",
          exact_late, exact_blocks));
    check(exact_blocks > 10000, $sformatf("only %0d lane blocks compared", exact_blocks));
    check(u_rx.handover_markers == NUM_LANES, $sformatf("%0d handover markers, expected %0d",
                                                        u_rx.handover_markers, NUM_LANES));
    check_flag_patterns(0);
    check_counters("agg_independent");
  endtask

  function automatic int random_lanes();
    int choice;
    choice = int'($urandom_range(0, 2));
    return choice == 0 ? 1 : choice == 1 ? 2 : 4;
  endfunction

  // Every mode change in mid-traffic
  task automatic test_mode_change();
    /* verilator no_inline_task */
    int steps[$];
    u_rx.stall_percent = 15;
    source_setup(30, 0, 16, 15);
    start(0, 0, 1);
    wait_cycles(3000);

    // Steps as {bonded, lanes, PRBS}
    steps = '{1, 2, 0, 1, 4, 0, 1, 1, 0, 1, 1, 1, 1, 1, 0, 0, 0, 0, 1, 4, 0, 1, 4, 1, 1, 2, 0, 0, 0,
              0, 1, 1, 0, 0, 0, 0};
    for (int i = 0; i < steps.size(); i += 3) begin
      set_mode(steps[i] != 0, steps[i+1], steps[i+2] != 0);
      wait_mode(steps[i] != 0, steps[i+1], steps[i+2] != 0);
      wait_cycles(int'($urandom_range(1000, 3000)));
    end

    // Random steps
    for (int i = 0; i < 16; i++) begin
      bit bonded;
      int lanes;
      bit prbs;
      bonded = $urandom_range(0, 9) < 7;
      lanes = bonded ? random_lanes() : 0;
      prbs = bonded && $urandom_range(0, 4) == 0;
      set_mode(bonded, lanes, prbs);
      wait_mode(bonded, lanes, prbs);
      wait_cycles(int'($urandom_range(200, 2000)));
    end

    // A MODE write while a step runs
    set_mode(1, 2);
    wait_cycles(int'($urandom_range(2, 20)));
    set_mode(1, 4);
    wait_mode(1, 4);
    wait_cycles(2000);
    set_mode(0, 0);
    wait_cycles(int'($urandom_range(2, 20)));
    set_mode(1, 1);
    wait_mode(1, 1);
    wait_cycles(2000);
    drain("mode changes");
    check(u_rx.groups >= 8, $sformatf("only %0d bonded groups formed", u_rx.groups));
    check(came_on_checks > 0, "no lane came on in a resize");
    info($sformatf("%0d lanes came on in a resize", came_on_checks));
    check(u_rx.prbs_rounds > 0, "no PRBS round seen");
    check_flag_patterns(1);
    check_flag_patterns(0);
    check_counters("agg_mode_change");
  endtask

  // Malformed source streams
  task automatic test_proto_errors();
    /* verilator no_inline_task */
    logic [BLOCK_W-1:0] bad[$];
    logic [BLOCK_W-1:0] marker_like;
    logic [63:0] payload;
    u_rx.stall_percent = 10;
    source_setup(10, 0, 10, 15);
    start(1, 4);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int round = 0; round < 3; round++) begin
        for (int kind = 0; kind < 13; kind++) begin
          source_ctl[s].add_frame();
          bad.delete();
          case (kind)
            0: bad.push_back(data_block(random_payload()));
            1: bad.push_back(make_trailer());
            2: bad = '{make_header(), data_block(random_payload()), make_header(),
                   data_block(random_payload()), make_trailer()};
            3: bad = '{make_header(), data_block(random_payload()), make_service(),
                   data_block(random_payload()), make_trailer()};
            4: begin
              payload = random_payload();
              payload[7:0] = 8'h33;
              bad.push_back(ctrl_block(payload));
            end
            5: begin
              payload = 0;
              payload[7:0] = BT_MARKER;
              payload[MARKER_PATTERN_LSB+:MARKER_PATTERN_W] = MARKER_PATTERN;
              marker_like = ctrl_block(payload);
              bad = '{make_header(), marker_like, data_block(random_payload()), make_trailer()};
            end
            6: begin
              payload = 0;
              payload[7:0] = BT_ABORT;
              payload[ABORT_REASON_LSB+:ABORT_REASON_W] = ABORT_PROTOCOL;
              bad = '{make_header(), ctrl_block(payload), make_trailer()};
            end
            7: bad.push_back(make_idle());
            8: bad = '{make_header(), data_block(random_payload()), make_idle(),
                   data_block(random_payload()), make_trailer()};
            9: begin
              bad.push_back(make_header());
              for (int n = 0; n < 40; n++) bad.push_back(data_block(random_payload()));
              bad.push_back(make_header());
              bad.push_back(make_trailer());
            end
            10: begin
              payload = random_payload();
              payload[7:0] = 8'h00;
              bad = '{make_header(), ctrl_block(payload), make_trailer()};
            end
            11: bad = '{make_service(), make_header(), make_service(), make_trailer()};
            default: begin
              payload = random_payload();
              payload[7:0] = 8'hFF;
              bad.push_back(ctrl_block(payload));
            end
          endcase
          source_ctl[s].add_blocks(bad);
        end
        source_ctl[s].add_frame();
      end
    end
    drain("malformed streams");
    info($sformatf("protocol errors expected %0d %0d %0d %0d, aborts %0d", proto_expect[0],
                   proto_expect[1], proto_expect[2], proto_expect[3], aborts_expect));
    check(u_rx.aborts_by_reason[ABORT_PROTOCOL] == aborts_expect, $sformatf(
          "%0d aborts with reason 1 on the lanes, the frame check gives %0d",
          u_rx.aborts_by_reason[ABORT_PROTOCOL], aborts_expect));
    check_counters("agg_proto_errors");
  endtask

  // Core reset of one source
  task automatic test_source_reset();
    /* verilator no_inline_task */
    int source;
    longint unsigned start_cycle;
    longint unsigned headers;
    u_rx.stall_percent = 10;
    source_setup(0, 8, 40, 10);
    start(1, 4, 1);
    wait_cycles(500);
    for (int round = 0; round < 16; round++) begin
      source = int'($urandom_range(0, NUM_SOURCES - 1));

      // Wait for a header of the source on the lanes
      start_cycle = cycle;
      headers = headers_taken[source];
      while (headers_taken[source] == headers && cycle - start_cycle < 5000) @(negedge clk);
      wait_cycles(int'($urandom_range(0, round % 4 == 3 ? 40 : 6)));
      pulse_src_reset(source, int'($urandom_range(1, 8)));
      wait_cycles(int'($urandom_range(300, 1500)));
    end
    drain("bonded source resets");
    check(u_rx.aborts_by_reason[ABORT_SOURCE_RESET] >= 8, $sformatf(
          "only %0d aborts with reason 2", u_rx.aborts_by_reason[ABORT_SOURCE_RESET]));
    check(u_rx.aborts_by_reason[ABORT_PROTOCOL] == 0, "abort with reason 1 after a source reset");
    check(first_takes_src >= 8, $sformatf("only %0d blocks offered in the first cycle after a source reset",
                                          first_takes_src));
    check_counters("bonded source resets");

    // Resets on independent lanes
    set_mode(0, 0);
    wait_mode(0, 0);
    traffic(1);
    for (int round = 0; round < 8; round++) begin
      source = int'($urandom_range(0, NUM_SOURCES - 1));
      start_cycle = cycle;
      while (!(source_ctl[source].current != null && source_ctl[source].current_index > 1) &&
             cycle - start_cycle < 5000) begin
        @(negedge clk);
      end
      pulse_src_reset(source, int'($urandom_range(1, 8)));
      wait_cycles(int'($urandom_range(300, 1500)));
    end
    drain("independent source resets");
    check(u_rx.reset_cuts >= 8, $sformatf("%0d events cut on their lanes by an instance reset",
                                          u_rx.reset_cuts));
  endtask

  // Core reset of tgr_agg in every phase of the mode changes
  typedef enum int {
    CASE_ENTER_REQ,
    CASE_ENTER_RAW,
    CASE_ENTER_MARKER,
    CASE_BONDED,
    CASE_LEAVE_REQ,
    CASE_LEAVE_SCR,
    CASE_LEAVE_MARKER,
    CASE_INDEPENDENT,
    CASE_RECOVERY,
    CASE_RESIZE,
    CASE_PRBS,
    CASE_COUNT
  } reset_case_e;

  bit target_bonded = 0;
  int target_lanes = 0;

  // Reach a mode before a case starts
  task automatic settle(bit bonded);
    int lanes;
    lanes = random_lanes();
    if (bonded) begin
      if (!(target_bonded && mode_shadow[MODE_PRBS_BIT] == 0)) begin
        set_mode(1, lanes);
        target_bonded = 1;
        target_lanes  = lanes;
      end
    end else if (target_bonded || mode_shadow != 0) begin
      set_mode(0, 0);
      target_bonded = 0;
      target_lanes  = 0;
    end
    wait_mode(target_bonded, target_lanes);
  endtask

  // Reset with a random recovery target written during the reset
  task automatic reset_and_recover(int length);
    logic [31:0] status;
    bit error;
    info($sformatf("core reset of tgr_agg for %0d cycles", length));
    @(posedge clk);
    agg_rst_n <= 0;
    @(negedge clk);
    target_bonded = $urandom_range(0, 1) == 1;
    target_lanes  = target_bonded ? random_lanes() : 0;
    set_mode(target_bonded, target_lanes);
    repeat (length) @(posedge clk);
    agg_rst_n <= 1;

    // Register access in the first cycle after the reset
    @(negedge clk);
    u_apb.transfer(0, AGG_REG_STATUS, 0, 0, status, error, 1);
    check(!error && status[STATUS_BONDED_BIT] == 0 && status[STATUS_CHANGE_BIT] == 1 &&
          status[STATUS_LANE_ON_LSB+:NUM_LANES] == 4'hF, $sformatf(
          "STATUS reads %08h (PSLVERR %0d) after the core reset", status, error));
    wait_mode(target_bonded, target_lanes);
  endtask

  task automatic wait_raw_levels(logic [NUM_SOURCES-1:0] want);
    longint unsigned start_cycle;
    start_cycle = cycle;
    while (src_raw != want && cycle - start_cycle < MODE_TIMEOUT) @(negedge clk);
    check(src_raw == want, $sformatf("raw levels %b, waited for %b", src_raw, want));
  endtask

  task automatic wait_raw_req(logic want);
    longint unsigned start_cycle;
    start_cycle = cycle;
    while (raw_req != want && cycle - start_cycle < MODE_TIMEOUT) @(negedge clk);
    check(raw_req == want, $sformatf("raw request stays %0d", raw_req));
  endtask

  task automatic wait_marker(bit last);
    longint unsigned count;
    longint unsigned start_cycle;
    start_cycle = cycle;
    count = last ? last_markers_taken[0] : markers_taken[0];
    while ((last ? last_markers_taken[0] : markers_taken[0]) == count &&
           cycle - start_cycle < MODE_TIMEOUT) begin
      @(negedge clk);
    end
    check(cycle - start_cycle < MODE_TIMEOUT, "no marker on lane 0");
  endtask

  task automatic test_core_reset();
    /* verilator no_inline_task */
    reset_case_e which;
    int lanes;
    u_rx.stall_percent = 10;
    source_setup(5, 0, 16, 15);
    start(0, 0, 1);
    wait_cycles(1000);
    for (int pass = 0; pass < 2; pass++) begin
      for (int index = 0; index < int'(CASE_COUNT); index++) begin
        which = reset_case_e'(index);
        info($sformatf("reset case %s", which.name()));
        case (which)
          CASE_ENTER_REQ, CASE_ENTER_RAW, CASE_ENTER_MARKER, CASE_INDEPENDENT: settle(0);
          default: settle(1);
        endcase
        lanes = random_lanes();
        case (which)
          CASE_ENTER_REQ: begin
            set_mode(1, lanes);
            wait_raw_req(1);
            wait_cycles(int'($urandom_range(0, 3)));
          end
          CASE_ENTER_RAW: begin
            set_mode(1, lanes);
            wait_raw_levels('1);
            wait_cycles(int'($urandom_range(0, 2)));
          end
          CASE_ENTER_MARKER: begin
            set_mode(1, lanes);
            wait_marker(0);
          end
          CASE_BONDED, CASE_INDEPENDENT: wait_cycles(int'($urandom_range(200, 1000)));
          CASE_LEAVE_REQ: begin
            set_mode(0, 0);
            wait_raw_req(0);
            wait_cycles(int'($urandom_range(0, 3)));
          end
          CASE_LEAVE_SCR: begin
            set_mode(0, 0);
            wait_raw_levels('0);
          end
          CASE_LEAVE_MARKER: begin
            set_mode(0, 0);
            wait_marker(1);
          end
          CASE_RECOVERY: begin
            reset_and_recover_early();
          end
          CASE_RESIZE: begin
            set_mode(1, target_lanes == 4 ? 1 : 4);
            wait_cycles(int'($urandom_range(3, 30)));
          end
          default: begin
            set_mode(1, target_lanes, 1);
            wait_cycles(int'($urandom_range(10, 60)));
          end
        endcase
        reset_and_recover(int'($urandom_range(1, 6)));
        wait_cycles(int'($urandom_range(500, 1500)));
        check_proto_errors(which.name());
      end
    end
    settle(1);
    wait_cycles(1000);
    drain("core resets");
    info($sformatf("%0d frames cut at the receiver, %0d removed by the resets so far",
                   u_rx.cut_frames, lost));
    check(u_rx.aborts == 0, $sformatf("%0d aborts after core resets of tgr_agg", u_rx.aborts));
    check(first_takes_agg >= 10, $sformatf(
          "only %0d blocks offered in the first cycle after a core reset", first_takes_agg));
    check(reset_idles_seen >= NUM_LANES * 4, $sformatf(
          "only %0d first idles seen after %0d core resets", reset_idles_seen, agg_resets));
    info($sformatf("protocol errors on blocks taken in the last cycle before a core reset: %0d %0d %0d %0d",
                   proto_uncertain[0], proto_uncertain[1], proto_uncertain[2], proto_uncertain[3]));
    check_counters("agg_core_reset", 0);
  endtask

  // A protocol error on a block taken just before a core reset of tgr_agg
  // A block taken in the last cycle before the reset is still in the input
  // stage, where the reset drops it unchecked, so it is not counted.
  task automatic test_reset_count();
    /* verilator no_inline_task */
    logic [31:0] value;
    logic [31:0] expected;
    logic [BLOCK_W-1:0] bad[$];
    u_rx.stall_percent = 0;
    source_setup(0, 0, 4, 0);
    start(1, 1);
    for (int gap = 0; gap < 3; gap++) begin
      reg_write(AGG_REG_COUNTER_CLEAR, 1);
      counters_cleared(cycle);
      bad = '{data_block(random_payload())};
      reset_after_error = gap;
      source_ctl[0].add_blocks(bad);
      wait_cycles(100);
      check(reset_after_error < 0, "the block in error was not taken");
      reset_after_error = -1;
      wait_mode(1, 1);
      reg_read(AGG_REG_PROTO_ERRORS0, value);
      expected = gap == 0 ? 0 : 1;
      check(value == expected, $sformatf(
            "PROTO_ERRORS0 reads %0d for a block in error taken %0d cycles before the core reset, expected %0d",
            value, gap + 1, expected));
    end
  endtask

  task automatic check_proto_errors(string what);
    logic [31:0] value;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      reg_read(AGG_REG_PROTO_ERRORS0 + 12'(4 * s), value);
      check(value <= 32'(proto_expect[s]) && value + 32'(proto_uncertain[s]) >= 32'(proto_expect[s]),
            $sformatf({"%s: PROTO_ERRORS%0d reads %0d, the frame check of the sent blocks gives %0d",
                       " (%0d of them on blocks taken in the last cycle before a core reset)"}, what,
                      s, value, proto_expect[s], proto_uncertain[s]));
    end
  endtask

  // A reset in the first cycles of a recovery
  task automatic reset_and_recover_early();
    logic [31:0] status;
    bit error;
    @(posedge clk);
    agg_rst_n <= 0;
    repeat (int'($urandom_range(1, 4))) @(posedge clk);
    agg_rst_n <= 1;
    @(negedge clk);
    u_apb.transfer(0, AGG_REG_STATUS, 0, 0, status, error, 1);
    check(!error && status[STATUS_CHANGE_BIT] == 1, $sformatf(
          "STATUS reads %08h in the first cycle after the core reset", status));
    wait_cycles(int'($urandom_range(5, 60)));
  endtask

  // Register file
  task automatic test_regs();
    /* verilator no_inline_task */
    logic [31:0] value;
    logic [31:0] status;
    bit error;
    logic [11:0] unmapped[$];
    logic [11:0] read_only[$];
    logic [31:0] scrubbed_before;
    int flips;
    int copies[$];
    longint unsigned rise_cycle;

    // Access in the first cycle after the register reset
    @(posedge clk);
    presetn <= 0;
    agg_rst_n <= 0;
    src_rst_n <= '0;
    repeat (4) @(posedge clk);
    src_rst_n <= '1;
    agg_rst_n <= 1;
    presetn <= 1;
    @(negedge clk);
    u_apb.transfer(0, AGG_REG_ID, 0, 0, value, error, 1);
    check(!error && value == AGG_ID_VALUE, $sformatf(
          "ID reads %08h (PSLVERR %0d) in the first cycle after the register reset", value, error));
    wait_mode(0, 0);

    // Reset values
    reg_expect(AGG_REG_ID, AGG_ID_VALUE, "ID");
    reg_expect(AGG_REG_STATUS, 32'h0000_0F00, "STATUS");
    reg_expect(AGG_REG_MODE, 0, "MODE");
    reg_expect(AGG_REG_AM_PERIOD, AM_PERIOD_RESET, "AM_PERIOD");
    reg_expect(AGG_REG_START_LEVEL, START_LEVEL_RESET, "START_LEVEL");
    reg_expect(AGG_REG_COUNTER_CLEAR, 0, "COUNTER_CLEAR");
    for (int i = 0; i < 4; i++) begin
      reg_expect(AGG_REG_FRAMES0 + 12'(4 * i), 0, "FRAMES");
      reg_expect(AGG_REG_PROTO_ERRORS0 + 12'(4 * i), 0, "PROTO_ERRORS");
    end
    reg_expect(AGG_REG_ABORTS, 0, "ABORTS");
    reg_expect(AGG_REG_MARKER_ROUNDS, 0, "MARKER_ROUNDS");
    reg_expect(AGG_REG_SCRUBBED, 0, "SCRUBBED");

    // Unmapped and unaligned addresses
    unmapped = '{12'h014, 12'h018, 12'h01C, 12'h020, 12'h028, 12'h03C, 12'h06C, 12'h070,
                 12'h100, 12'h800, 12'hFFC, 12'h001, 12'h002, 12'h003, 12'h00A, 12'h041,
                 12'h06B};
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], value, 1);
      reg_write(unmapped[i], 32'h0000_0001, 1);
    end

    // Writes to read-only registers
    read_only = '{AGG_REG_ID, AGG_REG_STATUS, AGG_REG_FRAMES0, AGG_REG_FRAMES0 + 12'h4,
                  AGG_REG_PROTO_ERRORS0, AGG_REG_PROTO_ERRORS0 + 12'hC, AGG_REG_ABORTS,
                  AGG_REG_MARKER_ROUNDS, AGG_REG_SCRUBBED};
    foreach (read_only[i]) reg_write(read_only[i], 32'h0000_0003, 1);
    reg_expect(AGG_REG_ID, AGG_ID_VALUE, "ID after a write");
    reg_expect(AGG_REG_FRAMES0, 0, "FRAMES0 after a write");
    reg_expect(AGG_REG_SCRUBBED, 0, "SCRUBBED after a write");

    // Partial strobes
    for (int i = 0; i < 6; i++) begin
      logic [3:0] strobe;
      strobe = i == 0 ? 4'h0 : i == 1 ? 4'h1 : i == 2 ? 4'h3 : i == 3 ? 4'h7 : i == 4 ? 4'hE : 4'h8;
      reg_write(AGG_REG_AM_PERIOD, 32'd2000, 1, strobe);
      reg_write(AGG_REG_START_LEVEL, 32'd4, 1, strobe);
      reg_write(AGG_REG_MODE, 32'd1, 1, strobe);
      reg_write(AGG_REG_COUNTER_CLEAR, 32'd1, 1, strobe);
    end
    reg_expect(AGG_REG_AM_PERIOD, AM_PERIOD_RESET, "AM_PERIOD after partial writes");
    reg_expect(AGG_REG_START_LEVEL, START_LEVEL_RESET, "START_LEVEL after partial writes");
    reg_expect(AGG_REG_MODE, 0, "MODE after partial writes");

    // Out-of-range values
    for (int i = 0; i < 7; i++) begin
      value = i == 0 ? 32'd6 : i == 1 ? 32'd7 : i == 2 ? 32'd8 : i == 3 ? 32'd10 : i == 4 ? 32'd12 :
          i == 5 ? 32'h10 : 32'h8000_0001;
      reg_write(AGG_REG_MODE, value, 1);
    end
    reg_write(AGG_REG_AM_PERIOD, 32'd0, 1);
    reg_write(AGG_REG_AM_PERIOD, 32'd15, 1);
    reg_write(AGG_REG_AM_PERIOD, 32'd65536, 1);
    reg_write(AGG_REG_AM_PERIOD, 32'h0001_0400, 1);
    reg_write(AGG_REG_START_LEVEL, 32'd0, 1);
    reg_write(AGG_REG_START_LEVEL, 32'd33, 1);
    reg_write(AGG_REG_START_LEVEL, 32'h0000_0108, 1);
    reg_write(AGG_REG_COUNTER_CLEAR, 32'd0, 1);
    reg_write(AGG_REG_COUNTER_CLEAR, 32'd2, 1);
    reg_write(AGG_REG_COUNTER_CLEAR, 32'h0000_0101, 1);
    reg_expect(AGG_REG_MODE, 0, "MODE after out-of-range writes");
    reg_expect(AGG_REG_AM_PERIOD, AM_PERIOD_RESET, "AM_PERIOD after out-of-range writes");
    reg_expect(AGG_REG_START_LEVEL, START_LEVEL_RESET, "START_LEVEL after out-of-range writes");

    // Limits read back
    reg_write(AGG_REG_AM_PERIOD, AM_PERIOD_MIN);
    reg_expect(AGG_REG_AM_PERIOD, AM_PERIOD_MIN, "AM_PERIOD");
    reg_write(AGG_REG_AM_PERIOD, AM_PERIOD_MAX);
    reg_expect(AGG_REG_AM_PERIOD, AM_PERIOD_MAX, "AM_PERIOD");
    reg_write(AGG_REG_START_LEVEL, START_LEVEL_MIN);
    reg_expect(AGG_REG_START_LEVEL, START_LEVEL_MIN, "START_LEVEL");
    reg_write(AGG_REG_START_LEVEL, START_LEVEL_MAX);
    reg_expect(AGG_REG_START_LEVEL, START_LEVEL_MAX, "START_LEVEL");
    reg_write(AGG_REG_START_LEVEL, START_LEVEL_RESET);
    for (int lanes = 1; lanes <= 4; lanes *= 2) begin
      for (int prbs = 0; prbs < 2; prbs++) begin
        reg_write(AGG_REG_MODE, 32'(mode_value(1, lanes, prbs != 0)));
        reg_expect(AGG_REG_MODE, 32'(mode_value(1, lanes, prbs != 0)), "MODE");
      end
    end
    set_mode(1, 2);
    wait_mode(1, 2);

    // Counters with traffic, one protocol error and one abort
    source_setup(10, 0, 10, 15);
    traffic(1);
    wait_cycles(3000);
    source_ctl[1].add_blocks('{make_header(), data_block(random_payload()), make_header(),
                               make_trailer()});
    wait_cycles(2000);
    drain("counter traffic");
    reg_read(AGG_REG_STATUS, status);
    check(status[STATUS_RAW_LSB+:NUM_SOURCES] == src_raw, $sformatf(
          "STATUS.RAW reads %b, levels %b", status[STATUS_RAW_LSB+:NUM_SOURCES], src_raw));
    check_counters("counters before clear");
    check(u_rx.aborts == 1 && proto_expect[1] >= 1, "no abort or protocol error to count");
    check(u_rx.marker_rounds >= 2, "no marker round to count");

    // Voted copies
    flips = 0;
    foreach (flip_paths[i]) begin
      if (flip_paths[i].len() != 0 && has_text(flip_paths[i], ".u_dut.")) copies.push_back(i);
    end
    check(copies.size() >= 3, $sformatf("%0d voted copies found in tgr_agg, expected at least 3",
                                        copies.size()));
    foreach (copies[i]) begin
      reg_read(AGG_REG_SCRUBBED, scrubbed_before);
      @(negedge clk);
      flip_request = copies[i];
      wait_cycles(4);
      reg_expect(AGG_REG_SCRUBBED, scrubbed_before + 1, $sformatf("SCRUBBED after an upset of %s",
                                                         flip_paths[copies[i]]));
      flips++;
    end
    reg_expect(AGG_REG_MODE, 32'(mode_value(1, 2, 0)), "MODE after upsets");
    reg_expect(AGG_REG_AM_PERIOD, AM_PERIOD_MAX, "AM_PERIOD after upsets");
    reg_expect(AGG_REG_START_LEVEL, START_LEVEL_RESET, "START_LEVEL after upsets");
    wait_mode(1, 2);
    info($sformatf("%0d voted copies upset and repaired", flips));

    // Counter clear
    reg_write(AGG_REG_COUNTER_CLEAR, 1);
    counters_cleared(cycle);
    for (int i = 0; i < 4; i++) begin
      reg_expect(AGG_REG_FRAMES0 + 12'(4 * i), 0, "FRAMES after clear");
      reg_expect(AGG_REG_PROTO_ERRORS0 + 12'(4 * i), 0, "PROTO_ERRORS after clear");
    end
    reg_expect(AGG_REG_ABORTS, 0, "ABORTS after clear");
    reg_expect(AGG_REG_MARKER_ROUNDS, 0, "MARKER_ROUNDS after clear");
    reg_expect(AGG_REG_SCRUBBED, 0, "SCRUBBED after clear");

    // Register reset alone while bonded
    traffic(1);
    wait_cycles(2000);
    drain("traffic before the register reset");
    wait_cycles(200);
    @(posedge clk);
    presetn <= 0;
    repeat (int'($urandom_range(1, 6))) @(posedge clk);
    presetn <= 1;
    rise_cycle = cycle + 1;
    @(negedge clk);
    u_apb.transfer(0, AGG_REG_MODE, 0, 0, value, error, 1);
    check(!error && value == 0, $sformatf(
          "MODE reads %08h (PSLVERR %0d) in the first cycle after the register reset", value, error));
    mode_shadow = 0;
    u_rx.am_period = AM_PERIOD_RESET;
    u_rx.am_period_changed = 1;
    counters_cleared(rise_cycle);
    reg_expect(AGG_REG_AM_PERIOD, AM_PERIOD_RESET, "AM_PERIOD after the register reset");
    reg_expect(AGG_REG_START_LEVEL, START_LEVEL_RESET, "START_LEVEL after the register reset");
    reg_expect(AGG_REG_SCRUBBED, 0, "SCRUBBED after the register reset");
    traffic(1);
    wait_mode(0, 0);
    wait_cycles(2000);
    drain("after the register reset");
    check(u_rx.last_marker_rounds > 0, "no last marker round");

    check_counters("after the register reset");
  endtask

  function automatic bit has_text(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  // Frames per source with every source always ready
  task automatic test_fairness();
    /* verilator no_inline_task */
    longint unsigned base[NUM_SOURCES];
    longint unsigned count[NUM_SOURCES];
    longint unsigned total;
    int lanes[2];
    lanes = '{4, 1};
    source_setup(0, 0, 6, 15);
    for (int s = 0; s < NUM_SOURCES; s++) source_ctl[s].queue_target = 6;
    start(1, 4);
    for (int phase = 0; phase < 2; phase++) begin
      if (phase != 0) begin
        set_mode(1, lanes[phase]);
        wait_mode(1, lanes[phase]);
      end
      traffic(1);
      wait_cycles(600);
      for (int s = 0; s < NUM_SOURCES; s++) base[s] = u_rx.bonded_frames[s];
      total = 0;
      while (total < 800) begin
        @(negedge clk);
        total = 0;
        for (int s = 0; s < NUM_SOURCES; s++) begin
          count[s] = u_rx.bonded_frames[s] - base[s];
          total += count[s];
        end
      end
      info($sformatf("%0d lanes: frames per source %0d %0d %0d %0d of %0d", lanes[phase],
                     count[0], count[1], count[2], count[3], total));
      for (int s = 0; s < NUM_SOURCES; s++) begin
        check(4 * count[s] + 4 >= total && 4 * count[s] <= total + 4, $sformatf(
              "%0d lanes: source %0d got %0d of %0d frames, not within one of a quarter",
              lanes[phase], s, count[s], total));
      end
      drain($sformatf("fairness on %0d lanes", lanes[phase]));
    end
  endtask

  // Frame blocks in the bonded slots while a ready frame waits
  task automatic test_efficiency();
    /* verilator no_inline_task */
    int lanes[4];
    int services[4];
    longint unsigned slot_count;
    longint unsigned used;
    longint unsigned rounds_seen;
    real share;
    lanes = '{1, 2, 4, 4};
    services = '{15, 15, 15, 100};
    start(1, 1);
    for (int phase = 0; phase < 4; phase++) begin
      if (phase != 0 && lanes[phase] != lanes[phase-1]) begin
        set_mode(1, lanes[phase]);
        wait_mode(1, lanes[phase]);
      end
      source_setup(0, 0, 12, services[phase]);
      info($sformatf("%0d lanes, %0d %% of the frames are single service blocks", lanes[phase],
                     services[phase]));
      traffic(1);
      wait_cycles(600);
      u_rx.rounds.delete();
      waiting_at.delete();
      u_rx.log_rounds = 1;
      record_waiting = 1;
      u_rx.measure = 1;
      wait_cycles(12000);
      u_rx.measure = 0;
      record_waiting = 0;
      wait_cycles(200);
      u_rx.log_rounds = 0;
      slot_count = 0;
      used = 0;
      rounds_seen = 0;
      foreach (u_rx.rounds[i]) begin
        if (!u_rx.rounds[i].measure[0] || u_rx.rounds[i].kind == ROUND_MARKER) continue;
        if (!waiting_at.exists(u_rx.rounds[i].offer_cycle)) continue;
        slot_count += longint'(u_rx.rounds[i].lanes);
        used += longint'(u_rx.rounds[i].frame_blocks);
        rounds_seen++;
      end
      share = slot_count == 0 ? 0.0 : 100.0 * real'(used) / real'(slot_count);
      info($sformatf("%0d lanes: %0d of %0d slots carry frame blocks (%.2f %%) over %0d rounds",
                     lanes[phase], used, slot_count, share, rounds_seen));
      check(rounds_seen > 1000, $sformatf("%0d lanes: only %0d rounds measured", lanes[phase],
                                          rounds_seen));
      check(share >= 95.0, $sformatf("%0d lanes: %.2f %% of slots carry frame blocks, below 95 %%",
                                     lanes[phase], share));
      drain($sformatf("efficiency on %0d lanes", lanes[phase]));
    end
  endtask
