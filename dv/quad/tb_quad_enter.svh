// Enter with a stalled lane

  localparam int ENTER_POLLS = 24;
  localparam int ENTER_POLL_GAP = 4 * tgr_agg_pkg::BLOCK_CYCLES;
  localparam int ENTER_END_POLLS = 400;

  // Frames of one instance that Enter can hold: the frame in the lane
  // register, then the instance lane, the input stage, the source FIFO and
  // one taken from the FIFO heads.
  localparam int HELD_ENTER = 1 + 2 + 2 + tgr_agg_pkg::SRC_DEPTH + 1;

  // Outcome of one trial
  typedef struct {
    string what;
    int survived;
    int bound;
    logic [31:0] status_stall;
    logic [31:0] status_end;
    logic [LANES-1:0] valid_at_end;
    logic [LANES-1:0] off_offers;
    longint unsigned bad_reads;
  } enter_trial_t;

  enter_trial_t enter_trials[$];

  // Lane watch of the running trial
  bit enter_watch = 0;
  int enter_lanes = 0;
  bit enter_bonded = 0;
  bit enter_left = 0;
  longint unsigned enter_start_cycle = 0;
  logic [LANES-1:0] enter_off_offers = '0;
  longint unsigned enter_off_cycle = 0;
  longint unsigned enter_marker_count[LANES];
  logic [63:0] enter_markers[LANES][$];
  int enter_held_lane = -1;
  longint unsigned enter_held_services = 0;
  bit enter_held_taken = 0;
  longint unsigned enter_held_cycle = 0;

  // STATUS reads of the running trial
  longint unsigned enter_status_reads = 0;
  longint unsigned enter_status_bad = 0;
  string enter_status_first_bad = "";
  bit enter_status_done = 0;
  logic [31:0] enter_status_end = '0;
  logic [LANES-1:0] enter_status_valid = '0;
  longint unsigned enter_status_cycle = 0;

  function automatic string status_text(logic [31:0] value);
    agg_status_t status;
    status = decode_status(value);
    return $sformatf("bonded %0d lanes code %0d change %0d raw %b lanes on %b", status.bonded,
                     status.lanes_code, status.change, status.raw, status.lane_on);
  endfunction

  function automatic logic [63:0] lane_last_marker(int l);
    case (l)
      0: return g_lane[0].u_lane.last_marker;
      1: return g_lane[1].u_lane.last_marker;
      2: return g_lane[2].u_lane.last_marker;
      default: return g_lane[3].u_lane.last_marker;
    endcase
  endfunction

  // Payload of the block a lane offers, read with the lane history
  function automatic logic [63:0] lane_offer_payload(int l, output block_kind_e kind);
    logic [SCRAMBLER_BITS-1:0] history;
    logic [63:0] payload;
    case (l)
      0: history = g_lane[0].u_lane.history;
      1: history = g_lane[1].u_lane.history;
      2: history = g_lane[2].u_lane.history;
      default: history = g_lane[3].u_lane.history;
    endcase
    payload = descramble(history, lane_block[l][65:2]);
    kind = block_kind({payload, lane_block[l][1:0]});
    return payload;
  endfunction

  function automatic void enter_arm(int lanes);
    enter_watch = 1;
    enter_lanes = lanes;
    enter_bonded = 0;
    enter_left = 0;
    enter_off_offers = '0;
    enter_held_lane = -1;
    enter_held_taken = 0;
    enter_status_reads = 0;
    enter_status_bad = 0;
    enter_status_first_bad = "";
    enter_status_done = 0;
    enter_status_end = '0;
    enter_status_valid = '0;
    for (int l = 0; l < LANES; l++) begin
      enter_marker_count[l] = lane_kind_count(l, KIND_MARKER);
      enter_markers[l].delete();
    end
  endfunction

  // Follow the lanes between the falling edges, where the offers hold still
  // The first marker round of the group starts bonded mode and the first
  // last marker round ends it, both read from the offers on lane 0. In
  // between, a lane outside the group must offer nothing. The last marker
  // round is found before the off lanes are checked, because a lane may
  // come on in the cycle in which that round is offered.
  always @(negedge clk) begin
    logic [63:0] payload;
    block_kind_e kind;
    if (enter_watch) begin

      // Note the markers each lane took
      for (int l = 0; l < LANES; l++) begin
        if (lane_kind_count(l, KIND_MARKER) != enter_marker_count[l]) begin
          enter_marker_count[l] = lane_kind_count(l, KIND_MARKER);
          enter_markers[l].push_back(lane_last_marker(l));
        end
      end

      // Note when the held lane takes the frame it held at the MODE write
      if (enter_held_lane >= 0 && !enter_held_taken &&
          lane_kind_count(enter_held_lane, KIND_SERVICE) != enter_held_services) begin
        enter_held_taken = 1;
        enter_held_cycle = cycle;
      end

      // Find the first and the last marker round on lane 0
      if (lane_valid[0]) begin
        payload = lane_offer_payload(0, kind);
        if (kind == KIND_MARKER && !payload[tgr_agg_pkg::MARKER_LAST_BIT] && !enter_bonded) begin
          enter_bonded = 1;
          enter_start_cycle = cycle;
        end
        if (kind == KIND_MARKER && payload[tgr_agg_pkg::MARKER_LAST_BIT] && enter_bonded) begin
          enter_left = 1;
        end
      end

      // Check the lanes outside the group
      if (enter_bonded && !enter_left) begin
        for (int l = enter_lanes; l < LANES; l++) begin
          if (lane_valid[l] && !enter_off_offers[l]) begin
            if (enter_off_offers == '0) enter_off_cycle = cycle;
            enter_off_offers[l] = 1;
          end
        end
      end
    end
  end

  // Compare every STATUS read with the lane offers of its cycle
  // The first read from the cycle in which the first marker round of the
  // group is offered, or the first that shows bonded mode with no step
  // running, is kept as the STATUS at the end of Enter.
  always @(posedge clk) begin
    agg_status_t status;
    if (enter_watch && presetn && psel && penable && pready && !pwrite &&
        paddr[14:12] == SELECT_AGG && paddr[11:0] == tgr_agg_pkg::AGG_REG_STATUS && !pslverr) begin
      status = decode_status(prdata);
      enter_status_reads++;
      if (!enter_status_done && (enter_bonded || (status.bonded && !status.change))) begin
        enter_status_done = 1;
        enter_status_end = prdata;
        enter_status_valid = lane_valid;
        enter_status_cycle = cycle;
      end
      if (status.bonded && !status.change) begin
        if ((lane_valid & ~status.lane_on) != '0) begin
          if (enter_status_bad == 0) begin
            enter_status_first_bad = $sformatf(
                "STATUS %s read in cycle %0d while lanes %b offer blocks", status_text(prdata),
                cycle, lane_valid);
          end
          enter_status_bad++;
        end
      end
    end
  end

  // Read STATUS a number of times while lane k holds the frame from before the MODE write
  // The round that ends Enter needs a block on every lane of the group
  // once no independent lane has one left, so Enter runs while the frame
  // is offered, whichever lane holds it.
  task automatic enter_poll(string what, int k, int polls, output logic [31:0] last);
    /* verilator no_inline_task */
    agg_status_t status;
    logic [31:0] value;
    logic [31:0] first_bad;
    int bad;
    int dropped;
    bad = 0;
    dropped = 0;
    first_bad = '0;
    for (int i = 0; i < polls; i++) begin
      repeat (ENTER_POLL_GAP) @(negedge clk);
      agg_read(tgr_agg_pkg::AGG_REG_STATUS, value);
      status = decode_status(value);
      if (!(status.change && !status.bonded && status.lane_on == 4'hF)) begin
        if (bad == 0) first_bad = value;
        bad++;
      end
      if (!lane_valid[k]) dropped++;
      last = value;
    end
    check(bad == 0, $sformatf(
          "%s: %0d of %0d STATUS reads show no Enter running while lane %0d still offers its frame from before the MODE write, first: %s",
          what, bad, polls, k, status_text(first_bad)));
    check(dropped == 0, $sformatf("%s: held lane %0d offered nothing at %0d of %0d reads", what,
                                  k, dropped, polls));
  endtask

  // Markers of the trial: the round of count 0 on the group, none with last clear outside it
  function automatic void enter_check_markers(string what, int lanes);
    logic [63:0] marker;
    for (int l = 0; l < LANES; l++) begin
      if (l < lanes) begin
        check(enter_markers[l].size() > 0, $sformatf("%s: lane %0d took no marker", what, l));
        if (enter_markers[l].size() == 0) continue;
        marker = enter_markers[l][0];
        check(!marker[tgr_agg_pkg::MARKER_LAST_BIT] &&
                  marker[tgr_agg_pkg::MARKER_COUNT_LSB+:tgr_agg_pkg::MARKER_COUNT_W] == 0 &&
                  int'(marker[tgr_agg_pkg::MARKER_LANE_LSB+:2]) == l &&
                  int'(marker[tgr_agg_pkg::MARKER_LANES_LSB+:2]) == lanes_code(lanes),
              $sformatf(
              "%s: first marker on lane %0d has last %0d count %0d lane %0d lanes code %0d, expected last 0 count 0 lane %0d lanes code %0d",
              what,
              l,
              marker[tgr_agg_pkg::MARKER_LAST_BIT],
              marker[tgr_agg_pkg::MARKER_COUNT_LSB+:tgr_agg_pkg::MARKER_COUNT_W],
              marker[tgr_agg_pkg::MARKER_LANE_LSB+:2],
              marker[tgr_agg_pkg::MARKER_LANES_LSB+:2],
              l,
              lanes_code(lanes)
              ));
      end else begin
        foreach (enter_markers[l][i]) begin
          marker = enter_markers[l][i];
          check(marker[tgr_agg_pkg::MARKER_LAST_BIT], $sformatf(
                "%s: lane %0d outside the group took a marker with last clear, count %0d", what,
                l, marker[tgr_agg_pkg::MARKER_COUNT_LSB+:tgr_agg_pkg::MARKER_COUNT_W]));
        end
      end
    end
  endfunction

  // One trial: Enter toward N lanes with lane k held on the last scrambled frame of instance k
  task automatic enter_trial(int lanes, int k, bit with_reset);
    /* verilator no_inline_task */
    logic [31:0] status_stall;
    logic [31:0] value;
    logic [63:0] payload;
    block_kind_e kind;
    logic [11:0] held_addr;
    longint unsigned services_before;
    int accepted;
    int more;
    int first;
    int steps;
    int index;
    int survived;
    int expected;
    int polls;
    string what;
    string taken_text;
    enter_trial_t outcome;
    what = $sformatf("Enter toward N = %0d, lane %0d held%s", lanes, k,
                     pick(with_reset, ", register-file reset", ""));
    info(what);

    // Restart tgr_agg so that the first marker round of the trial carries count 0
    agg_reset_pulse(int'(urange(1, 5)), 0);
    repeat (SVC_SETTLE_CYCLES) @(negedge clk);

    // Hold lane k while it offers a frame of instance k
    lane_hold(k, 1);
    repeat (SVC_SETTLE_CYCLES) @(negedge clk);
    first = boards[k].readback_log.size();
    svc_written_first = svc_written.size();
    services_before = lane_kind_count(k, KIND_SERVICE);
    svc_fill(k, accepted);
    steps = 0;
    while (!lane_offers_service(k) && steps < SVC_STEP_LIMIT) begin
      lane_take_one(k);
      lane_settle(k);
      svc_fill(k, more);
      accepted += more;
      steps++;
    end
    svc_fill(k, more);
    accepted += more;
    check(lane_offers_service(k) && probe_valid[k] && !probe_ready[k], $sformatf(
          "%s: lane %0d offers service %0d, instance %0d offers %0d ready %0d before the MODE write",
          what, k, lane_offers_service(k), k, probe_valid[k], probe_ready[k]));

    // Ask for bonded mode and let lane k take the two blocks ahead of the instance's frame
    enter_arm(lanes);
    set_mode(lanes);
    lane_take_one(k);
    lane_take_one(k);
    lane_settle(k);
    check(lane_offers_service(k), $sformatf(
          "%s: lane %0d offers no service frame after taking two blocks", what, k));
    payload = lane_offer_payload(k, kind);
    held_addr = payload[27:16];
    index = svc_written_first + int'(lane_kind_count(k, KIND_SERVICE) - services_before);
    check(index < svc_written.size() && held_addr == svc_written[index], $sformatf(
          "%s: lane %0d holds the frame of 0x%03h, the next one written is that of 0x%03h", what,
          k, held_addr, index < svc_written.size() ? svc_written[index] : 12'h0));
    enter_held_services = lane_kind_count(k, KIND_SERVICE);
    enter_held_lane = k;
    enter_poll(what, k, ENTER_POLLS, status_stall);
    check(decode_status(status_stall).raw == 4'hF, $sformatf(
          "%s: STATUS %s, not every level shows raw while lane %0d holds its frame", what,
          status_text(status_stall), k));
    info($sformatf("%s: lane %0d holds the frame of 0x%03h, STATUS %s", what, k, held_addr,
                   status_text(status_stall)));

    // Stall the group for the reset, and keep the queue of instance k full
    // The lanes of the group other than lane k take one round, so that a
    // group already sending would offer a round of frames at the reset.
    if (with_reset) begin
      for (int l = 0; l < lanes; l++) lane_hold(l, 1);
    end
    repeat (SVC_SETTLE_CYCLES) @(negedge clk);
    svc_fill(k, more);
    accepted += more;
    if (with_reset) begin
      @(posedge clk);
      for (int l = 0; l < lanes; l++) lane_hold(l, l == k);
      @(posedge clk);
      for (int l = 0; l < lanes; l++) lane_hold(l, 1);
      repeat (SVC_SETTLE_CYCLES) @(negedge clk);
      svc_fill(k, more);
      accepted += more;
    end
    enter_poll(what, k, 2, status_stall);
    info($sformatf("%s: %0d READBACK writes taken by instance %0d, STATUS %s", what, accepted, k,
                   status_text(status_stall)));
    if (with_reset) begin
      svc_pulse(k, int'(urange(1, 4)));
      mode_lanes = 0;
      mode_prbs  = 0;
    end

    // Release the lanes and read STATUS until the first marker round of the group is offered
    for (int l = 0; l < LANES; l++) lane_hold(l, 0);
    polls = 0;
    while (!enter_bonded && polls < ENTER_END_POLLS) begin
      agg_read(tgr_agg_pkg::AGG_REG_STATUS, value);
      polls++;
    end
    agg_read(tgr_agg_pkg::AGG_REG_STATUS, value);

    // Let the modes settle
    if (!with_reset) begin
      wait_mode();
      repeat (4 * SVC_SETTLE_CYCLES) @(negedge clk);
      set_mode(0);
    end
    drain_events();
    wait_mode();
    repeat (4 * SVC_SETTLE_CYCLES) @(negedge clk);
    enter_watch = 0;

    // Judge the lanes and STATUS
    check(enter_bonded, $sformatf("%s: no marker round of the group offered on lane 0", what));
    taken_text = pick(enter_held_taken, $sformatf("in cycle %0d", enter_held_cycle), "never");
    check(enter_held_taken && enter_held_cycle <= enter_start_cycle, $sformatf(
          "%s: the first marker round of the group was offered in cycle %0d, lane %0d took the frame it held %s",
          what, enter_start_cycle, k, taken_text));
    check(enter_off_offers == '0, $sformatf(
          "%s: lanes %b outside the group offered blocks in bonded mode, from cycle %0d, bonded from cycle %0d",
          what, enter_off_offers, enter_off_cycle, enter_start_cycle));
    check(enter_status_bad == 0, $sformatf(
          "%s: %0d of %0d STATUS reads show bonded mode while a lane that is off offers a block, first: %s",
          what, enter_status_bad, enter_status_reads, enter_status_first_bad));
    enter_check_markers(what, lanes);

    // Judge the frames of instance k
    survived = -1;
    if (with_reset) begin
      svc_judge(k, what, HELD_ENTER, first, accepted, 1);
      survived = svc_cases[$].survived;
      check(boards[k].readback_log.size() > svc_delivered_at_reset &&
                boards[k].readback_log[svc_delivered_at_reset].addr == 16'(held_addr), $sformatf(
            "%s: the frame of 0x%03h that lane %0d held is not the first to arrive after the reset",
            what, held_addr, k));
    end else begin
      expected = svc_written.size() - svc_written_first;
      check(boards[k].readback_log.size() - first == expected, $sformatf(
            "%s: %0d readback frames arrived, %0d were written", what,
            boards[k].readback_log.size() - first, expected));
      for (int i = 0; i < expected && first + i < boards[k].readback_log.size(); i++) begin
        check(boards[k].readback_log[first+i].addr == 16'(svc_written[svc_written_first+i]),
              $sformatf("%s: readback frame %0d reads 0x%03h, expected 0x%03h", what, i,
                        boards[k].readback_log[first+i].addr, svc_written[svc_written_first+i]));
      end
      info($sformatf("%s: %0d of %0d readback frames arrived in order", what,
                     boards[k].readback_log.size() - first, expected));
    end

    // Report the trial
    outcome = '{
        what: what,
        survived: survived,
        bound: with_reset ? HELD_ENTER : -1,
        status_stall: status_stall,
        status_end: enter_status_end,
        valid_at_end: enter_status_valid,
        off_offers: enter_off_offers,
        bad_reads: enter_status_bad
    };
    enter_trials.push_back(outcome);
    info($sformatf(
         "%s: first marker round offered in cycle %0d, held frame taken in cycle %0d, STATUS at the end of Enter %s with lanes %b offering, lanes outside the group that offered in bonded mode %b, %0d of %0d STATUS reads in error",
         what,
         enter_start_cycle,
         enter_held_cycle,
         pick(enter_status_done, $sformatf("%s in cycle %0d", status_text(enter_status_end),
                                           enter_status_cycle), "never read"),
         enter_status_valid,
         enter_off_offers,
         enter_status_bad,
         enter_status_reads
         ));
  endtask

  task automatic test_enter_stalled_lane();
    /* verilator no_inline_task */
    allow_capacity_skip = 1;
    start_up(int'(urange(LAT_MIN, 80)), int'(urange(1, WIN_MAX)), 0);
    for (int j = 0; j < INSTANCES; j++) g_enable(j, 0);
    run_quiet(20);

    // Lane 1 going off at N = 1 with the reset, then every kind of lane
    enter_trial(1, 1, 1);
    enter_trial(1, 0, 0);
    enter_trial(1, int'(urange(1, 3)), 0);
    enter_trial(2, int'(urange(0, 1)), 0);
    enter_trial(2, int'(urange(2, 3)), 0);
    enter_trial(4, int'(urange(0, 3)), 0);
    enter_trial(1, 0, 1);
    enter_trial(2, int'(urange(0, 1)), 1);
    enter_trial(2, int'(urange(2, 3)), 1);
    enter_trial(4, int'(urange(0, 3)), 1);

    // Events and counters after the trials
    for (int j = 0; j < INSTANCES; j++) g_enable(j, 1);
    u_fast_cmd.random_triggers = 1;
    run_quiet(200);
    drain_events();
    foreach (enter_trials[i]) begin
      info($sformatf(
           "trial %0d, %s: %s, STATUS while held %s, at the end of Enter %s with lanes %b offering, lanes outside the group that offered in bonded mode %b, %0d STATUS reads in error",
           i,
           enter_trials[i].what,
           pick(enter_trials[i].bound < 0, "no reset", $sformatf(
                "%0d of at most %0d frames survived", enter_trials[i].survived,
                enter_trials[i].bound)),
           status_text(enter_trials[i].status_stall),
           status_text(enter_trials[i].status_end),
           enter_trials[i].valid_at_end,
           enter_trials[i].off_offers,
           enter_trials[i].bad_reads
           ));
    end
    for (int j = 0; j < INSTANCES; j++) check_counters(j);
    check_agg_counters(0);
  endtask
