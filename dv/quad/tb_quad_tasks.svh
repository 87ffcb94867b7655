// Common test steps

  localparam int MODE_WAIT_CROSSINGS = 2000;
  localparam int DRAIN_CROSSINGS = 4000;

  // Mode as STATUS of tgr_agg shows it
  typedef struct {
    bit bonded;
    int lanes_code;
    bit change;
    logic [3:0] raw;
    logic [3:0] lane_on;
    bit prbs;
  } agg_status_t;

  // Mode the tests last asked for
  int mode_lanes = 0;
  bit mode_prbs = 0;
  longint unsigned mode_changes = 0;
  int mode_wait_worst = 0;

  // Slack on instance counters that move before the lanes show them
  int counter_slack = 0;

  function automatic int lanes_code(int lanes);
    return lanes == 4 ? 2 : lanes == 2 ? 1 : 0;
  endfunction

  function automatic logic [31:0] mode_value(int lanes, bit prbs = 0);
    if (lanes == 0) return 32'd0;
    return {28'd0, prbs, 2'(lanes_code(lanes)), 1'b1};
  endfunction

  function automatic agg_status_t decode_status(logic [31:0] value);
    agg_status_t status;
    status.bonded = value[tgr_agg_pkg::STATUS_BONDED_BIT];
    status.lanes_code = int'(value[tgr_agg_pkg::STATUS_LANES_LSB+:2]);
    status.change = value[tgr_agg_pkg::STATUS_CHANGE_BIT];
    status.raw = value[tgr_agg_pkg::STATUS_RAW_LSB+:4];
    status.lane_on = value[tgr_agg_pkg::STATUS_LANE_ON_LSB+:4];
    status.prbs = value[tgr_agg_pkg::STATUS_PRBS_BIT];
    return status;
  endfunction

  task automatic apb_write(logic [QUAD_ADDR_BITS-1:0] addr, logic [31:0] data);
    /* verilator no_inline_task */
    bit error;
    u_apb.write(addr, data, error);
  endtask

  task automatic apb_read(logic [QUAD_ADDR_BITS-1:0] addr, output logic [31:0] data);
    /* verilator no_inline_task */
    bit error;
    u_apb.read(addr, data, error);
  endtask

  task automatic inst_write(int k, logic [11:0] addr, logic [31:0] data);
    /* verilator no_inline_task */
    apb_write({3'(k), addr}, data);
  endtask

  task automatic inst_read(int k, logic [11:0] addr, output logic [31:0] data);
    /* verilator no_inline_task */
    apb_read({3'(k), addr}, data);
  endtask

  task automatic all_write(logic [11:0] addr, logic [31:0] data);
    /* verilator no_inline_task */
    for (int k = 0; k < INSTANCES; k++) inst_write(k, addr, data);
  endtask

  task automatic agg_write(logic [11:0] addr, logic [31:0] data);
    /* verilator no_inline_task */
    apb_write({SELECT_AGG, addr}, data);
  endtask

  task automatic agg_read(logic [11:0] addr, output logic [31:0] data);
    /* verilator no_inline_task */
    apb_read({SELECT_AGG, addr}, data);
  endtask

  task automatic read_status(output agg_status_t status);
    /* verilator no_inline_task */
    logic [31:0] value;
    agg_read(tgr_agg_pkg::AGG_REG_STATUS, value);
    status = decode_status(value);
  endtask

  // Program the fine-time settings of one instance
  task automatic write_fine(int k, fine_cfg_t settings);
    /* verilator no_inline_task */
    inst_write(k, REG_FINE_CTRL, {30'd0, settings.gate, settings.send});
    inst_write(k, REG_GATE_START, 32'(settings.start));
    inst_write(k, REG_GATE_LENGTH, 32'(settings.length));
  endtask

  // Lanes on in a mode, lanes 0 for independent mode
  function automatic logic [3:0] lanes_on(int lanes);
    return lanes == 0 ? 4'hF : 4'((1 << lanes) - 1);
  endfunction

  function automatic bit status_is(agg_status_t status, int lanes, bit prbs);
    if (status.change) return 0;
    if (status.bonded != (lanes > 0)) return 0;
    if (status.lane_on != lanes_on(lanes)) return 0;
    if (lanes > 0 && status.lanes_code != lanes_code(lanes)) return 0;
    if (status.prbs != prbs) return 0;
    if (status.raw != (lanes > 0 ? 4'hF : 4'h0)) return 0;
    return 1;
  endfunction

  function automatic string mode_text(int lanes, bit prbs = 0);
    string text;
    if (lanes == 0) return "independent";
    text = $sformatf("bonded N = %0d", lanes);
    if (prbs) text = {text, " PRBS"};
    return text;
  endfunction

  // Let every lane offer blocks until the mode in force is known again
  function automatic void lanes_may_run();
    for (int l = 0; l < LANES; l++) lane_must_be_off[l] = 0;
  endfunction

  // Ask tgr_agg for a mode
  task automatic set_mode(int lanes, bit prbs = 0);
    /* verilator no_inline_task */
    lanes_may_run();
    mode_lanes = lanes;
    mode_prbs  = prbs;
    agg_write(tgr_agg_pkg::AGG_REG_MODE, mode_value(lanes, prbs));
    info($sformatf("MODE set to %s", mode_text(lanes, prbs)));
  endtask

  // Wait until the mode in force is the one asked for
  task automatic wait_mode(int limit = MODE_WAIT_CROSSINGS);
    /* verilator no_inline_task */
    agg_status_t status;
    int waited;
    waited = 0;
    read_status(status);
    while (!status_is(status, mode_lanes, mode_prbs) && waited < limit) begin
      u_fast_cmd.wait_strobes(1);
      waited++;
      read_status(status);
    end
    check(status_is(status, mode_lanes, mode_prbs), $sformatf(
          "%s not in force %0d crossings after MODE: STATUS bonded %0d lanes %0d change %0d raw %b lanes on %b PRBS %0d",
          mode_text(mode_lanes, mode_prbs),
          waited,
          status.bonded,
          status.lanes_code,
          status.change,
          status.raw,
          status.lane_on,
          status.prbs
          ));
    if (waited > mode_wait_worst) mode_wait_worst = waited;
    mode_changes++;
    for (int l = 0; l < LANES; l++) lane_must_be_off[l] = !lanes_on(mode_lanes)[l];
    info($sformatf("%s in force after %0d crossings", mode_text(mode_lanes, mode_prbs), waited));
  endtask

  task automatic change_mode(int lanes, bit prbs = 0);
    /* verilator no_inline_task */
    set_mode(lanes, prbs);
    wait_mode();
  endtask

  // Reset everything, program the window, reach a mode and synchronize
  task automatic start_up(int latency, int window, int lanes);
    /* verilator no_inline_task */
    for (int k = 0; k < INSTANCES; k++) g_enable(k, 0);
    rst_n = '0;
    agg_rst_n = 0;
    presetn = 0;
    repeat (8) @(negedge clk);
    presetn = 1;
    repeat (2) @(negedge clk);
    if (latency != LAT_RESET) all_write(REG_LATENCY, latency);
    if (window != WIN_RESET) all_write(REG_WINDOW, window);
    if (fine_settings != FINE_RESET) begin
      for (int k = 0; k < INSTANCES; k++) write_fine(k, fine_settings);
    end
    mode_lanes = lanes;
    mode_prbs  = 0;
    if (lanes > 0) agg_write(tgr_agg_pkg::AGG_REG_MODE, mode_value(lanes));
    @(negedge clk);
    rst_n = '1;
    agg_rst_n = 1;
    wait_mode();
    u_fast_cmd.send(FC_ECR);
    u_fast_cmd.send(FC_BCR);
    for (int k = 0; k < INSTANCES; k++) g_enable(k, 1);
    info($sformatf("synchronized with LATENCY %0d WINDOW %0d in %s, %s", latency, window,
                   mode_text(lanes), fine_text(fine_settings)));
  endtask

  // Matrix controls by instance
  task automatic g_enable(int k, bit value);
    /* verilator no_inline_task */
    case (k)
      0: g_instance[0].u_matrix.enable = value;
      1: g_instance[1].u_matrix.enable = value;
      2: g_instance[2].u_matrix.enable = value;
      default: g_instance[3].u_matrix.enable = value;
    endcase
  endtask

  task automatic g_monitor_fifo(int k, bit value);
    /* verilator no_inline_task */
    case (k)
      0: g_instance[0].u_monitor.frames_in_fifo = value;
      1: g_instance[1].u_monitor.frames_in_fifo = value;
      2: g_instance[2].u_monitor.frames_in_fifo = value;
      default: g_instance[3].u_monitor.frames_in_fifo = value;
    endcase
  endtask

  function automatic int matrix_backlog();
    return g_instance[0].u_matrix.backlog() + g_instance[1].u_matrix.backlog() +
        g_instance[2].u_matrix.backlog() + g_instance[3].u_matrix.backlog();
  endfunction

  function automatic longint unsigned records_taken();
    longint unsigned total;
    total = 0;
    for (int k = 0; k < INSTANCES; k++) total += models[k].tally.records_taken;
    return total;
  endfunction

  function automatic longint unsigned events_received();
    longint unsigned total;
    total = 0;
    for (int k = 0; k < INSTANCES; k++) total += events_delivered[k];
    return total;
  endfunction

  task automatic run_crossings(int count);
    /* verilator no_inline_task */
    int step;
    step = count / 10 > 0 ? count / 10 : count;
    for (int done = 0; done < count; done += step) begin
      u_fast_cmd.wait_strobes(count - done < step ? count - done : step);
      info($sformatf(
           "crossing %0d of %0d: %0d records, %0d events",
           done + step,
           count,
           records_taken(),
           events_received()
           ));
    end
  endtask

  // Triggers of one board whose event must still come
  function automatic int outstanding(int k);
    int count;
    count = 0;
    foreach (models[k].pending[i]) begin
      if (!(models[k].pending[i].may_lose && allow_capacity_skip) &&
          !lossy[k].exists(models[k].pending[i].index)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int all_outstanding();
    int count;
    count = 0;
    for (int k = 0; k < BOARDS; k++) begin
      if (board_active[k]) count += outstanding(k) + models[k].readbacks_due();
    end
    return count;
  endfunction

  // Wait until no instance holds an armed calibration trigger
  task automatic wait_calibration();
    /* verilator no_inline_task */
    int waited;
    bit armed;
    waited = 0;
    do begin
      armed = 0;
      for (int k = 0; k < INSTANCES; k++) armed |= models[k].cal_armed;
      if (armed) u_fast_cmd.wait_strobes(1);
      waited++;
    end while (armed && waited < 600);
    check(!armed, "calibration trigger still armed 600 crossings into the drain");
  endtask

  // Stop triggers and wait until every expected frame has arrived
  task automatic drain_events();
    /* verilator no_inline_task */
    int waited;
    longint unsigned delivered_before;
    u_fast_cmd.random_triggers = 0;
    u_fast_cmd.period = 0;
    u_fast_cmd.burst_left = 0;
    for (int l = 0; l < LANES; l++) lane_hold(l, 0);
    while (u_fast_cmd.directed.size() > 0) @(posedge clk);
    wait_calibration();
    for (int k = 0; k < INSTANCES; k++) g_enable(k, 0);
    waited = 0;
    while ((all_outstanding() > 0 || matrix_backlog() > 0) && waited < DRAIN_CROSSINGS) begin
      u_fast_cmd.wait_strobes(1);
      waited++;
    end

    // Wait out the events of triggers that may have been lost or dropped
    while (waited < 2 * DRAIN_CROSSINGS) begin
      bit left;
      left = 0;
      for (int k = 0; k < INSTANCES; k++) left |= models[k].pending.size() > 0;
      if (!left) break;
      delivered_before = frames_delivered();
      u_fast_cmd.wait_strobes(60);
      waited += 60;
      if (frames_delivered() == delivered_before) break;
    end
    repeat (40) @(negedge clk);
    info($sformatf("drained after %0d crossings", waited));
  endtask

  // Check one counter against a range
  function automatic void check_range(string name, logic [31:0] value, longint low, longint high);
    longint reading;
    reading = longint'(value);
    check(reading >= low && reading <= high, $sformatf(
          "%s reads %0d, expected %0d to %0d", name, value, low, high));
  endfunction

  // Take the triggers lost inside tgr_agg off the end of a board
  function automatic void drop_lossy_tail(int k);
    tb_trigger kept[$];
    foreach (models[k].pending[i]) begin
      if (lossy[k].exists(models[k].pending[i].index)) drop_lossy(k, models[k].pending[i]);
      else kept.push_back(models[k].pending[i]);
    end
    models[k].pending = kept;
  endfunction

  // Read the counters of one instance and compare them with its model
  task automatic check_counters(int k);
    /* verilator no_inline_task */
    logic [31:0] lost_hits;
    logic [31:0] late_hits;
    logic [31:0] trig_lost;
    logic [31:0] skipped;
    logic [31:0] events;
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    logic [31:0] leaked;
    logic [31:0] truncated;
    logic [31:0] scrubbed;
    logic [31:0] gated_hits;
    longint tail_lost;
    longint dropped;
    tally_t tally;
    drop_lossy_tail(k);
    inst_read(k, REG_LOST_HITS, lost_hits);
    inst_read(k, REG_LATE_HITS, late_hits);
    inst_read(k, REG_TRIG_LOST, trig_lost);
    inst_read(k, REG_SKIPPED, skipped);
    inst_read(k, REG_EVENTS, events);
    inst_read(k, REG_CORRECTED, corrected);
    inst_read(k, REG_UNCORRECTABLE, uncorrectable);
    inst_read(k, REG_LEAKED, leaked);
    inst_read(k, REG_TRUNCATED, truncated);
    inst_read(k, REG_SCRUBBED, scrubbed);
    inst_read(k, REG_GATED_HITS, gated_hits);
    tally = models[k].tally;
    tail_lost = 0;
    foreach (models[k].pending[i]) begin
      if (models[k].pending[i].may_lose) tail_lost++;
    end

    // Events that vanished inside tgr_agg count as dropped in the tallies
    dropped = longint'(lossy_dropped[k]);
    info($sformatf(
         "instance %0d counters: LOST_HITS %0d LATE_HITS %0d TRIG_LOST %0d SKIPPED %0d EVENTS %0d",
         k,
         lost_hits,
         late_hits,
         trig_lost,
         skipped,
         events
         ));
    info($sformatf(
         "instance %0d model: records %0d late %0d events %0d skipped %0d lost %0d, %0d events lost in tgr_agg",
         k,
         tally.records_taken,
         tally.late_hits,
         tally.events,
         tally.skipped,
         tally.trig_lost,
         dropped
         ));
    check_range($sformatf("instance %0d LATE_HITS", k), late_hits,
                longint'(tally.late_hits) - longint'(models[k].late_slack),
                tally.late_hits + models[k].late_slack);
    check(lost_hits == late_hits + tally.no_entry, $sformatf(
          "instance %0d: LOST_HITS %0d, LATE_HITS %0d and %0d records without an entry", k,
          lost_hits, late_hits, tally.no_entry));
    check_range($sformatf("instance %0d EVENTS", k), events, longint'(tally.events) - counter_slack,
                tally.events + tally.dropped_events);
    check_range($sformatf("instance %0d SKIPPED", k), skipped,
                longint'(tally.skipped) - counter_slack,
                tally.skipped + tally.dropped_skips);
    check_range($sformatf("instance %0d TRIG_LOST", k), trig_lost,
                longint'(tally.trig_lost) - counter_slack,
                tally.trig_lost + tail_lost + tally.dropped_skips);
    check_range($sformatf("instance %0d TRUNCATED", k), truncated, 0, 0);
    check(corrected == 0 && uncorrectable == 0 && leaked == 0, $sformatf(
          "instance %0d: CORRECTED %0d UNCORRECTABLE %0d LEAKED %0d without injected errors",
          k,
          corrected,
          uncorrectable,
          leaked
          ));
    check(scrubbed == 0, $sformatf("instance %0d: SCRUBBED reads %0d", k, scrubbed));

    // Gated hits of the events received, and of events that may have counted theirs unseen
    info($sformatf(
         "instance %0d: GATED_HITS %0d, model %0d gated in received events, %0d of them maybe counted in part, %0d more maybe counted",
         k,
         gated_hits,
         tally.gated_hits,
         tally.gated_short,
         tally.gated_extra + models[k].gated_in_flight()
         ));
    check_range($sformatf("instance %0d GATED_HITS", k), gated_hits,
                longint'(tally.gated_hits) - longint'(tally.gated_short),
                tally.gated_hits + tally.gated_extra + models[k].gated_in_flight());
  endtask

  // Read the counters of tgr_agg
  // With exact set, FRAMES must equal the frames delivered plus the aborts,
  // which holds when no frame was cut by a core reset of tgr_agg.
  task automatic check_agg_counters(bit exact, longint unsigned aborts_expected = 0);
    /* verilator no_inline_task */
    logic [31:0] frames[INSTANCES];
    logic [31:0] errors[INSTANCES];
    logic [31:0] aborts;
    logic [31:0] markers;
    logic [31:0] scrubbed;
    longint unsigned aborts_seen;
    for (int k = 0; k < INSTANCES; k++) begin
      agg_read(tgr_agg_pkg::AGG_REG_FRAMES0 + 12'(4 * k), frames[k]);
      agg_read(tgr_agg_pkg::AGG_REG_PROTO_ERRORS0 + 12'(4 * k), errors[k]);
    end
    agg_read(tgr_agg_pkg::AGG_REG_ABORTS, aborts);
    agg_read(tgr_agg_pkg::AGG_REG_MARKER_ROUNDS, markers);
    agg_read(tgr_agg_pkg::AGG_REG_SCRUBBED, scrubbed);
    aborts_seen = rx_aborts();
    info($sformatf(
         "tgr_agg counters: FRAMES %0d %0d %0d %0d, PROTO_ERRORS %0d %0d %0d %0d, ABORTS %0d, MARKER_ROUNDS %0d",
         frames[0],
         frames[1],
         frames[2],
         frames[3],
         errors[0],
         errors[1],
         errors[2],
         errors[3],
         aborts,
         markers
         ));
    // A raw frame cut by a core reset of tgr_agg is a protocol error
    for (int k = 0; k < INSTANCES; k++) begin
      check(errors[k] == 0 || !exact, $sformatf("PROTO_ERRORS%0d reads %0d", k, errors[k]));
    end
    check(scrubbed == 0, $sformatf("tgr_agg SCRUBBED reads %0d", scrubbed));
    // A core reset of tgr_agg loses at most one round that was offered and not taken
    check(longint'(aborts) + longint'(exact ? 0 : register_resets) >= longint'(aborts_seen) &&
              longint'(aborts) <= longint'(aborts_seen + (exact ? 0 : agg_resets)), $sformatf(
          "ABORTS reads %0d, the receiver saw %0d aborts, %0d tgr_agg resets", aborts,
          aborts_seen, agg_resets));
    check(longint'(aborts) == longint'(aborts_expected) || !exact, $sformatf(
          "ABORTS reads %0d, expected %0d", aborts, aborts_expected));
    // A round still on its way to the receiver at a register-file reset lands on either side
    check(longint'(markers) + longint'(exact ? 0 : register_resets) >= longint'(rx_marker_rounds()) &&
              longint'(markers) <= longint'(rx_marker_rounds() + (exact ? 0 : agg_resets)),
          $sformatf(
          "MARKER_ROUNDS reads %0d, the receiver saw %0d marker rounds, %0d tgr_agg and %0d register-file resets",
          markers,
          rx_marker_rounds(),
          agg_resets,
          register_resets
          ));
    if (exact) begin
      for (int k = 0; k < INSTANCES; k++) begin
        check(longint'(frames[k]) == longint'(bonded_frames(k)), $sformatf(
              "FRAMES%0d reads %0d, %0d frames of source %0d sent on the bonded lanes", k, frames[k],
              bonded_frames(k), k));
      end
    end
  endtask

  function automatic longint unsigned lane_kind_count(int l, block_kind_e kind);
    case (l)
      0: return g_lane[0].u_lane.kinds[kind];
      1: return g_lane[1].u_lane.kinds[kind];
      2: return g_lane[2].u_lane.kinds[kind];
      default: return g_lane[3].u_lane.kinds[kind];
    endcase
  endfunction

  function automatic longint unsigned lane_blocks(int l);
    case (l)
      0: return g_lane[0].u_lane.blocks;
      1: return g_lane[1].u_lane.blocks;
      2: return g_lane[2].u_lane.blocks;
      default: return g_lane[3].u_lane.blocks;
    endcase
  endfunction

  // Print the summary and stop
  task automatic end_test();
    /* verilator no_inline_task */
    for (int k = 0; k < BOARDS; k++) begin
      if (board_active[k]) begin
        drop_lossy_tail(k);
        boards[k].finish();
      end
    end
    for (int l = 0; l < LANES; l++) begin
      info($sformatf(
           "lane %0d: %0d blocks, %0d data, %0d idle, %0d header, %0d trailer, %0d service, %0d marker, %0d abort, %0d other",
           l,
           lane_blocks(l),
           lane_kind_count(l, KIND_DATA),
           lane_kind_count(l, KIND_IDLE),
           lane_kind_count(l, KIND_HEADER),
           lane_kind_count(l, KIND_TRAILER),
           lane_kind_count(l, KIND_SERVICE),
           lane_kind_count(l, KIND_MARKER),
           lane_kind_count(l, KIND_ABORT),
           lane_kind_count(l, KIND_OTHER)
           ));
    end
    for (int k = 0; k < BOARDS; k++) begin
      if (board_active[k]) begin
        info($sformatf(
             "board %0d: %0d events (%0d served, %0d hits), %0d service frames, %0d events from before a core reset, %0d cut by it, %0d lost in tgr_agg, worst header latency %0d cycles",
             k,
             events_delivered[k],
             boards[k].served_events,
             boards[k].hits_received,
             service_delivered[k],
             late_events[k],
             cut_events[k],
             lossy_dropped[k],
             boards[k].header_latency_worst
             ));
        info($sformatf(
             "board %0d: at register-file resets %0d readback frames dropped, %0d kept as possibly taken, %0d old frames arrived",
             k,
             models[k].points.frames_cut_at_reset,
             models[k].points.frames_kept_at_reset,
             models[k].points.frames_after_reset
             ));
      end
    end
    info($sformatf(
         "rounds: %0d seen, %0d marker, %0d PRBS, %0d frame slots; %0d mode changes, slowest %0d crossings",
         rounds_seen,
         marker_rounds_seen,
         prbs_rounds_seen,
         frame_slots,
         mode_changes,
         mode_wait_worst
         ));
    info($sformatf("mode in force followed through %0d changes, last %s at %0d lanes",
                   force_changes, force_state.name(), force_lanes));
    check(striping_errors == 0, $sformatf("%0d rounds break the striping rule", striping_errors));
    check(header_misses == 0, $sformatf("%0d delivered headers never taken on a lane",
                                        header_misses));
    check(service_misses == 0, $sformatf("%0d delivered service frames never taken on a lane",
                                         service_misses));
    rx_report();
    $display("%s: %0d passed, %0d failed", test_name, checks_passed, checks_failed);
    if (checks_failed > 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask
