// Lane unit testbench

module tb_lane;
  import tgr_pkg::*;

  localparam int SCRAMBLER_W = 58;
  localparam int PRBS_W = 31;
  localparam int FAR = 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic word_valid = 1'b0;
  lane_word_t word = '0;
  logic word_ready;
  logic prbs_req = 1'b0;
  logic raw_req = 1'b0;
  logic svc_valid = 1'b0;
  service_t svc = '0;
  logic svc_ready;
  logic lane_valid;
  logic [65:0] lane_block;
  logic lane_ready = 1'b0;
  logic prbs_active;
  logic raw_active;
  logic block_tick;

  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;
  int ready_percent = 100;
  bit words_on = 1;

  // Sources and what the lane has taken from them
  lane_word_t words[$];
  service_t svcs[$];
  lane_word_t sent_words[$];
  service_t sent_svcs[$];
  lane_word_t preload[$];

  // What waited beside each word and service frame when the lane took it
  bit sent_word_svc[$];
  bit sent_svc_word[$];

  // Receiver state
  logic [SCRAMBLER_W-1:0] descrambler;
  logic [PRBS_W-1:0] prbs_history;
  bit rx_in_event = 0;
  bit rx_in_prbs = 0;
  bit expect_reset_idle = 1;
  bit expect_exit_idle = 0;
  int since_service = FAR;
  int blocks = 0;
  int idle_blocks = 0;
  int word_blocks = 0;
  int service_blocks = 0;
  int prbs_blocks = 0;
  int prbs_exits = 0;
  int events_seen = 0;
  int prbs_mid_event = 0;

  // Raw mode state
  int raw_blocks = 0;
  int raw_rises = 0;
  int raw_falls = 0;
  int raw_mid_event = 0;
  int raw_from_prbs = 0;
  int accepted = 0;
  int frames_taken = 0;
  bit src_in_event = 0;
  logic prev_level = 1'b0;
  logic [3:0] hist_raw = '0;
  longint unsigned last_tick = 0;
  longint unsigned level_fall = 0;
  bit fall_pending = 0;
  bit last_take_raw = 0;
  longint unsigned reset_cycle = 0;
  longint unsigned first_handshake = 0;
  bit first_block_seen = 0;
  bit first_block_raw = 0;
  lane_word_t first_block_word;
  int ticks = 0;

  // Timing and pick-time state
  bit have_take = 0;
  longint unsigned last_take = 0;
  bit ready_since_take = 0;
  logic prev_valid = 1'b0;
  logic prev_ready = 1'b0;
  logic [65:0] prev_block = '0;
  logic [2:0] hist_word = '0;
  logic [2:0] hist_svc = '0;
  logic [2:0] hist_prbs = '0;
  bit pick_word = 0;
  bit pick_svc = 0;
  bit pick_prbs = 0;
  bit pick_raw = 0;

  tgr_lane u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_word_valid (word_valid),
      .i_word       (word),
      .o_word_ready (word_ready),
      .i_prbs       (prbs_req),
      .i_raw        (raw_req),
      .i_svc_valid  (svc_valid),
      .i_svc        (svc),
      .o_svc_ready  (svc_ready),
      .o_lane_valid (lane_valid),
      .o_lane_block (lane_block),
      .i_lane_ready (lane_ready),
      .o_prbs_active(prbs_active),
      .o_raw_active (raw_active),
      .o_block_tick (block_tick)
  );

  always #1 clk = !clk;

  // Record one check
  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_lane: FAIL at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Queue one event of random words
  function automatic void add_event(int data_count);
    lane_word_t entry;
    entry.ctrl = 1'b1;
    entry.payload = {$urandom, $urandom};
    entry.payload[7:0] = BT_HEADER;
    words.push_back(entry);
    for (int n = 0; n < data_count; n++) begin
      entry.ctrl = 1'b0;
      entry.payload = {$urandom, $urandom};
      words.push_back(entry);
    end
    entry.ctrl = 1'b1;
    entry.payload = {$urandom, $urandom};
    entry.payload[7:0] = BT_TRAILER;
    words.push_back(entry);
  endfunction

  // Queue one random service frame
  function automatic void add_service();
    service_t entry;
    entry.kind  = ($urandom_range(0, 1) == 0) ? SVC_READBACK : SVC_MONITOR;
    entry.addr  = 16'($urandom_range(0, 25) * 4);
    entry.value = $urandom;
    svcs.push_back(entry);
  endfunction

  // Descramble one payload serially, P[0] first
  function automatic logic [63:0] descramble(logic [63:0] raw);
    logic [63:0] payload;
    for (int i = 0; i < 64; i++) begin
      payload[i]  = raw[i] ^ descrambler[38] ^ descrambler[57];
      descrambler = {descrambler[SCRAMBLER_W-2:0], raw[i]};
    end
    return payload;
  endfunction

  // Compare one PRBS block with a serial generator
  function automatic void check_prbs(logic [63:0] raw);
    logic [63:0] expected;
    if (!rx_in_prbs) prbs_history = '1;
    for (int i = 0; i < 64; i++) begin
      expected[i]  = prbs_history[30] ^ prbs_history[27];
      prbs_history = {prbs_history[PRBS_W-2:0], expected[i]};
    end
    check(raw == expected, $sformatf("PRBS payload %016h, expected %016h", raw, expected));
  endfunction

  // Check a block that carries an event word
  // A raw word is judged by what waited when the lane took it, a paced one by
  // what waited in its pick slot.
  function automatic void check_word(logic ctrl, logic [63:0] payload, bit raw);
    lane_word_t front;
    bit svc_waited;
    check(sent_words.size() != 0, "event block with no word taken");
    if (sent_words.size() == 0) return;
    front = sent_words.pop_front();
    svc_waited = sent_word_svc.pop_front();
    check(front.ctrl == ctrl && front.payload == payload, $sformatf(
          "event block %0d/%016h, expected %0d/%016h", ctrl, payload, front.ctrl, front.payload));
    if (raw) begin
      // Inside a raw event the words go first, so only a header can lose
      // its slot to a due service frame.
      check(!(svc_waited && since_service >= SERVICE_SPACING - 1 && !rx_in_event),
            "raw event word sent while a due service frame waited");
    end else begin
      check(!(pick_svc && since_service >= SERVICE_SPACING - 1),
            "event word sent while a due service frame waited");
      check(!(pick_prbs && !rx_in_event), "event word sent outside an event with PRBS requested");
    end
    word_blocks++;
    frames_taken++;
  endfunction

  // Check a block that carries a service frame
  function automatic void check_service(logic [63:0] payload, bit raw);
    service_t front;
    bit word_waited;
    check(sent_svcs.size() != 0, "service block with no frame taken");
    if (sent_svcs.size() != 0) begin
      front = sent_svcs.pop_front();
      word_waited = sent_svc_word.pop_front();
      check(payload == {front.value, front.addr, front.kind, BT_SERVICE}, $sformatf(
            "service payload %016h", payload));
      if (raw) begin
        check(!word_waited || since_service >= SERVICE_SPACING - 1, $sformatf(
              "raw service frame %0d blocks after the previous one with words waiting",
              since_service + 1
              ));
      end
    end
    if (!raw) begin
      check(!pick_word || since_service >= SERVICE_SPACING - 1, $sformatf(
            "service frame %0d blocks after the previous one with words waiting", since_service + 1
            ));
      check(!(pick_prbs && !rx_in_event), "service frame sent with PRBS requested");
    end
    service_blocks++;
    frames_taken++;
    since_service = 0;
  endfunction

  // Take a raw block, which is sent unscrambled
  // The descrambler is left alone, because the scrambler of the lane holds
  // its state through raw mode.
  function automatic void take_raw(logic [1:0] sync, logic [63:0] payload);
    raw_blocks++;
    expect_reset_idle = 0;
    if (!first_block_seen) begin
      first_block_raw = 1;
      first_block_word.ctrl = (sync == SYNC_CTRL);
      first_block_word.payload = payload;
    end
    first_block_seen = 1;
    if (sync == SYNC_DATA) begin
      check(rx_in_event, "raw data block outside an event");
      check_word(1'b0, payload, 1);
      since_service++;
      return;
    end
    unique case (payload[7:0])
      BT_HEADER: begin
        check(!rx_in_event, "raw header inside an event");
        check_word(1'b1, payload, 1);
        rx_in_event = 1;
      end
      BT_TRAILER: begin
        check(rx_in_event, "raw trailer outside an event");
        check_word(1'b1, payload, 1);
        rx_in_event = 0;
        events_seen++;
      end
      BT_SERVICE: begin
        check(!rx_in_event, "raw service frame inside an event");
        check_service(payload, 1);
        return;
      end
      BT_IDLE: begin
        check(0, "idle sent in raw mode");
      end
      default: begin
        check(0, $sformatf("raw control block of type %02h", payload[7:0]));
      end
    endcase
    since_service++;
  endfunction

  // Handle one block taken from the lane
  function automatic void take_block(logic [65:0] block, logic level);
    logic [1:0] sync;
    logic [63:0] raw;
    logic [63:0] payload;
    bit exempt;
    string after;
    blocks++;
    sync = block[1:0];
    raw  = block[65:2];
    check(sync == SYNC_DATA || sync == SYNC_CTRL, $sformatf("bad sync header %b", sync));
    if (level) begin
      take_raw(sync, raw);
      return;
    end
    first_block_seen = 1;

    // Take PRBS blocks outside events
    if (sync == SYNC_DATA && !rx_in_event) begin
      check(pick_prbs, "PRBS block without a request");
      check(!pick_raw, "PRBS block picked with raw mode requested");
      check(!expect_reset_idle, "PRBS block first after reset");
      check(prbs_active, "PRBS block with the mode not shown");
      check_prbs(raw);
      rx_in_prbs = 1;
      prbs_blocks++;
      since_service++;
      return;
    end
    if (rx_in_prbs) begin
      rx_in_prbs = 0;
      expect_exit_idle = 1;
      prbs_exits++;
    end
    payload = descramble(raw);
    exempt  = expect_reset_idle || expect_exit_idle;
    if (exempt) begin
      after = expect_reset_idle ? "reset" : "PRBS mode";
      check(sync == SYNC_CTRL && payload == {56'd0, BT_IDLE}, $sformatf(
            "first block after %s is %b/%016h, not an idle", after, sync, payload));
      expect_reset_idle = 0;
      expect_exit_idle  = 0;
      idle_blocks++;
      since_service++;
      return;
    end

    // Check data, control and service blocks
    if (sync == SYNC_DATA) begin
      check_word(1'b0, payload, 0);
      since_service++;
      return;
    end
    unique case (payload[7:0])
      BT_IDLE: begin
        check(payload[63:8] == '0, $sformatf("idle with payload %016h", payload));
        check(!pick_word && !pick_svc, "idle sent while a word or a service frame waited");
        check(!(pick_prbs && !rx_in_event), "idle sent with PRBS requested");
        idle_blocks++;
      end
      BT_HEADER: begin
        check(!rx_in_event, "header inside an event");
        check_word(1'b1, payload, 0);
        rx_in_event = 1;
      end
      BT_TRAILER: begin
        check(rx_in_event, "trailer outside an event");
        check_word(1'b1, payload, 0);
        rx_in_event = 0;
        events_seen++;
      end
      BT_SERVICE: begin
        check_service(payload, 0);
        return;
      end
      default: begin
        check(0, $sformatf("control block of type %02h", payload[7:0]));
      end
    endcase
    since_service++;
  endfunction

  // Drive the sources and the serializer
  always @(posedge clk) begin
    cycle++;

    // Track what the lane saw when it chose its next block
    // The raw request is registered in the lane, so a paced pick acts on the
    // request of the cycle before it.
    hist_word = {hist_word[1:0], word_valid};
    hist_svc  = {hist_svc[1:0], svc_valid};
    hist_prbs = {hist_prbs[1:0], prbs_req};
    hist_raw  = {hist_raw[2:0], raw_req};
    if (lane_valid && !prev_valid) begin
      pick_word = hist_word[2];
      pick_svc  = hist_svc[2];
      pick_prbs = hist_prbs[2];
      pick_raw  = hist_raw[3];
    end

    if (!rst_n) begin
      check(!lane_valid, "block offered during reset");
      check(!(svc_valid && svc_ready), "service frame taken during reset");
      check(!(word_valid && word_ready), "word taken during reset");
      check(raw_active == raw_req, "mode level differs from the raw request in reset");
      descrambler = '1;
      rx_in_event = 0;
      rx_in_prbs = 0;
      expect_reset_idle = 1;
      expect_exit_idle = 0;
      since_service = FAR;
      have_take = 0;
      sent_words.delete();
      sent_svcs.delete();
      sent_word_svc.delete();
      sent_svc_word.delete();
      words = preload;
      word_valid <= words_on && words.size() != 0;
      if (words.size() != 0) word <= words[0];
      accepted = 0;
      frames_taken = 0;
      src_in_event = 0;
      fall_pending = 0;
      last_take_raw = 0;
      last_tick = cycle - 3;
      reset_cycle = cycle;
      first_handshake = 0;
      first_block_seen = 0;
      first_block_raw = 0;
    end else begin

      // Check where the mode level moves
      // Every block taken from the sources must have left the lane, and the
      // frame of the sources must be closed. Leaving raw mode restarts the
      // monitor slot, because the first paced block is timed from there.
      if (raw_active != prev_level) begin
        check(accepted == frames_taken, $sformatf(
              "mode level changed with %0d blocks in the lane", accepted - frames_taken));
        check(!src_in_event, "mode level changed inside an event");
        check(raw_active == hist_raw[2], "mode level moved away from the request");
        if (raw_active) begin
          raw_rises++;
          if (rx_in_prbs) raw_from_prbs++;
          rx_in_prbs = 0;
        end else begin
          raw_falls++;
          expect_exit_idle = 1;
          level_fall = cycle;
          fall_pending = 1;
          last_tick = cycle - 1;
        end
      end
      check(!(raw_active && prbs_active), "PRBS mode shown in raw mode");

      // Check the raw lane against the blocks it holds
      if (raw_active) begin
        check(lane_valid == (accepted > frames_taken), $sformatf(
              "raw valid %0d with %0d blocks in the lane", lane_valid, accepted - frames_taken));
        if (src_in_event || hist_raw[1]) begin
          if (accepted - frames_taken <= 1) begin
            if (!svc_valid) check(word_ready, "raw lane with room refused a word");
            if (svc_valid && !word_valid) begin
              check(svc_ready, "raw lane with room refused a service frame");
            end
          end
        end else begin
          check(!word_ready && !svc_ready, "raw lane took a block with raw mode ended");
        end
      end

      // Check the block tick against the monitor slots
      if (raw_active) begin
        check(block_tick == (lane_ready && cycle - last_tick >= 64'(BLOCK_CYCLES)), $sformatf(
              "raw slot tick %0d, %0d cycles after the previous tick", block_tick, cycle - last_tick
              ));
      end else begin
        check(block_tick == (lane_valid && lane_ready), "block tick differs from the take");
      end
      if (block_tick) begin
        last_tick = cycle;
        ticks++;
      end

      // Check block spacing and holding
      if (lane_valid && have_take && !raw_active) begin
        check(cycle - last_take >= 64'(BLOCK_CYCLES), $sformatf(
              "block offered %0d cycles after the previous one", cycle - last_take));
      end
      if (prev_valid && !prev_ready) begin
        check(lane_valid && lane_block == prev_block, "block changed while stalled");
        check(raw_active == prev_level, "mode level changed under a stalled block");
      end
      if (have_take && cycle - last_take == 64'(BLOCK_CYCLES) && ready_since_take && !raw_active
          && !last_take_raw) begin
        check(lane_valid, "no block at full rate with the lane ready");
      end
      if (fall_pending && !raw_active && cycle == level_fall + 64'(BLOCK_CYCLES - 1)) begin
        check(lane_valid, "no block within a block time after leaving raw mode");
        fall_pending = 0;
      end
      ready_since_take = ready_since_take && lane_ready;
      if (lane_valid && lane_ready) begin
        take_block(lane_block, raw_active);
        have_take = 1;
        last_take = cycle;
        last_take_raw = raw_active;
        ready_since_take = 1;
      end

      // Hand over words and service frames
      if (word_valid && word_ready) begin
        if (first_handshake == 0) first_handshake = cycle;
        if (word.ctrl && word.payload[7:0] == BT_HEADER) src_in_event = 1;
        if (word.ctrl && word.payload[7:0] == BT_TRAILER) src_in_event = 0;
        sent_words.push_back(words.pop_front());
        sent_word_svc.push_back(svc_valid);
        accepted++;
      end
      if (svc_valid && svc_ready) begin
        if (first_handshake == 0) first_handshake = cycle;
        sent_svcs.push_back(svcs.pop_front());
        sent_svc_word.push_back(word_valid);
        accepted++;
      end
      if (!(word_valid && !word_ready)) begin
        word_valid <= words_on && words.size() != 0;
        if (words.size() != 0) word <= words[0];
      end
    end
    if (!(svc_valid && !svc_ready)) begin
      svc_valid <= svcs.size() != 0;
      if (svcs.size() != 0) svc <= svcs[0];
    end
    prev_valid = lane_valid && rst_n;
    prev_ready = lane_ready;
    prev_block = lane_block;
    prev_level = raw_active;
    lane_ready <= $urandom_range(0, 99) < ready_percent;
  end

  // Wait for a number of blocks
  task automatic wait_blocks(int count);
    int target;
    target = blocks + count;
    while (blocks < target) @(posedge clk);
  endtask

  // Wait until every queued word has been sent
  task automatic drain();
    int guard;
    guard = 0;
    while ((words.size() != 0 || sent_words.size() != 0 || svcs.size() != 0
            || sent_svcs.size() != 0) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 200000, "timed out waiting for the lane");
  endtask

  // Run the paced sequence
  task automatic run_paced();
    int start_blocks;
    int start_services;
    int start_words;
    int prbs_start;
    $display("tb_lane: reset, idles at full rate");
    descrambler = '1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_blocks(20);
    check(idle_blocks == 20, $sformatf("%0d idles of the first 20 blocks", idle_blocks));

    // Send events with stalls and occasional service frames
    $display("tb_lane: events under random stalls");
    ready_percent = 60;
    for (int n = 0; n < 60; n++) begin
      add_event($urandom_range(0, 12));
      if ($urandom_range(0, 3) == 0) add_service();
    end
    drain();
    check(events_seen == 60, $sformatf("%0d of 60 events seen", events_seen));

    // Keep words and service frames waiting at full rate
    $display("tb_lane: service spacing with data waiting");
    ready_percent = 100;
    for (int n = 0; n < 60; n++) add_event(20);
    for (int n = 0; n < 30; n++) add_service();
    wait_blocks(10);
    start_blocks   = blocks;
    start_services = service_blocks;
    wait_blocks(640);
    check(service_blocks - start_services == 20, $sformatf(
          "%0d service frames in 640 blocks with data waiting", service_blocks - start_services));
    drain();

    // Send a service frame on an idle lane at once
    $display("tb_lane: service frame with no data waiting");
    wait_blocks(4);
    start_services = service_blocks;
    add_service();
    wait_blocks(3);
    check(service_blocks == start_services + 1, "service frame on an idle lane delayed");

    // Enter and leave PRBS mode at random points of the event stream
    for (int round = 0; round < 8; round++) begin
      $display("tb_lane: PRBS round %0d", round);
      ready_percent = (round % 2 == 0) ? 100 : 70;
      for (int n = 0; n < 6; n++) add_event($urandom_range(0, 10));
      if (round % 3 == 0) add_service();
      repeat ($urandom_range(1, 150)) @(posedge clk);
      prbs_start = prbs_blocks;
      if (rx_in_event) prbs_mid_event++;
      prbs_req <= 1'b1;
      repeat ($urandom_range(250, 600)) @(posedge clk);
      check(prbs_active, "PRBS mode not in force after the request");
      prbs_req <= 1'b0;
      wait_blocks(3);
      check(!prbs_active, "PRBS mode still in force after the request ended");
      check(prbs_blocks > prbs_start, "no PRBS block sent");
      drain();
    end
    $display("tb_lane: %0d of 8 PRBS requests came inside an event", prbs_mid_event);
    check(prbs_exits == 8, $sformatf("%0d PRBS exits seen, expected 8", prbs_exits));

    // Reset the core with a header held by a stalled lane
    $display("tb_lane: core reset with a header pending");
    ready_percent = 0;
    add_event(4);
    repeat (40) @(posedge clk);
    check(lane_valid, "no block held by the stalled lane");
    add_service();
    rst_n <= 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    ready_percent = 100;
    wait_blocks(3);
    start_words = word_blocks;
    add_event(3);
    drain();
    check(word_blocks == start_words + 5, "event after the reset not sent whole");
    check(expect_reset_idle == 0, "no block after the reset");

  endtask

  // Run the raw sequence
  task automatic run_raw();
    int start_blocks;
    int start_services;
    int start_ticks;
    int start_words;
    int start_prbs;
    lane_word_t header;
    service_t frame;

    // Follow the request through the reset, then take a word at once
    $display("tb_lane: raw: level in reset, word taken in the first cycle after it");
    descrambler = '1;
    for (int n = 0; n < 12; n++) begin
      raw_req <= 1'($urandom_range(0, 1));
      @(posedge clk);
    end
    raw_req <= 1'b1;
    add_event(3);
    header  = words[0];
    preload = words;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    preload.delete();
    drain();
    check(first_handshake == reset_cycle + 1, $sformatf(
          "first word taken %0d cycles after the reset", first_handshake - reset_cycle));
    check(first_block_raw && first_block_word == header,
          "first block after a reset in raw mode is not the raw header");

    // Send a block every cycle
    $display("tb_lane: raw: blocks at full rate");
    ready_percent = 100;
    for (int n = 0; n < 40; n++) add_event(20);
    wait_blocks(20);
    start_blocks = blocks;
    repeat (400) @(posedge clk);
    check(blocks - start_blocks == 400, $sformatf(
          "%0d raw blocks in 400 cycles with words waiting", blocks - start_blocks));
    drain();

    // Send events with stalls and occasional service frames
    $display("tb_lane: raw: events under random stalls");
    ready_percent = 60;
    for (int n = 0; n < 60; n++) begin
      add_event($urandom_range(0, 12));
      if ($urandom_range(0, 3) == 0) add_service();
    end
    drain();

    // Keep words and service frames waiting at full rate
    $display("tb_lane: raw: service spacing with data waiting");
    ready_percent = 100;
    for (int n = 0; n < 60; n++) add_event(20);
    for (int n = 0; n < 30; n++) add_service();
    wait_blocks(10);
    start_services = service_blocks;
    wait_blocks(640);
    // Events of 22 blocks let a due service frame out only between events,
    // which is every second event boundary, so 14 fit in 640 blocks.
    check(service_blocks - start_services == 14, $sformatf(
          "%0d raw service frames in 640 blocks with data waiting", service_blocks - start_services
          ));
    drain();

    // Count monitor slots on an empty and on a full raw lane
    $display("tb_lane: raw: monitor slots");
    start_ticks = ticks;
    repeat (600) @(posedge clk);
    check(ticks - start_ticks == 600 / BLOCK_CYCLES, $sformatf(
          "%0d monitor slots in 600 cycles on an empty raw lane", ticks - start_ticks));
    for (int n = 0; n < 30; n++) add_event(20);
    wait_blocks(10);
    start_ticks  = ticks;
    start_blocks = blocks;
    repeat (600) @(posedge clk);
    check(ticks - start_ticks == 600 / BLOCK_CYCLES, $sformatf(
          "%0d monitor slots in 600 cycles on a full raw lane", ticks - start_ticks));
    check(blocks - start_blocks == 600, $sformatf(
          "%0d raw blocks in 600 cycles on a full raw lane", blocks - start_blocks));
    drain();

    // Change the mode at random points of the event stream
    for (int round = 0; round < 12; round++) begin
      $display("tb_lane: raw: mode round %0d", round);
      ready_percent = (round % 2 == 0) ? 100 : 70;
      for (int n = 0; n < 8; n++) add_event($urandom_range(0, 10));
      if (round % 3 == 0) add_service();
      if (round % 4 == 1) prbs_req <= 1'b1;
      for (int change = $urandom_range(1, 3); change > 0; change--) begin
        repeat ($urandom_range(1, 120)) @(posedge clk);
        if (src_in_event) raw_mid_event++;
        raw_req <= !raw_req;
      end
      repeat ($urandom_range(50, 200)) @(posedge clk);
      prbs_req <= 1'b0;
      drain();
      repeat (20) @(posedge clk);
      check(raw_active == raw_req, "mode level does not follow a steady request");
    end
    $display("tb_lane: raw: %0d of the mode requests came inside an event", raw_mid_event);
    check(raw_mid_event > 0, "no mode request came inside an event");

    // Take over from PRBS mode and hand back to it
    $display("tb_lane: raw: raw request over PRBS mode");
    raw_req <= 1'b0;
    ready_percent = 100;
    repeat (20) @(posedge clk);
    prbs_req <= 1'b1;
    repeat (100) @(posedge clk);
    check(prbs_active && !raw_active, "PRBS mode not in force before the raw request");
    raw_req <= 1'b1;
    repeat (BLOCK_CYCLES + 3) @(posedge clk);
    check(raw_active && !prbs_active, "raw request did not take over from PRBS mode");
    for (int n = 0; n < 10; n++) add_event($urandom_range(0, 6));
    add_service();
    drain();
    start_prbs = prbs_blocks;
    raw_req <= 1'b0;
    repeat (100) @(posedge clk);
    check(prbs_active && !raw_active, "PRBS mode not back after raw mode");
    check(prbs_blocks > start_prbs, "no PRBS block after raw mode");
    prbs_req <= 1'b0;
    repeat (20) @(posedge clk);
    check(raw_from_prbs > 0, "raw mode never entered from PRBS mode");

    // Reset the core in mid-frame and take a word in the first cycle after it
    $display("tb_lane: raw: core reset in mid-frame");
    raw_req <= 1'b1;
    repeat (20) @(posedge clk);
    ready_percent = 0;
    add_event(6);
    repeat (40) @(posedge clk);
    check(lane_valid && src_in_event, "no raw frame held open by the stalled lane");
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    add_event(3);
    header  = words[0];
    preload = words;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    preload.delete();
    ready_percent = 100;
    start_words   = word_blocks;
    drain();
    check(first_handshake == reset_cycle + 1, $sformatf(
          "first word taken %0d cycles after the reset", first_handshake - reset_cycle));
    check(first_block_raw && first_block_word == header,
          "first block after a reset in raw mode is not the raw header");
    check(word_blocks == start_words + 5, "raw event after the reset not sent whole");

    // Drop the request during a reset
    $display("tb_lane: raw: core reset with the request dropped");
    ready_percent = 0;
    add_event(4);
    repeat (40) @(posedge clk);
    add_service();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    raw_req <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    ready_percent = 100;
    wait_blocks(3);
    check(!first_block_raw, "raw block after a reset that ended in normal mode");
    start_words = word_blocks;
    add_event(3);
    drain();
    check(word_blocks == start_words + 5, "event after the reset not sent whole");

    // Hold a service frame through a core reset and take it in the first cycle after it
    $display("tb_lane: raw: service frame held through a core reset");
    raw_req <= 1'b1;
    repeat (20) @(posedge clk);
    drain();
    check(raw_active, "raw mode not in force before the reset");
    ready_percent = 0;
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    add_service();
    frame = svcs[0];
    repeat (6) @(posedge clk);
    check(svc_valid && svc == frame, "service frame not offered during the reset");
    rst_n <= 1'b1;
    @(posedge clk);
    ready_percent = 100;
    drain();
    check(first_handshake == reset_cycle + 1, $sformatf(
          "service frame taken %0d cycles after the reset", first_handshake - reset_cycle));
    check(
        first_block_raw && first_block_word.ctrl
          && first_block_word.payload == {frame.value, frame.addr, frame.kind, BT_SERVICE},
        "first block after a reset in raw mode is not the held service frame");

    $display("tb_lane: raw: %0d raw blocks, %0d entries, %0d exits, %0d entries from PRBS mode",
             raw_blocks, raw_rises, raw_falls, raw_from_prbs);
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "paced";
    if (name == "paced") begin
      run_paced();
    end else if (name == "raw") begin
      run_raw();
    end else begin
      check(0, $sformatf("unknown test %s", name));
    end
    $display("tb_lane: %0d blocks: %0d idle, %0d event, %0d service, %0d PRBS", blocks,
             idle_blocks, word_blocks, service_blocks, prbs_blocks);
    $display("tb_lane: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
