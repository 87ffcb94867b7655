// Service frames at a register-file reset

  localparam int SPACING_BLOCKS = 31;
  localparam int OFFER_LIMIT = 400;
  localparam int STEP_LIMIT = 8;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
    bit value_known;
    string what;
  } frame_expect_t;

  // Readback frames the whole test must deliver, in order
  frame_expect_t queue_expected[$];

  // First block taken once the watch is armed
  bit queue_watch = 0;
  bit queue_taken = 0;
  logic [65:0] queue_first_block;
  bit queue_taken_in_reset;

  always @(posedge clk) begin
    if (queue_watch && !queue_taken && rst_n && lane_valid && lane_ready) begin
      queue_first_block = lane_block;
      queue_taken_in_reset = !presetn;
      queue_taken = 1;
    end
  end

  // Payload of the offered block, descrambled with the receiver's state
  function automatic logic [63:0] offered_payload();
    logic [57:0] state;
    logic [63:0] raw;
    logic [63:0] payload;
    if (lane_raw) return lane_block[65:2];
    state = u_lane.descrambler;
    raw   = lane_block[65:2];
    for (int i = 0; i < 64; i++) begin
      payload[i] = raw[i] ^ state[38] ^ state[57];
      state = {state[56:0], raw[i]};
    end
    return payload;
  endfunction

  function automatic bit offered_service();
    logic [63:0] payload;
    payload = offered_payload();
    return lane_valid && lane_block[1:0] == SYNC_CTRL && payload[7:0] == BT_SERVICE;
  endfunction

  function automatic bit offered_data();
    return lane_valid && lane_block[1:0] == SYNC_DATA;
  endfunction

  // Wait at falling edges until a block is offered
  task automatic wait_offer();
    /* verilator no_inline_task */
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!lane_valid && waited < OFFER_LIMIT);
    check(lane_valid, $sformatf("no block offered within %0d cycles", OFFER_LIMIT));
  endtask

  // Stall the lane from the next falling edge on
  // The receiver samples the stall flag at falling edges, so it is changed
  // just after a rising edge to avoid a race with that sample.
  task automatic lane_stall(bit stall);
    /* verilator no_inline_task */
    @(posedge clk);
    u_lane.force_stall = stall;
  endtask

  // Let exactly one held block through
  task automatic take_one_block();
    /* verilator no_inline_task */
    lane_stall(0);
    @(posedge clk);
    u_lane.force_stall = 1;
  endtask

  // Let blocks through one at a time until a service block is held
  task automatic hold_service_block(output bit found);
    /* verilator no_inline_task */
    int steps;
    found = 0;
    steps = 0;
    while (steps < STEP_LIMIT && !found) begin
      wait_offer();
      if (offered_service()) begin
        found = 1;
      end else begin
        take_one_block();
        steps++;
      end
    end
    check(found, $sformatf("no service block offered within %0d blocks", STEP_LIMIT));
    info($sformatf("blocks let through before the service block was held: %0d", steps));
  endtask

  // Queue a readback frame and note it as expected or as never to be sent
  task automatic queue_frame(logic [11:0] addr, bit expected, string what);
    /* verilator no_inline_task */
    bit error;
    logic [31:0] value;
    logic [31:0] mask;
    bit known;
    known = scoreboard_h.model.read_value(addr, value, mask) && mask == '1;
    u_apb.write(REG_READBACK, 32'(addr), error);
    check(!error, $sformatf("READBACK of 0x%03h (%s) refused", addr, what));
    if (expected) queue_expected.push_back('{addr, value, known, what});
  endtask

  // Pulse the register-file reset, optionally releasing the lane inside it
  task automatic pulse_presetn(int cycles_low, int release_at);
    /* verilator no_inline_task */
    if (counter_slack < scoreboard_h.model.pending.size() + 2) begin
      counter_slack = scoreboard_h.model.pending.size() + 2;
    end
    presetn = 0;
    for (int i = 0; i < cycles_low; i++) begin
      if (i == release_at) lane_stall(0);
      @(negedge clk);
    end
    presetn = 1;
  endtask

  // Check that the model took from the lane as many old frames as the test aimed at
  function automatic void expect_held_frames(int held);
    int settled;
    settled = scoreboard_h.model.reset_sent + int'(scoreboard_h.model.reset_due);
    check(settled == held && (held > 0 || !scoreboard_h.model.reset_open), $sformatf(
          "the model expects %0d frames from before the reset (%0d sent, old frames %s), the lane held %0d",
          settled,
          scoreboard_h.model.reset_sent,
          scoreboard_h.model.reset_open ? "open" : "ended",
          held
          ));
  endfunction

  // Run triggered traffic and expect served events
  task automatic queue_traffic(int count, string what);
    /* verilator no_inline_task */
    longint unsigned served_before;
    served_before = scoreboard_h.served_events;
    u_fast_cmd.period = 8;
    run_crossings(count);
    u_fast_cmd.period = 0;
    check(scoreboard_h.served_events >= served_before + longint'(count / 8 - 4), $sformatf(
          "%0d events served in %0d crossings %s",
          scoreboard_h.served_events - served_before,
          count,
          what
          ));
  endtask

  // Reset with a readback frame held on a stalled lane and three more queued
  task automatic reset_with_frame_held(bit release_in_reset, int serial, bit with_event = 1);
    /* verilator no_inline_task */
    bit found;
    logic [63:0] payload;
    logic [65:0] held_block;
    longint unsigned frames_before;
    string what;
    what = release_in_reset ? "lane released during the reset" : "lane released after the reset";
    if (!with_event) what = {what, ", no event waiting"};
    info($sformatf("register-file reset with a readback frame held on the stalled lane, %s", what));
    u_matrix.enable = 1;
    apb_write(REG_CAL_DELAY, 333 + serial);
    apb_write(REG_CAL_TAG, 21 + serial);
    apb_write(REG_MON_PERIOD, 4321 + serial);

    // Queue four frames behind a stalled lane, then a trigger
    lane_stall(1);
    wait_offer();
    frames_before = scoreboard_h.readback_frames;
    queue_frame(REG_CAL_DELAY, 1, "frame taken by the lane");
    queue_frame(REG_CAL_TAG, 0, "second frame");
    queue_frame(REG_MON_PERIOD, 0, "third frame");
    queue_frame(REG_LANE_CTRL, 0, "fourth frame");
    if (with_event) begin
      u_fast_cmd.send(FC_TRIG, TAG_W'(serial));

      // Wait until the event's words wait for the lane
      for (int waited = 0; waited < 4000 && !scoreboard_h.model.data_waiting(); waited++) begin
        @(negedge clk);
      end
      check(scoreboard_h.model.data_waiting(), "no event data waiting behind the stalled lane");
    end
    repeat (60) @(negedge clk);

    // Step until the first frame is held
    hold_service_block(found);
    payload = offered_payload();
    held_block = lane_block;
    check(
        payload[15:8] == SVC_READBACK && payload[31:16] == 16'(REG_CAL_DELAY) &&
              payload[63:32] == 32'(333 + serial),
        $sformatf(
        "held service block kind %0d of 0x%03h value %0d, expected the readback of CAL_DELAY %0d",
        payload[15:8],
        payload[31:16],
        payload[63:32],
        333 + serial
        ));
    check(scoreboard_h.readback_frames == frames_before, "readback frame sent before the hold");
    repeat (30) @(negedge clk);
    check(lane_valid && lane_block == held_block,
          "held service block not offered before the reset");

    // Reset the register file with the frame held
    queue_watch = 1;
    queue_taken = 0;
    pulse_presetn(8, release_in_reset ? 3 : -1);
    expect_held_frames(1);
    if (release_in_reset) begin
      check(queue_taken && queue_taken_in_reset, "held block not taken during the reset");
    end else begin
      check(!queue_taken, "held block taken while the lane was stalled");
      repeat (20) @(negedge clk);
      check(lane_valid && lane_block == held_block, "held service block changed by the reset");
      lane_stall(0);
    end

    // The held frame is sent whole and the others never
    for (int waited = 0; waited < 100 && !queue_taken; waited++) @(negedge clk);
    queue_watch = 0;
    check(queue_taken && queue_first_block == held_block, $sformatf(
          "first block after the stall %s the held service block",
          queue_taken ? "differs from" : "never taken, expected"
          ));
    queue_traffic(60, "after the reset");
    drain_events();
    check(scoreboard_h.readback_frames == frames_before + 1, $sformatf(
          "%0d readback frames after the reset with one frame held, expected 1",
          scoreboard_h.readback_frames - frames_before
          ));
  endtask

  // Reset with four frames queued behind an event on the lane
  task automatic reset_behind_event(bit stalled, int serial);
    /* verilator no_inline_task */
    longint unsigned frames_before;
    longint unsigned blocks_at_first;
    longint unsigned blocks_since;
    int blocks_wait;
    bit error;
    int waited;
    string what;
    what = stalled ? "lane stalled on a data block" : "lane running";
    info($sformatf("register-file reset with four frames queued behind an event, %s", what));
    u_matrix.enable = 1;
    apb_write(REG_LATENCY, 24 + serial);
    apb_write(REG_WINDOW, 3);

    // Build a large event behind the stalled lane, with one frame queued
    lane_stall(1);
    wait_offer();
    u_matrix.extra_hits = 30;
    u_matrix.extra_crossings = 4;
    u_fast_cmd.wait_strobes(4);
    u_fast_cmd.wait_strobes(scoreboard_h.model.act_latency - 1);
    u_fast_cmd.send(FC_TRIG, TAG_W'(serial));
    frames_before = scoreboard_h.readback_frames;
    queue_frame(REG_ID, 1, "frame sent before the event");
    for (waited = 0; waited < 4000 && !scoreboard_h.model.data_waiting(); waited++) begin
      @(negedge clk);
    end
    check(scoreboard_h.model.data_waiting(), "no event data waiting behind the stalled lane");
    repeat (120) @(negedge clk);

    // Release and wait for the first frame
    lane_stall(0);
    waited = 0;
    while (scoreboard_h.readback_frames == frames_before && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(scoreboard_h.readback_frames == frames_before + 1, "frame before the event never sent");
    blocks_at_first = u_lane.blocks;

    // Queue four frames while the event holds the lane
    queue_frame(REG_LATENCY, 0, "first frame behind the event");
    queue_frame(REG_WINDOW, 0, "second frame behind the event");
    queue_frame(REG_STATUS, 0, "third frame behind the event");
    queue_frame(REG_EVENTS, 0, "fourth frame behind the event");

    // Let a few event blocks pass, then catch a data block on the lane
    blocks_wait = int'(urange(4, 20));
    waited = 0;
    while (u_lane.blocks - blocks_at_first < longint'(blocks_wait) && waited < 20 * OFFER_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (stalled) begin
      lane_stall(1);
      for (int step = 0; step < STEP_LIMIT; step++) begin
        wait_offer();
        if (offered_data()) break;
        take_one_block();
      end
      repeat (10) @(negedge clk);
    end else begin
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!offered_data() && waited < OFFER_LIMIT);
    end
    blocks_since = u_lane.blocks - blocks_at_first;
    check(offered_data() && u_lane.in_event, "no data block offered at the reset");
    check(blocks_since < SPACING_BLOCKS, $sformatf(
          "%0d blocks since the last frame at the reset, the queue no longer waits", blocks_since));
    check(scoreboard_h.readback_frames == frames_before + 1, $sformatf(
          "%0d frames sent behind the event before the reset",
          scoreboard_h.readback_frames - frames_before - 1
          ));

    // Reset the register file with the four frames waiting
    pulse_presetn(6, -1);
    expect_held_frames(0);
    if (stalled) begin

      // The emptied queue takes four frames and refuses a fifth
      queue_frame(REG_LOST_HITS, 1, "first frame after the reset");
      queue_frame(REG_LATE_HITS, 1, "second frame after the reset");
      queue_frame(REG_TRIG_LOST, 1, "third frame after the reset");
      queue_frame(REG_SKIPPED, 1, "fourth frame after the reset");
      u_apb.write(REG_READBACK, 32'(REG_ID), error);
      check(error, "fifth READBACK after the reset accepted with the lane stalled");
      lane_stall(0);
    end
    info($sformatf("reset %0d blocks after the last frame", blocks_since));

    // The event ends whole and only the new frames follow
    waited = 0;
    while (u_lane.in_event && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    check(!u_lane.in_event, "event behind the reset never ended");
    queue_traffic(60, "after the reset");
    drain_events();
    check(scoreboard_h.readback_frames == frames_before + 1 + (stalled ? 4 : 0), $sformatf(
          "%0d readback frames after the reset, expected %0d",
          scoreboard_h.readback_frames - frames_before - 1,
          stalled ? 4 : 0
          ));
  endtask

  task automatic test_apb_reset_queue();
    /* verilator no_inline_task */
    bit error;
    int first;
    int count;
    frame_expect_t expected;
    hits_mean = 3;
    drain = 8;
    start_up(20, 4);
    run_crossings(40);
    first = scoreboard_h.readback_log.size();

    // A frame held on the stalled lane, with and without event words behind it
    reset_with_frame_held(1, 0);
    run_crossings(20);
    reset_with_frame_held(0, 1);
    run_crossings(20);
    reset_with_frame_held(1, 2, 0);
    run_crossings(20);
    reset_with_frame_held(0, 3, 0);
    run_crossings(20);

    // Frames waiting behind a data frame
    reset_behind_event(1, 0);
    run_crossings(20);
    reset_behind_event(0, 1);
    run_crossings(20);

    // Registers hold their defaults and the queue takes four frames again
    info("four READBACK writes behind the stalled lane after the resets");
    u_matrix.enable = 1;
    read_expect(REG_CAL_DELAY, 0, 100);
    read_expect(REG_WINDOW, 0, WIN_RESET);
    lane_stall(1);
    wait_offer();
    queue_frame(REG_ID, 1, "first frame at the end");
    queue_frame(REG_CAL_DELAY, 1, "second frame at the end");
    queue_frame(REG_CAL_TAG, 1, "third frame at the end");
    queue_frame(REG_MON_PERIOD, 1, "fourth frame at the end");
    u_apb.write(REG_READBACK, 32'(REG_LATENCY), error);
    check(error, "fifth READBACK accepted with four frames queued");
    lane_stall(0);
    wait_readbacks(2000);
    queue_traffic(60, "at the end");
    drain_events();
    check_counters();

    // Compare every readback frame of the test with the expected list
    count = scoreboard_h.readback_log.size() - first;
    check(count == queue_expected.size(), $sformatf(
          "%0d readback frames in all, expected %0d", count, queue_expected.size()));
    for (int i = 0; i < count; i++) begin
      if (i >= queue_expected.size()) begin
        check(0, $sformatf(
              "readback frame %0d of 0x%03h value %0d was never expected",
              i,
              scoreboard_h.readback_log[first+i].addr,
              scoreboard_h.readback_log[first+i].value
              ));
        continue;
      end
      expected = queue_expected[i];
      check(
          scoreboard_h.readback_log[first+i].addr == 16'(expected.addr) &&
                (!expected.value_known ||
                 scoreboard_h.readback_log[first+i].value == expected.value),
          $sformatf(
          "readback frame %0d of 0x%03h value %0d, expected the %s of 0x%03h value %0d",
          i,
          scoreboard_h.readback_log[first+i].addr,
          scoreboard_h.readback_log[first+i].value,
          expected.what,
          expected.addr,
          expected.value
          ));
    end
    info($sformatf("%0d readback frames compared with the expected list", count));
  endtask

  // Registers whose readback frames the raw and offset tests queue, with distinct values
  localparam int SWEEP_FRAMES = 6;
  localparam logic [11:0] SWEEP_REGS[SWEEP_FRAMES] = '{
      REG_CAL_DELAY,
      REG_CAL_TAG,
      REG_MON_PERIOD,
      REG_LATENCY,
      REG_WINDOW,
      REG_LANE_CTRL
  };

  // Program distinct values into the swept registers
  task automatic program_sweep_regs(int serial);
    /* verilator no_inline_task */
    apb_write(REG_CAL_DELAY, 200 + serial);
    apb_write(REG_CAL_TAG, serial % 32);
    apb_write(REG_MON_PERIOD, 3000 + serial);
    apb_write(REG_LATENCY, 400 - serial);
    apb_write(REG_WINDOW, 1 + serial % 3);
    apb_write(REG_LANE_CTRL, 0);
  endtask

  // Ask for a lane mode and wait until it is in force
  task automatic set_lane_raw(bit raw);
    /* verilator no_inline_task */
    int waited;
    lane_raw_request = raw;
    waited = 0;
    while (lane_raw !== raw && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(lane_raw === raw, $sformatf("o_lane_raw still %b 200 cycles after the request %0d",
                                      lane_raw, raw));
    if (raw) info($sformatf("lane in raw mode after %0d cycles", waited));
    else info($sformatf("lane in normal mode after %0d cycles", waited));
  endtask

  // Compare the readback frames since an entry of the log with the expected list
  task automatic compare_log(int first, string what);
    /* verilator no_inline_task */
    int count;
    frame_expect_t expected;
    count = scoreboard_h.readback_log.size() - first;
    check(count == queue_expected.size(), $sformatf(
          "%s: %0d readback frames, expected %0d", what, count, queue_expected.size()));
    for (int i = 0; i < count && i < queue_expected.size(); i++) begin
      expected = queue_expected[i];
      check(scoreboard_h.readback_log[first+i].addr == 16'(expected.addr) &&
                (!expected.value_known ||
                 scoreboard_h.readback_log[first+i].value == expected.value), $sformatf(
            "%s: readback frame %0d of 0x%03h value %0d, expected the %s of 0x%03h value %0d",
            what,
            i,
            scoreboard_h.readback_log[first+i].addr,
            scoreboard_h.readback_log[first+i].value,
            expected.what,
            expected.addr,
            expected.value
            ));
    end
  endtask

  // Reset with frames held on a stalled raw lane
  // With at least two frames queued the lane holds the first two, and only
  // those may arrive. An APB read of CAL_DELAY goes in the first cycle after
  // the reset.
  task automatic raw_reset_held(int frames, int cycles_low, int serial);
    /* verilator no_inline_task */
    logic [31:0] value;
    logic [65:0] held_block;
    bit error;
    int first;
    int held;
    int waited;
    held = frames < 2 ? frames : 2;
    info($sformatf("raw lane stalled with %0d readback frames queued, reset of %0d cycles", frames,
                   cycles_low));
    program_sweep_regs(serial);
    set_lane_raw(1);
    lane_stall(1);
    repeat (10) @(negedge clk);
    check(!lane_valid, "raw lane offers a block with nothing queued");

    // Queue the frames one by one so the lane can take the first two
    queue_expected.delete();
    first = scoreboard_h.readback_log.size();
    for (int i = 0; i < frames; i++) begin
      queue_frame(SWEEP_REGS[i], i < 2, $sformatf("frame F%0d", i + 1));
      repeat (3) @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (frames > 0) check(offered_service(), "no service block offered on the stalled raw lane");
    else check(!lane_valid, "raw lane offers a block with nothing queued");
    held_block = lane_block;

    // Reset, read in the first cycle after it, and keep the lane stalled a while
    pulse_presetn(cycles_low, -1);
    u_apb.transfer(0, REG_CAL_DELAY, 0, 0, value, error, 1);
    check(!error && value == 100, $sformatf(
          "CAL_DELAY reads %0d error %0d in the first cycle after the reset", value, error));
    check(scoreboard_h.model.reset_raw && scoreboard_h.model.reset_bound == LANE_FRAMES_RAW,
          $sformatf("the model took the reset for raw mode %0d with room for %0d frames",
                    scoreboard_h.model.reset_raw, scoreboard_h.model.reset_bound));
    repeat (20) @(negedge clk);
    if (frames > 0) begin
      check(lane_valid && lane_block == held_block, "held raw block changed by the reset");
    end

    // Release and wait for the held frames
    lane_stall(0);
    waited = 0;
    while (scoreboard_h.readback_log.size() - first < held && waited < OFFER_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    repeat (100) @(negedge clk);
    info($sformatf("%0d of %0d frames arrived after the reset, %0d expected, at most %0d allowed",
                   scoreboard_h.readback_log.size() - first, frames, held, LANE_FRAMES_RAW));
    compare_log(first, $sformatf("raw lane with %0d frames queued", frames));
    set_lane_raw(0);
    run_crossings(10);
  endtask

  task automatic test_svc_reset_raw();
    /* verilator no_inline_task */
    hits_mean = 2;
    drain = 8;
    start_up(20, 4);
    run_crossings(20);
    raw_reset_held(SWEEP_FRAMES, 1, 0);
    raw_reset_held(SWEEP_FRAMES, 6, 1);
    raw_reset_held(1, 3, 2);
    raw_reset_held(2, 1, 3);
    raw_reset_held(0, 2, 4);
    drain_events();
    check_counters();
  endtask

  // Reset at each offset from a burst of four readback frames on a running lane
  // The frame offered in R + 1 or R + 2 must arrive, and no other one.
  task automatic test_svc_reset_offset();
    /* verilator no_inline_task */
    int first;
    int arrived;
    int expected;
    int cases[3];
    bit offered[2];
    logic [63:0] payload[2];
    longint unsigned reset_at;
    string where;
    hits_mean = 2;
    drain = 8;
    start_up(20, 4);
    run_crossings(20);
    cases = '{0, 0, 0};
    for (int offset = 0; offset < 24; offset++) begin
      program_sweep_regs(offset);
      wait_readbacks(400);
      repeat (int'(urange(0, 5))) @(negedge clk);
      for (int i = 0; i < 4; i++) queue_frame(SWEEP_REGS[i], 0, "swept frame");
      repeat (offset) @(negedge clk);
      first = scoreboard_h.readback_log.size();

      // Pulse the reset and note the offers of R + 1 and R + 2
      presetn = 0;
      for (int i = 0; i < 2; i++) begin
        @(negedge clk);
        offered[i] = offered_service();
        payload[i] = offered_payload();
      end
      repeat (urange(0, 3)) @(negedge clk);
      presetn = 1;
      reset_at = scoreboard_h.model.reset_cycle;
      repeat (60) @(negedge clk);

      // Count the frames taken after R
      arrived = 0;
      for (int i = first; i < scoreboard_h.readback_log.size(); i++) begin
        if (scoreboard_h.readback_log[i].cycle > reset_at) arrived++;
      end
      expected = (offered[0] || offered[1]) ? 1 : 0;
      where = offered[0] ? "R + 1" : offered[1] ? "R + 2" : "neither";
      cases[offered[0] ? 0 : offered[1] ? 1 : 2]++;
      info($sformatf("offset %0d: frame offered in %s, %0d old frames arrived, expected exactly %0d",
                     offset, where, arrived, expected));
      check(arrived == expected, $sformatf(
            "offset %0d: %0d frames from before the reset arrived, expected %0d", offset, arrived,
            expected));
      if (expected == 1 && arrived >= 1) begin
        logic [63:0] held;
        held = offered[0] ? payload[0] : payload[1];
        for (int i = first; i < scoreboard_h.readback_log.size(); i++) begin
          if (scoreboard_h.readback_log[i].cycle > reset_at) begin
            check(scoreboard_h.readback_log[i].addr == held[31:16] &&
                      scoreboard_h.readback_log[i].value == held[63:32], $sformatf(
                  "offset %0d: frame of 0x%03h arrived, the lane offered 0x%03h", offset,
                  scoreboard_h.readback_log[i].addr, held[31:16]));
            break;
          end
        end
      end
    end
    info($sformatf("resets with the frame offered in R + 1: %0d, in R + 2: %0d, none: %0d",
                   cases[0], cases[1], cases[2]));
    check(cases[0] > 0 && cases[1] > 0 && cases[2] > 0,
          "the offsets did not reach every case of the normal-mode rule");
    drain_events();
    check_counters();
  endtask
