// Register-file reset in the recovery toward independent mode

  localparam int INDEP_LATENCY = 40;
  localparam int INDEP_EVENT_HITS = 120;
  localparam int INDEP_WAIT_LIMIT = 4000;
  localparam int INDEP_FREE_WRITES = 40;
  localparam int INDEP_STREAM_LIMIT = 1500;
  localparam int INDEP_HUNT_ROUNDS = 20;
  localparam int INDEP_HUNT_BURST = 16;
  localparam int INDEP_HUNT_PAUSE = 48;
  localparam int INDEP_MONITOR_PERIOD = 32;
  localparam int INDEP_MONITOR_PERIODS = 5;
  localparam int INDEP_IN_FLIGHT = 3;
  localparam int INDEP_AGAIN_CROSSINGS = 300;

  typedef enum int {
    INDEP_REQUEST,
    INDEP_HANDOVER
  } indep_phase_e;

  typedef enum int {
    INDEP_BY_EVENT,
    INDEP_BY_QUEUE
  } indep_start_e;

  // Block taken on a lane, with its payload descrambled by the lane history
  typedef struct {
    block_bits_t block;
    block_bits_t plain;
    longint unsigned cycle;
  } indep_take_t;

  // Block that tgr_agg took from an instance, with the level of that cycle
  typedef struct {
    block_bits_t block;
    bit raw;
    longint unsigned cycle;
  } indep_hand_t;

  // Lane and instance logs from the last tgr_agg reset on
  bit indep_logging = 0;
  logic [SCRAMBLER_BITS-1:0] indep_history[LANES];
  indep_take_t indep_takes[LANES][$];
  indep_hand_t indep_handed[INSTANCES][$];
  longint indep_raw_from[INSTANCES];
  bit indep_monitor_offered[INSTANCES];

  // Raw request and levels in the first cycle of the register-file reset
  logic [INSTANCES-1:0] indep_request_at_reset = '0;
  logic [INSTANCES-1:0] indep_levels_at_reset = '0;
  longint unsigned indep_reset_cycle = 0;
  longint indep_request_clear = -1;
  longint unsigned indep_agg_release = 0;
  logic indep_presetn_before = 1;

  svc_case_t indep_cases[$];
  int indep_decode_lanes = 0;

  always @(posedge clk) begin
    logic [SCRAMBLER_BITS-1:0] history;
    indep_take_t take;
    if (indep_logging && !agg_rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        indep_history[l] = '1;
        indep_takes[l].delete();
      end
      for (int k = 0; k < INSTANCES; k++) begin
        indep_handed[k].delete();
        indep_raw_from[k] = -1;
      end
      indep_request_clear = -1;
    end else if (indep_logging) begin

      // Log lane takes and instance hand-overs
      for (int l = 0; l < LANES; l++) begin
        if (lane_valid[l] && lane_ready[l]) begin
          history = indep_history[l];
          take.block = lane_block[l];
          take.plain = {descramble(history, lane_block[l][65:2]), lane_block[l][1:0]};
          indep_history[l] = history;
          take.cycle = cycle;
          indep_takes[l].push_back(take);
        end
      end
      for (int k = 0; k < INSTANCES; k++) begin
        if (!rst_n[k]) continue;
        if (probe_raw[k] && indep_raw_from[k] < 0) indep_raw_from[k] = longint'(cycle);
        if (probe_valid[k] && probe_raw[k] && block_kind(probe_block[k]) == KIND_SERVICE &&
            probe_block[k][17:10] == SVC_MONITOR) begin
          indep_monitor_offered[k] = 1;
        end
        if (probe_valid[k] && probe_ready[k]) begin
          indep_handed[k].push_back('{probe_block[k], probe_raw[k], cycle});
        end
      end
      if (probe_raw_req == '0 && indep_request_clear < 0) indep_request_clear = longint'(cycle);
    end

    // Note the raw request and the levels in cycle R
    if (!presetn && indep_presetn_before) begin
      indep_reset_cycle = cycle;
      indep_request_at_reset = probe_raw_req;
      indep_levels_at_reset = probe_raw;
    end
    indep_presetn_before = presetn;
  end

  // Write one READBACK and note the address when the queue takes it
  task automatic indep_write(int k, logic [11:0] addr, output bit error);
    /* verilator no_inline_task */
    u_apb.write({3'(k), REG_READBACK}, 32'(addr), error);
    if (!error) svc_written.push_back(addr);
  endtask

  function automatic logic [11:0] indep_next_addr();
    return READABLE_REGS[1+svc_written.size()%($size(READABLE_REGS)-1)];
  endfunction

  // Write READBACKs back to back, with until_clear set until the raw request is cleared
  task automatic indep_stream(int k, int writes, bit until_clear, output int accepted);
    /* verilator no_inline_task */
    bit error;
    accepted = 0;
    for (int i = 0; i < writes; i++) begin
      indep_write(k, indep_next_addr(), error);
      if (!error) accepted++;
      if (until_clear && probe_raw_req == '0) break;
    end
    if (until_clear) begin
      check(probe_raw_req == '0, $sformatf(
            "raw request still set after %0d READBACK writes to instance %0d", writes, k));
    end
  endtask

  // Alternate bursts of READBACKs with pauses until instance k offers a raw monitor frame
  // A monitor frame is skipped while the queue is full, so it can only be
  // queued in a pause, while the queue drains. In a pause the search
  // returns at the first falling edge after the offer, so that a reset
  // started there falls before the lane can take the frame.
  task automatic indep_hunt_monitor(int k, output int accepted);
    /* verilator no_inline_task */
    bit error;
    bit found;
    accepted = 0;
    found = 0;
    indep_monitor_offered[k] = 0;
    for (int round = 0; round < INDEP_HUNT_ROUNDS && !found; round++) begin
      for (int i = 0; i < INDEP_HUNT_BURST && !indep_monitor_offered[k]; i++) begin
        indep_write(k, indep_next_addr(), error);
        if (!error) accepted++;
      end
      for (int c = 0; c < INDEP_HUNT_PAUSE && !found; c++) begin
        found = indep_monitor_offered[k];
        if (!found) @(negedge clk);
      end
    end
    check(found, $sformatf("instance %0d offered no monitor frame in %0d rounds of READBACKs", k,
                           INDEP_HUNT_ROUNDS));
  endtask

  // Wait until the raw request is cleared
  task automatic indep_wait_clear(string what);
    /* verilator no_inline_task */
    int waited;
    waited = 0;
    while (probe_raw_req != '0 && waited < INDEP_WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(probe_raw_req == '0, $sformatf("%s: raw request still set %0d cycles later", what,
                                         INDEP_WAIT_LIMIT));
  endtask

  // Trigger a long event on instance j and wait until its header is on lane j
  // Its scrambled rest is dropped after the tgr_agg reset, and the raw
  // request stays set until the event has ended.
  task automatic indep_long_event(int j);
    /* verilator no_inline_task */
    longint unsigned headers_before;
    int waited;
    headers_before = headers_taken[j];
    g_enable(j, 1);
    load_matrix(j, INDEP_EVENT_HITS, WIN_MAX);
    u_fast_cmd.wait_strobes(WIN_MAX);
    u_fast_cmd.wait_strobes(INDEP_LATENCY - 1);
    u_fast_cmd.send(FC_TRIG, TAG_W'(urange(0, 31)));
    g_enable(j, 0);
    waited = 0;
    while (headers_taken[j] == headers_before && waited < INDEP_WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(headers_taken[j] > headers_before, $sformatf(
          "no header of instance %0d within %0d cycles of its trigger", j, INDEP_WAIT_LIMIT));
    repeat (urange(20, 40)) @(negedge clk);
  endtask

  // Wait until instance k shows raw at its port
  task automatic indep_wait_raw(int k, string what);
    /* verilator no_inline_task */
    int waited;
    waited = 0;
    while (!probe_raw[k] && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(probe_raw[k], $sformatf("%s: instance %0d not raw 200 cycles after the tgr_agg reset",
                                  what, k));
  endtask

  // Check the blocks of one lane since the tgr_agg reset
  // The lane must send the idle of the idle round, then every raw block of
  // its instance scrambled by the lane and in order, one handover marker
  // and the scrambled blocks that the instance handed over after its level
  // was raw, unchanged and in order.
  function automatic void indep_decode(int l, string what);
    indep_hand_t raw_blocks[$];
    indep_hand_t plain_blocks[$];
    int marker;
    int markers;
    int after;
    bit ok;
    logic [63:0] payload;
    foreach (indep_handed[l][i]) begin
      if (indep_handed[l][i].raw) raw_blocks.push_back(indep_handed[l][i]);
      else if (indep_raw_from[l] >= 0 && longint'(indep_handed[l][i].cycle) > indep_raw_from[l])
        plain_blocks.push_back(indep_handed[l][i]);
    end
    check(indep_takes[l].size() > 0 && block_kind(indep_takes[l][0].plain) == KIND_IDLE, $sformatf(
          "%s: lane %0d did not start with the idle of the idle round", what, l));

    // Find the one marker
    marker = -1;
    markers = 0;
    foreach (indep_takes[l][i]) begin
      if (block_kind(indep_takes[l][i].plain) == KIND_MARKER) begin
        markers++;
        if (marker < 0) marker = i;
      end
    end
    check(markers == 1, $sformatf("%s: lane %0d sent %0d markers, expected one handover marker",
                                  what, l, markers));
    if (marker < 0) return;
    payload = indep_takes[l][marker].plain[65:2];
    check(payload[9:8] == 2'(l) && payload[11:10] == 2'd2 &&
              payload[tgr_agg_pkg::MARKER_LAST_BIT] && payload[31:16] == 16'd0, $sformatf(
          "%s: lane %0d handover marker %016h, expected lane %0d, lanes code 2, last set, count 0",
          what, l, payload, l));

    // Raw blocks ahead of the marker
    ok = marker - 1 == raw_blocks.size();
    for (int i = 1; i < marker && ok; i++) ok = indep_takes[l][i].plain == raw_blocks[i-1].block;
    check(ok, $sformatf(
          "%s: lane %0d sent %0d blocks between the idle round and the marker, instance %0d handed over %0d raw blocks, not the same in order",
          what, l, marker - 1, l, raw_blocks.size()));

    // Scrambled blocks behind it
    after = indep_takes[l].size() - marker - 1;
    check(after > 0, $sformatf("%s: lane %0d sent no block of instance %0d after its marker", what,
                               l, l));
    ok = after <= plain_blocks.size() && plain_blocks.size() - after <= INDEP_IN_FLIGHT;
    for (int i = 0; i < after && ok; i++) ok = indep_takes[l][marker+1+i].block == plain_blocks[i].block;
    check(ok, $sformatf(
          "%s: lane %0d sent %0d blocks after its marker, instance %0d handed over %0d scrambled blocks after its level was raw, not the same in order",
          what, l, after, l, plain_blocks.size()));
    if (verbose) begin
      info($sformatf("%s: lane %0d sent the idle, %0d raw blocks, the handover marker and %0d blocks of instance %0d",
                     what, l, marker - 1, after, l));
    end
    indep_decode_lanes++;
  endfunction

  // Count the service frames of lane k around the register-file reset
  // Frames from before the reset are the readbacks written in this trial
  // and every monitor frame, because LANE_CTRL reads 0 after the reset. The
  // block right after the handover marker is skipped, because its first
  // payload bits are descrambled with the wrong history.
  function automatic void indep_survivors(int k, string what, int first, int bound, int accepted,
                                          bit exact);
    logic [63:0] payload;
    int next;
    int sent_before;
    int survived;
    int monitors;
    bit after_reset_frame;
    bit skip;
    longint unsigned at;
    next = first;
    sent_before = 0;
    survived = 0;
    monitors = 0;
    after_reset_frame = 0;
    skip = 0;
    at = indep_reset_cycle;
    foreach (indep_takes[k][i]) begin
      payload = indep_takes[k][i].plain[65:2];
      if (skip) begin
        skip = 0;
        continue;
      end
      if (block_kind(indep_takes[k][i].plain) == KIND_MARKER) skip = 1;
      if (block_kind(indep_takes[k][i].plain) != KIND_SERVICE) continue;
      if (payload[15:8] == SVC_MONITOR) begin
        check(!after_reset_frame, $sformatf(
              "%s: monitor frame of 0x%03h taken in cycle %0d behind the READBACK queued after the reset",
              what, payload[31:16], indep_takes[k][i].cycle));
        if (indep_takes[k][i].cycle > at) monitors++;
        continue;
      end
      if (payload[31:16] == 16'(REG_ID)) begin
        check(indep_takes[k][i].cycle > at, $sformatf(
              "%s: READBACK of ID taken in cycle %0d, before the reset in cycle %0d", what,
              indep_takes[k][i].cycle, at));
        after_reset_frame = 1;
        continue;
      end
      check(!after_reset_frame && next < svc_written.size() &&
                payload[31:16] == 16'(svc_written[next]), $sformatf(
            "%s: readback frame of 0x%03h taken in cycle %0d, expected %s", what, payload[31:16],
            indep_takes[k][i].cycle, after_reset_frame ? "none behind the READBACK queued after the reset" :
            next < svc_written.size() ? $sformatf("the frame of 0x%03h", svc_written[next]) :
            "none, every frame written had been sent"));
      next++;
      if (indep_takes[k][i].cycle > at) survived++;
      else sent_before++;
    end
    check(after_reset_frame, $sformatf("%s: the READBACK queued after the reset was not sent", what));
    check(survived + monitors > 0, $sformatf("%s: no frame was held at the reset", what));
    check(survived + monitors <= bound, $sformatf(
          "%s: %0d frames from before the reset were sent after it, the bound is %0d", what,
          survived + monitors, bound));
    if (exact) begin
      check(survived == accepted - SVC_QUEUE_FRAMES - sent_before, $sformatf(
            "%s: %0d readback frames from before the reset were sent after it, %0d had left the queue",
            what, survived, accepted - SVC_QUEUE_FRAMES - sent_before));
    end
    info($sformatf(
         "%s: %0d readback and %0d monitor frames from before the reset sent after it, %0d sent before it, %0d of %0d written never sent, bound %0d",
         what, survived, monitors, sent_before, accepted - (next - first), accepted, bound));
    indep_cases.push_back('{what, bound, exact ? accepted - SVC_QUEUE_FRAMES - sent_before : -1,
                            survived + monitors});
  endfunction

  // Queue a READBACK and trigger on every instance, and wait for both
  task automatic indep_again(string what);
    /* verilator no_inline_task */
    int readbacks_before[INSTANCES];
    longint unsigned events_before[INSTANCES];
    bit error;
    int waited;
    bit done;
    for (int k = 0; k < INSTANCES; k++) begin
      readbacks_before[k] = boards[k].readback_log.size();
      events_before[k] = events_delivered[k];
      u_apb.write({3'(k), REG_READBACK}, 32'(REG_ID), error);
      check(!error, $sformatf("%s: instance %0d refused a READBACK after the recovery", what, k));
    end
    u_fast_cmd.send(FC_TRIG, TAG_W'(urange(0, 31)));
    waited = 0;
    do begin
      u_fast_cmd.wait_strobes(1);
      waited++;
      done = 1;
      for (int k = 0; k < INSTANCES; k++) begin
        done &= boards[k].readback_log.size() > readbacks_before[k] &&
            events_delivered[k] > events_before[k];
      end
    end while (!done && waited < INDEP_AGAIN_CROSSINGS);
    for (int k = 0; k < INSTANCES; k++) begin
      check(boards[k].readback_log.size() > readbacks_before[k] &&
                events_delivered[k] > events_before[k], $sformatf(
            "%s: instance %0d sent %0d readback frames and %0d events in %0d crossings after the recovery",
            what, k, boards[k].readback_log.size() - readbacks_before[k],
            events_delivered[k] - events_before[k], waited));
    end
  endtask

  // One register-file reset in the recovery toward independent mode
  // A long event of instance j keeps the raw request set while instance k
  // queues its frames. Without it, the READBACKs written during the tgr_agg
  // reset keep instance k raw until the request is cleared. On free-running
  // lanes the register files are reset as soon as the request is cleared,
  // because the recovery then ends within a few blocks.
  task automatic indep_trial(int k, indep_phase_e phase, indep_start_e start, bit stalled,
                             bit with_monitor, int take_steps, int cycles_low);
    /* verilator no_inline_task */
    agg_status_t status;
    int j;
    int first;
    int accepted;
    int more;
    int agg_cycles;
    int waited;
    int bound;
    bit error;
    bit exact;
    string what;
    j = (k + int'(urange(1, INSTANCES - 1))) % INSTANCES;
    agg_cycles = int'(urange(1, 5));
    what = $sformatf("%s, instance %0d, lanes %s%s, pulse of %0d cycles",
                     pick(phase == INDEP_REQUEST, "raw request set", "raw request cleared"), k,
                     pick(stalled, "stalled", "free-running"),
                     pick(with_monitor, ", monitor frames", ""), cycles_low);
    if (start == INDEP_BY_EVENT) what = {what, $sformatf(", event of instance %0d", j)};
    else what = {what, ", frames queued in the tgr_agg reset"};
    if (take_steps > 0) what = {what, $sformatf(", %0d single takes", take_steps)};
    info(what);
    indep_logging = 1;
    first = svc_written.size();
    accepted = 0;

    // Hold the request with a long event, stall the lanes and reset tgr_agg
    if (start == INDEP_BY_EVENT) indep_long_event(j);
    if (stalled) begin
      for (int l = 0; l < LANES; l++) lane_hold(l, 1);
      repeat (SVC_SETTLE_CYCLES) @(negedge clk);
    end
    @(negedge clk);
    agg_rst_n = 0;
    if (start == INDEP_BY_QUEUE) begin
      for (int i = 0; i < SVC_QUEUE_FRAMES; i++) begin
        indep_write(k, indep_next_addr(), error);
        check(!error, $sformatf("%s: READBACK %0d refused during the tgr_agg reset", what, i));
        if (!error) accepted++;
      end
    end
    repeat (agg_cycles) @(negedge clk);
    lanes_may_run();
    agg_rst_n = 1;
    indep_agg_release = cycle;
    indep_wait_raw(k, what);

    // Queue the frames of instance k
    if (with_monitor) monitor(k, 1, INDEP_MONITOR_PERIOD);
    if (stalled) begin
      if (with_monitor) begin
        repeat (INDEP_MONITOR_PERIODS * INDEP_MONITOR_PERIOD * tgr_agg_pkg::BLOCK_CYCLES)
          @(negedge clk);
        monitor(k, 0);
      end
      for (int step = 0; step < take_steps; step++) begin
        lane_take_one(k);
        lane_settle(k);
      end
      svc_fill(k, more);
      accepted += more;
      if (phase == INDEP_HANDOVER) begin
        indep_wait_clear(what);
        repeat (SVC_SETTLE_CYCLES) @(negedge clk);
      end
    end else if (with_monitor) begin
      indep_hunt_monitor(k, more);
      accepted += more;
    end else begin
      indep_stream(k, phase == INDEP_HANDOVER ? INDEP_STREAM_LIMIT : INDEP_FREE_WRITES,
                   phase == INDEP_HANDOVER, more);
      accepted += more;
    end

    // Reset the register files while the recovery runs
    // On a free lane STATUS is read after the reset only, because a read
    // before it would let the held frames or the recovery go.
    if (stalled) begin
      read_status(status);
      info($sformatf(
           "STATUS before the register-file reset: bonded %0d change %0d raw %b lanes on %b",
           status.bonded, status.change, status.raw, status.lane_on));
      check(status.change && !status.bonded && status.lane_on == 4'hF && status.raw[k], $sformatf(
            "%s: STATUS shows no recovery with instance %0d raw before the register-file reset",
            what, k));
    end
    svc_pulse(k, cycles_low, stalled);
    read_status(status);
    info($sformatf("STATUS after the register-file reset: bonded %0d change %0d raw %b lanes on %b",
                   status.bonded, status.change, status.raw, status.lane_on));
    check(status.change && !status.bonded, $sformatf(
          "%s: the recovery had ended by the first read after the register-file reset", what));
    bound = held_frames_bound(FORCE_RECOVERY_INDEPENDENT, 0);
    check(models[k].reset_bound == bound, $sformatf(
          "%s: the model took the bound %0d, expected %0d", what, models[k].reset_bound, bound));
    info($sformatf("%s: raw request %b and levels %b in cycle R, %0d cycles after the tgr_agg reset%s",
                   what, indep_request_at_reset, indep_levels_at_reset,
                   indep_reset_cycle - indep_agg_release,
                   indep_request_clear < 0 ? "" : $sformatf(", request cleared %0d cycles before",
                   longint'(indep_reset_cycle) - indep_request_clear)));
    if (phase == INDEP_REQUEST) begin
      check(indep_request_at_reset == '1, $sformatf(
            "%s: raw request %b in cycle R, expected it set", what, indep_request_at_reset));
    end else begin
      check(indep_request_at_reset == '0, $sformatf(
            "%s: raw request %b in cycle R, expected it clear", what, indep_request_at_reset));
    end

    // Let the recovery end and every instance send again
    for (int l = 0; l < LANES; l++) lane_hold(l, 0);
    wait_mode();
    waited = 0;
    while (boards[k].readback_log.size() == 0 || boards[k].readback_log[$].addr != 16'(REG_ID)) begin
      if (waited >= 20 * SVC_SETTLE_CYCLES) break;
      @(negedge clk);
      waited++;
    end
    indep_again(what);
    repeat (SVC_SETTLE_CYCLES) @(negedge clk);

    // Judge the lanes and the survivors
    exact = stalled && !with_monitor;
    for (int l = 0; l < LANES; l++) indep_decode(l, what);
    indep_survivors(k, what, first, bound, accepted, exact);
    indep_logging = 0;
  endtask

  task automatic test_svc_recovery_indep();
    /* verilator no_inline_task */
    int k;
    allow_capacity_skip = 1;
    start_up(INDEP_LATENCY, WIN_MAX, 0);
    for (int j = 0; j < INSTANCES; j++) g_enable(j, 0);
    run_quiet(20);

    // Raw request set
    k = int'(urange(0, INSTANCES - 1));
    indep_trial(k, INDEP_REQUEST, INDEP_BY_EVENT, 1, 0, 0, 1);
    indep_trial((k + 1) % INSTANCES, INDEP_REQUEST, INDEP_BY_EVENT, 1, 0, 1, 4);
    indep_trial((k + 2) % INSTANCES, INDEP_REQUEST, INDEP_BY_EVENT, 0, 0, 0, 2);
    indep_trial((k + 3) % INSTANCES, INDEP_REQUEST, INDEP_BY_EVENT, 0, 1, 0, 1);

    // Raw request cleared, handover markers due
    k = int'(urange(0, INSTANCES - 1));
    indep_trial(k, INDEP_HANDOVER, INDEP_BY_EVENT, 1, 0, 1, 2);
    indep_trial((k + 1) % INSTANCES, INDEP_HANDOVER, INDEP_BY_EVENT, 1, 1, 2, 1);
    indep_trial((k + 2) % INSTANCES, INDEP_HANDOVER, INDEP_BY_EVENT, 0, 0, 0, 3);
    indep_trial((k + 3) % INSTANCES, INDEP_HANDOVER, INDEP_BY_QUEUE, 1, 0, 0, 5);
    indep_trial(int'(urange(0, INSTANCES - 1)), INDEP_HANDOVER, INDEP_BY_QUEUE, 1, 0, 1, 2);

    // Events and counters after the resets
    for (int j = 0; j < INSTANCES; j++) g_enable(j, 1);
    u_fast_cmd.random_triggers = 1;
    run_quiet(200);
    drain_events();
    foreach (indep_cases[i]) begin
      info($sformatf("case %0d, %s: %0d of at most %0d frames survived%s", i, indep_cases[i].what,
                     indep_cases[i].survived, indep_cases[i].bound,
                     indep_cases[i].held < 0 ? "" :
                     $sformatf(", %0d had left the queue", indep_cases[i].held)));
    end
    info($sformatf("%0d lanes decoded with their handover marker", indep_decode_lanes));
    check(indep_decode_lanes == LANES * indep_cases.size(), $sformatf(
          "%0d of %0d lanes decoded", indep_decode_lanes, LANES * indep_cases.size()));
    for (int j = 0; j < INSTANCES; j++) check_counters(j);
    check_agg_counters(0);
  endtask
