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
  logic svc_valid = 1'b0;
  service_t svc = '0;
  logic svc_ready;
  logic lane_valid;
  logic [65:0] lane_block;
  logic lane_ready = 1'b0;
  logic prbs_active;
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

  tgr_lane u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_word_valid (word_valid),
      .i_word       (word),
      .o_word_ready (word_ready),
      .i_prbs       (prbs_req),
      .i_svc_valid  (svc_valid),
      .i_svc        (svc),
      .o_svc_ready  (svc_ready),
      .o_lane_valid (lane_valid),
      .o_lane_block (lane_block),
      .i_lane_ready (lane_ready),
      .o_prbs_active(prbs_active),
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
  function automatic void check_word(logic ctrl, logic [63:0] payload);
    lane_word_t front;
    check(sent_words.size() != 0, "event block with no word taken");
    if (sent_words.size() == 0) return;
    front = sent_words.pop_front();
    check(front.ctrl == ctrl && front.payload == payload, $sformatf(
          "event block %0d/%016h, expected %0d/%016h", ctrl, payload, front.ctrl, front.payload));
    check(!(pick_svc && since_service >= SERVICE_SPACING - 1),
          "event word sent while a due service frame waited");
    check(!(pick_prbs && !rx_in_event), "event word sent outside an event with PRBS requested");
    word_blocks++;
  endfunction

  // Handle one block taken from the lane
  function automatic void take_block(logic [65:0] block);
    logic [1:0] sync;
    logic [63:0] raw;
    logic [63:0] payload;
    bit exempt;
    string after;
    service_t front;
    blocks++;
    sync = block[1:0];
    raw  = block[65:2];
    check(sync == SYNC_DATA || sync == SYNC_CTRL, $sformatf("bad sync header %b", sync));

    // Take PRBS blocks outside events
    if (sync == SYNC_DATA && !rx_in_event) begin
      check(pick_prbs, "PRBS block without a request");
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
      check_word(1'b0, payload);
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
        check_word(1'b1, payload);
        rx_in_event = 1;
      end
      BT_TRAILER: begin
        check(rx_in_event, "trailer outside an event");
        check_word(1'b1, payload);
        rx_in_event = 0;
        events_seen++;
      end
      BT_SERVICE: begin
        check(sent_svcs.size() != 0, "service block with no frame taken");
        if (sent_svcs.size() != 0) begin
          front = sent_svcs.pop_front();
          check(payload == {front.value, front.addr, front.kind, BT_SERVICE}, $sformatf(
                "service payload %016h", payload));
        end
        check(
            !pick_word || since_service >= SERVICE_SPACING - 1, $sformatf(
            "service frame %0d blocks after the previous one with words waiting", since_service + 1
            ));
        check(!(pick_prbs && !rx_in_event), "service frame sent with PRBS requested");
        service_blocks++;
        since_service = 0;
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
    hist_word = {hist_word[1:0], word_valid};
    hist_svc  = {hist_svc[1:0], svc_valid};
    hist_prbs = {hist_prbs[1:0], prbs_req};
    if (lane_valid && !prev_valid) begin
      pick_word = hist_word[2];
      pick_svc  = hist_svc[2];
      pick_prbs = hist_prbs[2];
    end

    if (!rst_n) begin
      check(!lane_valid, "block offered during reset");
      check(!(svc_valid && svc_ready), "service frame taken during reset");
      check(!(word_valid && word_ready), "word taken during reset");
      descrambler = '1;
      rx_in_event = 0;
      rx_in_prbs = 0;
      expect_reset_idle = 1;
      expect_exit_idle = 0;
      since_service = FAR;
      have_take = 0;
      sent_words.delete();
      sent_svcs.delete();
      words.delete();
      word_valid <= 1'b0;
    end else begin

      // Check block spacing and holding
      check(block_tick == (lane_valid && lane_ready), "block tick differs from the take");
      if (lane_valid && have_take) begin
        check(cycle - last_take >= 64'(BLOCK_CYCLES), $sformatf(
              "block offered %0d cycles after the previous one", cycle - last_take));
      end
      if (prev_valid && !prev_ready) begin
        check(lane_valid && lane_block == prev_block, "block changed while stalled");
      end
      if (have_take && cycle - last_take == 64'(BLOCK_CYCLES) && ready_since_take) begin
        check(lane_valid, "no block at full rate with the lane ready");
      end
      ready_since_take = ready_since_take && lane_ready;
      if (lane_valid && lane_ready) begin
        take_block(lane_block);
        have_take = 1;
        last_take = cycle;
        ready_since_take = 1;
      end

      // Hand over words and service frames
      if (word_valid && word_ready) begin
        sent_words.push_back(words.pop_front());
      end
      if (svc_valid && svc_ready) begin
        sent_svcs.push_back(svcs.pop_front());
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

  initial begin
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

    $display("tb_lane: %0d blocks: %0d idle, %0d event, %0d service, %0d PRBS", blocks,
             idle_blocks, word_blocks, service_blocks, prbs_blocks);
    $display("tb_lane: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
