// Service frames at a register-file reset

  localparam int SVC_SETTLE_CYCLES = 60;
  localparam int SVC_WRITE_LIMIT = 120;
  localparam int SVC_STEP_LIMIT = 12;
  localparam int SVC_QUEUE_FRAMES = 4;
  localparam int SVC_POLL_LIMIT = 40;
  localparam int SVC_MONITOR_PERIOD = 32;
  localparam logic [31:0] SVC_LANE_PRBS_MONITOR = 32'd3;
  localparam logic [31:0] SVC_LANE_MONITOR = 32'd2;

  // Step running, or PRBS mode in force, at the reset of a bonded trial
  typedef enum int {
    SVC_NO_STEP,
    SVC_RESIZE,
    SVC_LEAVE,
    SVC_PRBS_ON,
    SVC_PRBS_MODE,
    SVC_PRBS_OFF
  } svc_step_e;

  // Outcome of one reset case
  typedef struct {
    string what;
    int bound;
    int held;
    int survived;
  } svc_case_t;

  svc_case_t svc_cases[$];

  // Readback addresses written to the instance under test, in order
  logic [11:0] svc_written[$];
  int svc_written_first;
  int svc_delivered_at_reset;

  // Whether the block offered on a lane is a service block, read with the lane history
  function automatic bit lane_offers_service(int l);
    logic [SCRAMBLER_BITS-1:0] history;
    logic [63:0] payload;
    if (!lane_valid[l]) return 0;
    case (l)
      0: history = g_lane[0].u_lane.history;
      1: history = g_lane[1].u_lane.history;
      2: history = g_lane[2].u_lane.history;
      default: history = g_lane[3].u_lane.history;
    endcase
    payload = descramble(history, lane_block[l][65:2]);
    return block_kind({payload, lane_block[l][1:0]}) == KIND_SERVICE;
  endfunction

  // Write readbacks to one instance until the queue refuses two in a row
  // ID is left out, so that the READBACK of ID after the reset cannot be
  // taken for a frame from before it.
  // The second refusal comes after the lanes had time to take a block, so
  // the queue is full and nothing moves behind the stalled lanes.
  task automatic svc_fill(int k, output int accepted);
    /* verilator no_inline_task */
    bit error;
    int refused;
    logic [11:0] addr;
    accepted = 0;
    refused  = 0;
    while (refused < 2 && accepted < SVC_WRITE_LIMIT) begin
      addr = READABLE_REGS[1+svc_written.size()%($size(READABLE_REGS)-1)];
      u_apb.write({3'(k), REG_READBACK}, 32'(addr), error);
      if (error) begin
        refused++;
        if (refused < 2) repeat (SVC_SETTLE_CYCLES) @(negedge clk);
      end else begin
        svc_written.push_back(addr);
        accepted++;
        refused = 0;
      end
    end
    check(refused == 2, $sformatf("instance %0d took %0d READBACK writes without refusing one", k,
                                  accepted));
  endtask

  // Let the given lanes take exactly one round, then hold them again
  task automatic svc_release_one_cycle(int lanes);
    /* verilator no_inline_task */
    @(posedge clk);
    for (int l = 0; l < lanes; l++) lane_hold(l, 0);
    @(posedge clk);
    for (int l = 0; l < lanes; l++) lane_hold(l, 1);
    repeat (SVC_SETTLE_CYCLES) @(negedge clk);
  endtask

  // Pulse the register-file reset with a READBACK to the instance in the first cycle after it
  // With next_edge clear the reset starts at the current falling edge.
  task automatic svc_pulse(int k, int cycles_low, bit next_edge = 1);
    /* verilator no_inline_task */
    logic [31:0] unused;
    bit error;
    counter_slack = 8;
    for (int j = 0; j < INSTANCES; j++) counter_slack += models[j].pending.size();
    svc_delivered_at_reset = boards[k].readback_log.size();
    lanes_may_run();
    if (next_edge) @(negedge clk);
    presetn = 0;
    repeat (cycles_low) @(negedge clk);
    presetn = 1;
    u_apb.transfer(1, {3'(k), REG_READBACK}, 32'(REG_ID), 4'hF, unused, error, 1);
    check(!error, "READBACK in the first cycle after the register-file reset refused");
    info($sformatf("register-file reset of %0d cycles, bound %0d frames from the mode in force",
                   cycles_low, models[k].reset_bound));
  endtask

  // Compare the frames of the instance after the reset with those written
  // The survivors are the oldest frames not delivered before the reset, in
  // order, and the READBACK of the first cycle after the reset follows them.
  task automatic svc_judge(int k, string what, int bound, int first, int accepted, bit exact,
                           bit reach = 0);
    /* verilator no_inline_task */
    int start;
    int survived;
    int held;
    int monitors;
    int index;
    logic [15:0] addr;
    start = svc_delivered_at_reset;
    survived = boards[k].readback_log.size() - start - 1;
    monitors = models[k].reset_sent - survived;
    held = accepted - SVC_QUEUE_FRAMES - (start - first);
    check(survived >= 0 && boards[k].readback_log[$].addr == 16'(REG_ID), $sformatf(
          "%s: the READBACK queued after the reset did not arrive last", what));
    for (int i = 0; i < survived; i++) begin
      index = svc_written_first + start - first + i;
      addr = boards[k].readback_log[start+i].addr;
      check(index < svc_written.size() && addr == 16'(svc_written[index]), $sformatf(
            "%s: frame %0d after the reset reads 0x%03h, expected the frame of 0x%03h", what, i,
            addr, index < svc_written.size() ? svc_written[index] : 12'h0));
    end
    if (exact) begin
      check(survived == held, $sformatf(
            "%s: %0d frames from before the reset arrived, %0d had left the queue", what, survived,
            held));
    end
    check(survived + monitors <= bound, $sformatf(
          "%s: %0d frames from before the reset arrived, the bound is %0d", what,
          survived + monitors, bound));
    check(survived + monitors > 0, $sformatf("%s: no frame was held at the reset", what));
    if (reach) begin
      check(survived + monitors == bound, $sformatf(
            "%s: %0d frames from before the reset arrived, the bound of %0d was not reached", what,
            survived + monitors, bound));
    end
    info($sformatf("%s: %0d readback and %0d monitor frames from before the reset arrived%s, bound %0d%s",
                   what, survived, monitors, exact ? $sformatf(", %0d left the queue", held) : "",
                   bound, pick(survived + monitors == bound, " (reached)", "")));
    svc_cases.push_back('{what, bound, exact ? held : -1, survived + monitors});
  endtask

  // Independent mode: hold the frames in the instance lane, the input stage and the lane register
  // With monitor frames and no backlog only one is held, so only the bound
  // is checked then.
  task automatic svc_independent(int k, bit with_monitor, int cycles_low);
    /* verilator no_inline_task */
    int accepted;
    int more;
    int first;
    int steps;
    string what;
    what = $sformatf("independent, instance %0d, %s, pulse of %0d cycles", k,
                     pick(with_monitor, "monitor on", "monitor off"), cycles_low);
    info(what);

    // Let monitor frames queue on the running lane before the stall
    if (with_monitor) begin
      monitor(k, 1, 32);
      repeat (2 * 32 * tgr_agg_pkg::BLOCK_CYCLES) @(negedge clk);
    end
    lane_hold(k, 1);
    repeat (SVC_SETTLE_CYCLES) @(negedge clk);
    first = boards[k].readback_log.size();
    svc_written_first = svc_written.size();
    svc_fill(k, accepted);

    // Take single blocks until the lane register offers a frame of the instance
    steps = 0;
    while (!lane_offers_service(k) && steps < SVC_STEP_LIMIT) begin
      lane_take_one(k);
      lane_settle(k);
      svc_fill(k, more);
      accepted += more;
      steps++;
    end
    check(lane_offers_service(k), $sformatf("%s: lane %0d offers no service block", what, k));
    if (with_monitor) monitor(k, 0);
    svc_fill(k, more);
    accepted += more;
    svc_pulse(k, cycles_low);
    lane_hold(k, 0);
    repeat (20 * SVC_SETTLE_CYCLES) @(negedge clk);
    svc_judge(k, what, held_frames_bound(FORCE_INDEPENDENT, 0), first, accepted, !with_monitor,
              !with_monitor);
  endtask

  // Independent mode with a backlog of monitor frames
  // In instance PRBS mode every PRBS block taken is a slot and no service
  // frame leaves, so monitor frames fill the queue. After PRBS mode ends
  // behind the stalled lane, single takes bring the first of them to the
  // lane register, with the next two in the input stage and the instance
  // lane.
  task automatic svc_backlog(int k, int cycles_low);
    /* verilator no_inline_task */
    int accepted;
    int first;
    int steps;
    string what;
    what = $sformatf("independent, instance %0d, monitor backlog from PRBS mode, pulse of %0d cycles",
                     k, cycles_low);
    info(what);

    // Build the backlog on the running lane
    monitor(k, 1, SVC_MONITOR_PERIOD);
    inst_write(k, REG_LANE_CTRL, SVC_LANE_PRBS_MONITOR);
    repeat ((SVC_QUEUE_FRAMES + 2) * SVC_MONITOR_PERIOD * tgr_agg_pkg::BLOCK_CYCLES) @(negedge clk);
    lane_hold(k, 1);
    repeat (SVC_SETTLE_CYCLES) @(negedge clk);
    inst_write(k, REG_LANE_CTRL, SVC_LANE_MONITOR);
    first = boards[k].readback_log.size();
    svc_written_first = svc_written.size();

    // Take single blocks until the lane register offers a monitor frame
    steps = 0;
    while (!lane_offers_service(k) && steps < SVC_STEP_LIMIT) begin
      lane_take_one(k);
      lane_settle(k);
      steps++;
    end
    check(lane_offers_service(k), $sformatf("%s: lane %0d offers no service block after %0d takes",
                                            what, k, steps));
    svc_fill(k, accepted);
    monitor(k, 0);
    svc_pulse(k, cycles_low);
    lane_hold(k, 0);
    repeat (20 * SVC_SETTLE_CYCLES) @(negedge clk);
    svc_judge(k, what, held_frames_bound(FORCE_INDEPENDENT, 0), first, accepted, 0, 1);
  endtask

  // Enter with lane k stalled behind the last scrambled frame of instance k
  // MODE is written while instance k still offers a frame behind the two
  // blocks of its stalled lane. Lane k then takes those two, so the level of
  // the instance turns raw at the block choice right after that frame, and
  // its raw frames queue behind it while Enter waits for lane k. Lane k is
  // below N.
  task automatic svc_enter(int k, int lanes, int cycles_low);
    /* verilator no_inline_task */
    agg_status_t status;
    int accepted;
    int more;
    int first;
    int steps;
    int bound;
    string what;
    what = $sformatf("Enter toward N = %0d, instance %0d, pulse of %0d cycles", lanes, k,
                     cycles_low);
    info(what);
    if (mode_lanes != 0) change_mode(0);
    lane_hold(k, 1);
    repeat (SVC_SETTLE_CYCLES) @(negedge clk);
    first = boards[k].readback_log.size();
    svc_written_first = svc_written.size();
    svc_fill(k, accepted);

    // Bring frames of the instance to the lane register, the input stage and its port
    steps = 0;
    while (!lane_offers_service(k) && steps < SVC_STEP_LIMIT) begin
      lane_take_one(k);
      lane_settle(k);
      svc_fill(k, more);
      accepted += more;
      steps++;
    end
    check(lane_offers_service(k) && probe_valid[k] && !probe_ready[k] && !probe_raw[k], $sformatf(
          "%s: lane %0d offers no service block, or instance %0d offers no scrambled block behind it",
          what, k, k));

    // Ask for bonding, then let the lane take the two blocks ahead of the offered frame
    set_mode(lanes);
    repeat (SVC_SETTLE_CYCLES) @(negedge clk);
    check(probe_raw_req[k] && !probe_raw[k] && probe_valid[k], $sformatf(
          "%s: raw request %0d, level %0d, block offered %0d at instance %0d after the MODE write",
          what, probe_raw_req[k], probe_raw[k], probe_valid[k], k));
    for (int step = 0; step < 2; step++) begin
      lane_take_one(k);
      lane_settle(k);
    end
    check(lane_offers_service(k) && probe_raw[k], $sformatf(
          "%s: lane %0d offers no service block, or instance %0d is not raw, after two takes", what,
          k, k));
    svc_fill(k, more);
    accepted += more;
    read_status(status);
    check(status.change && !status.bonded, $sformatf(
          "%s: STATUS bonded %0d change %0d before the register-file reset, expected Enter running",
          what, status.bonded, status.change));
    bound = held_frames_bound(FORCE_ENTER, 0);
    svc_pulse(k, cycles_low);
    check(models[k].reset_bound == bound, $sformatf(
          "%s: the model took the bound %0d, expected %0d", what, models[k].reset_bound, bound));

    // MODE reads 0 after the reset, so a Leave follows the Enter
    mode_lanes = 0;
    mode_prbs  = 0;
    drain_events();
    wait_mode();
    repeat (4 * SVC_SETTLE_CYCLES) @(negedge clk);
    svc_judge(k, what, bound, first, accepted, 1, 1);
  endtask

  function automatic int svc_resize_target(int lanes);
    return lanes == 4 ? 2 : 4;
  endfunction

  function automatic string svc_step_text(svc_step_e step, int lanes);
    case (step)
      SVC_RESIZE: return $sformatf(", Resize toward N = %0d running", svc_resize_target(lanes));
      SVC_LEAVE: return ", Leave running";
      SVC_PRBS_ON: return ", PRBS on running";
      SVC_PRBS_MODE: return ", PRBS mode";
      SVC_PRBS_OFF: return ", PRBS off running";
      default: return "";
    endcase
  endfunction

  // Bonded mode: fill the instance lane, the input stage, the source FIFO and the lanes
  // A step is started after the fill with the lanes still stalled, so the
  // round that would end it is never offered before the reset.
  task automatic svc_bonded(int k, int lanes, bit with_monitor, svc_step_e step, int cycles_low);
    /* verilator no_inline_task */
    agg_status_t status;
    int accepted;
    int more;
    int first;
    int bound;
    bit prbs;
    bit offers;
    force_e state;
    string what;
    what = $sformatf("bonded N = %0d, instance %0d, %s%s, pulse of %0d cycles", lanes, k,
                     pick(with_monitor, "monitor on", "monitor off"), svc_step_text(step, lanes),
                     cycles_low);
    info(what);
    prbs = step inside {SVC_PRBS_MODE, SVC_PRBS_OFF};
    change_mode(lanes, prbs);
    for (int l = 0; l < lanes; l++) lane_hold(l, 1);
    repeat (SVC_SETTLE_CYCLES) @(negedge clk);

    // Raw slots pass while the lanes are stalled, so monitor frames fill the FIFO
    if (with_monitor) begin
      monitor(k, 1, SVC_MONITOR_PERIOD);
      repeat (5 * SVC_MONITOR_PERIOD * tgr_agg_pkg::BLOCK_CYCLES) @(negedge clk);
    end
    first = boards[k].readback_log.size();
    svc_written_first = svc_written.size();
    svc_fill(k, accepted);
    svc_release_one_cycle(lanes);
    svc_fill(k, more);
    accepted += more;
    if (with_monitor) monitor(k, 0);

    // Check the round that the stalled lanes offer
    offers = 1;
    for (int l = 0; l < lanes; l++) begin
      if (prbs) offers &= lane_valid[l] && lane_block[l][1:0] == SYNC_DATA;
      else offers &= lane_offers_service(l);
    end
    check(offers, $sformatf("%s: the stalled lanes offer no %s round", what,
                            pick(prbs, "PRBS", "frame")));

    // Start the step with the lanes stalled
    state = prbs ? FORCE_PRBS : FORCE_BONDED;
    case (step)
      SVC_RESIZE: begin
        set_mode(svc_resize_target(lanes));
        state = FORCE_RESIZE;
      end
      SVC_LEAVE: begin
        set_mode(0);
        state = FORCE_LEAVE;
      end
      SVC_PRBS_ON: begin
        set_mode(lanes, 1);
        state = FORCE_PRBS_ON;
      end
      SVC_PRBS_OFF: begin
        set_mode(lanes, 0);
        state = FORCE_PRBS_OFF;
      end
      default: ;
    endcase
    if (!(step inside {SVC_NO_STEP, SVC_PRBS_MODE})) begin
      repeat (SVC_SETTLE_CYCLES) @(negedge clk);
      read_status(status);
      check(status.change, $sformatf("%s: STATUS shows no step running before the reset", what));
    end
    bound = held_frames_bound(state, lanes);
    svc_fill(k, more);
    accepted += more;
    svc_pulse(k, cycles_low);
    check(models[k].reset_bound == bound, $sformatf(
          "%s: the model took the bound %0d, expected %0d", what, models[k].reset_bound, bound));

    // MODE reads 0 after the reset, so a Leave drains the source FIFOs
    mode_lanes = 0;
    mode_prbs  = 0;
    drain_events();
    wait_mode();
    repeat (4 * SVC_SETTLE_CYCLES) @(negedge clk);
    svc_judge(k, what, bound, first, accepted, !with_monitor, 1);
  endtask

  // Recovery toward bonded mode with every lane held
  // The held lanes keep the marker round of count 0 from going, so the
  // recovery still runs at the register-file reset while the raw frames of
  // the instance wait in its lane, its input stage and its source FIFO.
  task automatic svc_recovery(int k, int lanes, int agg_cycles_low, int cycles_low);
    /* verilator no_inline_task */
    agg_status_t status;
    int accepted;
    int first;
    int polls;
    int bound;
    longint unsigned taken[LANES];
    string what;
    what = $sformatf("recovery toward bonded N = %0d, instance %0d, tgr_agg reset of %0d cycles, pulse of %0d cycles",
                     lanes, k, agg_cycles_low, cycles_low);
    info(what);
    if (mode_lanes != lanes) change_mode(lanes);
    for (int l = 0; l < LANES; l++) lane_hold(l, 1);
    repeat (SVC_SETTLE_CYCLES) @(negedge clk);

    // Reset tgr_agg with the lanes stalled
    for (int l = 0; l < LANES; l++) taken[l] = lane_blocks(l);
    @(negedge clk);
    agg_rst_n = 0;
    repeat (agg_cycles_low) @(negedge clk);
    lanes_may_run();
    agg_rst_n = 1;

    // Wait until every level shows raw
    polls = 0;
    read_status(status);
    while (status.raw != 4'hF && polls < SVC_POLL_LIMIT) begin
      repeat (SVC_SETTLE_CYCLES) @(negedge clk);
      read_status(status);
      polls++;
    end
    check(status.raw == 4'hF, $sformatf("%s: STATUS.RAW %b after %0d polls", what, status.raw,
                                        polls));
    first = boards[k].readback_log.size();
    svc_written_first = svc_written.size();
    svc_fill(k, accepted);

    // Check that the recovery still runs before the register-file reset
    read_status(status);
    info($sformatf(
         "STATUS before the register-file reset: bonded %0d change %0d raw %b lanes on %b",
         status.bonded, status.change, status.raw, status.lane_on));
    check(status.change && !status.bonded && status.raw == 4'hF && status.lane_on == 4'hF,
          $sformatf("%s: the recovery no longer runs before the register-file reset", what));
    for (int l = 0; l < LANES; l++) begin
      check(lane_blocks(l) == taken[l], $sformatf(
            "%s: lane %0d took %0d blocks while stalled", what, l, lane_blocks(l) - taken[l]));
    end
    bound = held_frames_bound(FORCE_RECOVERY_BONDED, lanes);
    svc_pulse(k, cycles_low);
    check(models[k].reset_bound == bound, $sformatf(
          "%s: the model took the bound %0d, expected %0d", what, models[k].reset_bound, bound));

    // MODE reads 0 after the reset, so a Leave follows the recovery
    mode_lanes = 0;
    mode_prbs  = 0;
    drain_events();
    wait_mode();
    repeat (4 * SVC_SETTLE_CYCLES) @(negedge clk);
    svc_judge(k, what, bound, first, accepted, 1, 1);
  endtask

  task automatic test_svc_recovery();
    /* verilator no_inline_task */
    allow_capacity_skip = 1;
    start_up(int'(urange(LAT_MIN, 80)), int'(urange(1, WIN_MAX)), 0);
    for (int j = 0; j < INSTANCES; j++) g_enable(j, 0);
    run_quiet(20);

    // Recovery toward each N
    svc_recovery(int'(urange(0, INSTANCES - 1)), 4, int'(urange(1, 5)), 1);
    svc_recovery(int'(urange(0, INSTANCES - 1)), 4, int'(urange(1, 5)), 4);
    svc_recovery(int'(urange(0, INSTANCES - 1)), 2, int'(urange(1, 5)), 2);
    svc_recovery(int'(urange(0, INSTANCES - 1)), 1, int'(urange(1, 5)), 1);

    // Events and counters after the resets
    for (int j = 0; j < INSTANCES; j++) g_enable(j, 1);
    u_fast_cmd.random_triggers = 1;
    run_quiet(200);
    drain_events();
    foreach (svc_cases[i]) begin
      info($sformatf("case %0d, %s: %0d of at most %0d frames survived%s", i, svc_cases[i].what,
                     svc_cases[i].survived, svc_cases[i].bound, svc_cases[i].held < 0 ? "" :
                     $sformatf(", %0d had left the queue", svc_cases[i].held)));
    end
    for (int j = 0; j < INSTANCES; j++) check_counters(j);
    check_agg_counters(0);
  endtask

  // Standalone instance 0 in raw mode, with its lane held or free
  // Its READBACK writes and its register-file reset come one cycle after
  // those of chip instance 0, so the READBACK of ID after the reset reaches
  // both. A held raw lane keeps at most two frames, and every frame it has
  // taken from the queue is still sent.
  task automatic svc_standalone(int frames, bit held, int cycles_low);
    /* verilator no_inline_task */
    int board;
    int start;
    int survived;
    int expected;
    bit error;
    logic [11:0] addr;
    logic [11:0] written[$];
    string what;
    board = INSTANCES;
    expected = held ? (frames < LANE_FRAMES_RAW ? frames : LANE_FRAMES_RAW) : 0;
    what = $sformatf("standalone instance 0 in raw mode, lane %s, %0d frames, pulse of %0d cycles",
                     pick(held, "held", "free"), frames, cycles_low);
    info(what);
    ref_raw_ready[0] = !held;
    repeat (SVC_SETTLE_CYCLES) @(negedge clk);

    // Queue the frames, far enough apart for a free lane to send each
    for (int i = 0; i < frames; i++) begin
      addr = READABLE_REGS[1+i%($size(READABLE_REGS)-1)];
      u_apb.write({3'(0), REG_READBACK}, 32'(addr), error);
      check(!error, $sformatf("%s: chip instance 0 refused READBACK %0d", what, i));
      written.push_back(addr);
      repeat (SVC_SETTLE_CYCLES) @(negedge clk);
    end
    check(ref_lane_raw[0] && ref_lane_valid[0] == held, $sformatf(
          "%s: raw level %0d, block offered %0d before the reset", what, ref_lane_raw[0],
          ref_lane_valid[0]));

    // Reset the register files and free the lane
    start = boards[board].readback_log.size();
    svc_pulse(0, cycles_low);
    repeat (2) @(negedge clk);
    check(models[board].reset_raw && models[board].reset_bound == LANE_FRAMES_RAW, $sformatf(
          "%s: the model took raw level %0d and bound %0d", what, models[board].reset_raw,
          models[board].reset_bound));
    if (!held) begin
      check(!models[board].reset_open, $sformatf(
            "%s: the model still waits for old frames with no block offered after the reset",
            what));
    end
    ref_raw_ready[0] = 1;
    repeat (10 * SVC_SETTLE_CYCLES) @(negedge clk);

    // Compare the frames after the reset with those written
    survived = boards[board].readback_log.size() - start - 1;
    check(survived >= 0 && boards[board].readback_log[$].addr == 16'(REG_ID), $sformatf(
          "%s: the READBACK queued after the reset did not arrive last", what));
    for (int i = 0; i < survived && i < written.size(); i++) begin
      check(boards[board].readback_log[start+i].addr == 16'(written[i]), $sformatf(
            "%s: frame %0d after the reset reads 0x%03h, expected the frame of 0x%03h", what, i,
            boards[board].readback_log[start+i].addr, written[i]));
    end
    check(survived == expected, $sformatf(
          "%s: %0d frames from before the reset arrived, expected %0d", what, survived, expected));
    info($sformatf("%s: %0d frames from before the reset arrived, expected %0d, bound %0d", what,
                   survived, expected, LANE_FRAMES_RAW));
    svc_cases.push_back('{what, LANE_FRAMES_RAW, expected, survived});
  endtask

  task automatic test_svc_standalone();
    /* verilator no_inline_task */
    ref_raw_mode[0] = 1;
    board_active[INSTANCES] = 1;
    g_reference[0].u_ref_rx.enable = 1;
    start_up(int'(urange(LAT_MIN, 80)), int'(urange(1, WIN_MAX)), 0);
    for (int j = 0; j < INSTANCES; j++) g_enable(j, 0);
    run_quiet(20);

    // Held lane with a full queue, with a single frame, then a free lane
    svc_standalone(6, 1, 1);
    svc_standalone(6, 1, 3);
    svc_standalone(1, 1, 2);
    svc_standalone(3, 0, 1);

    // Events and counters after the resets
    for (int j = 0; j < INSTANCES; j++) g_enable(j, 1);
    u_fast_cmd.random_triggers = 1;
    run_quiet(200);
    drain_events();
    foreach (svc_cases[i]) begin
      info($sformatf("case %0d, %s: %0d frames survived, %0d expected, bound %0d", i,
                     svc_cases[i].what, svc_cases[i].survived, svc_cases[i].held,
                     svc_cases[i].bound));
    end
    for (int j = 0; j < INSTANCES; j++) check_counters(j);
  endtask

  task automatic test_svc_reset();
    /* verilator no_inline_task */
    int k;
    allow_capacity_skip = 1;
    start_up(int'(urange(LAT_MIN, 80)), int'(urange(1, WIN_MAX)), 0);
    for (int j = 0; j < INSTANCES; j++) g_enable(j, 0);
    run_quiet(20);

    // Reset in independent mode, the last after a monitor backlog
    k = int'(urange(0, INSTANCES - 1));
    svc_independent(k, 0, 1);
    svc_independent((k + 1) % INSTANCES, 0, 5);
    svc_independent((k + 2) % INSTANCES, 1, 1);
    svc_backlog((k + 3) % INSTANCES, 2);
    run_quiet(20);

    // Reset during Enter with a stalled lane below N
    svc_enter(int'(urange(0, INSTANCES - 1)), 4, 1);
    svc_enter(int'(urange(0, 1)), 2, 3);
    svc_enter(0, 1, 1);

    // Reset bonded at every N, in PRBS mode and with a step running
    svc_bonded(int'(urange(0, INSTANCES - 1)), 1, 0, SVC_NO_STEP, 1);
    svc_bonded(int'(urange(0, INSTANCES - 1)), 2, 0, SVC_NO_STEP, 4);
    svc_bonded(int'(urange(0, INSTANCES - 1)), 4, 0, SVC_NO_STEP, 1);
    svc_bonded(int'(urange(0, INSTANCES - 1)), 2, 1, SVC_NO_STEP, 3);
    svc_bonded(int'(urange(0, INSTANCES - 1)), 4, 0, SVC_PRBS_MODE, 1);
    svc_bonded(int'(urange(0, INSTANCES - 1)), 1, 0, SVC_PRBS_MODE, 2);
    svc_bonded(int'(urange(0, INSTANCES - 1)), 2, 0, SVC_RESIZE, 1);
    svc_bonded(int'(urange(0, INSTANCES - 1)), 4, 0, SVC_RESIZE, 2);
    svc_bonded(int'(urange(0, INSTANCES - 1)), 4, 0, SVC_LEAVE, 1);
    svc_bonded(int'(urange(0, INSTANCES - 1)), 2, 0, SVC_LEAVE, 3);
    svc_bonded(int'(urange(0, INSTANCES - 1)), 4, 0, SVC_PRBS_ON, 1);
    svc_bonded(int'(urange(0, INSTANCES - 1)), 2, 0, SVC_PRBS_OFF, 2);
    svc_bonded(int'(urange(0, INSTANCES - 1)), 4, 0, SVC_PRBS_OFF, 1);

    // Events and counters after the resets
    for (int j = 0; j < INSTANCES; j++) g_enable(j, 1);
    u_fast_cmd.random_triggers = 1;
    run_quiet(200);
    drain_events();
    foreach (svc_cases[i]) begin
      info($sformatf("case %0d, %s: %0d of at most %0d frames survived%s", i, svc_cases[i].what,
                     svc_cases[i].survived, svc_cases[i].bound, svc_cases[i].held < 0 ? "" :
                     $sformatf(", %0d had left the queue", svc_cases[i].held)));
    end
    for (int j = 0; j < INSTANCES; j++) check_counters(j);
    check_agg_counters(0);
  endtask
