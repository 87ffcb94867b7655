// Encoder unit testbench

module tb_enc;
  import tgr_pkg::*;

  localparam int MAX_HITS = 48;
  localparam int PAYLOAD_W = 64;
  localparam int LONGEST_CODE = 69;
  localparam int LONG_REPEATS = 16;
  localparam int STALL_ROUNDS = 100000;

  // Allow six cycles on top of the packer cycles of a burst, from queueing
  // its items to taking its last word. The skid, the two stages, the output
  // queue and the bench registers take five of them.
  localparam int LATENCY_CYCLES = 6;

  typedef struct {
    event_desc_t header;
    logic [OFFSET_W-1:0] offset[$];
    hit_t hit[$];
    trailer_t trailer;
  } event_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic item_valid = 1'b0;
  evb_item_t item = '0;
  logic item_ready;
  logic word_valid;
  lane_word_t word;
  logic word_ready = 1'b0;

  int passed = 0;
  int failed = 0;
  int ready_percent = 20;
  int valid_percent = 90;
  longint unsigned cycle = 0;

  evb_item_t items[$];
  event_t expected[$];
  lane_word_t expected_words[$];
  event_t current;
  bit in_event = 0;
  bit stream[$];
  int data_words = 0;
  int events_checked = 0;
  int hits_checked = 0;
  int words_checked = 0;
  int items_taken = 0;
  int worst_overhead = 0;

  // Hitmap of each code length per format, zero where no code has the length
  logic [PIXELS-1:0] hitmap_of_length[2][LONGEST_CODE+1];

  tgr_enc u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_item_valid(item_valid),
      .i_item      (item),
      .o_item_ready(item_ready),
      .o_word_valid(word_valid),
      .o_word      (word),
      .i_word_ready(word_ready)
  );

  always #1 clk = !clk;

  // Record one check
  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_enc: FAIL at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Append a field, most significant bit first
  function automatic void put_field(ref bit bits[$], input logic [31:0] value, input int width);
    for (int i = width - 1; i >= 0; i--) bits.push_back(value[i]);
  endfunction

  // Append a node as the code of its two children
  function automatic void put_node(ref bit bits[$], input bit first, input bit second);
    if (first && second) begin
      bits.push_back(1'b1);
      bits.push_back(1'b1);
    end else if (first) begin
      bits.push_back(1'b1);
      bits.push_back(1'b0);
    end else begin
      bits.push_back(1'b0);
    end
  endfunction

  // Append the code of one hit in the format of its event
  function automatic void put_hit(ref bit bits[$], input bit send,
                                  input logic [OFFSET_W-1:0] offset, input hit_t hit);
    bit half_hit[2];
    bit pair_hit[2] [2];
    put_field(bits, 32'(offset), OFFSET_W);
    put_field(bits, 32'(hit.addr), ADDR_W);
    if (send) put_field(bits, 32'(hit.fine), FINE_W);
    for (int half = 0; half < 2; half++) begin
      for (int pair = 0; pair < 2; pair++) begin
        pair_hit[half][pair] = hit.hitmap[4*half+2*pair] || hit.hitmap[4*half+2*pair+1];
      end
      half_hit[half] = pair_hit[half][0] || pair_hit[half][1];
    end
    bits.push_back(half_hit[0]);
    bits.push_back(half_hit[1]);
    for (int half = 0; half < 2; half++) begin
      if (!half_hit[half]) continue;
      put_node(bits, pair_hit[half][0], pair_hit[half][1]);
      for (int pair = 0; pair < 2; pair++) begin
        if (pair_hit[half][pair]) begin
          put_node(bits, hit.hitmap[4*half+2*pair], hit.hitmap[4*half+2*pair+1]);
        end
      end
    end
    for (int pixel = 0; pixel < PIXELS; pixel++) begin
      if (hit.hitmap[pixel]) put_field(bits, 32'(hit.tot[pixel]), TOT_W);
    end
  endfunction

  // Length of a hit code
  function automatic int code_length(bit send, logic [PIXELS-1:0] hitmap);
    bit   bits[$];
    hit_t hit;
    hit = '0;
    hit.hitmap = hitmap;
    put_hit(bits, send, '0, hit);
    return bits.size();
  endfunction

  // List one hitmap for every code length of each format
  function automatic void build_length_table();
    int length;
    for (int send = 0; send < 2; send++) begin
      for (int n = 0; n <= LONGEST_CODE; n++) hitmap_of_length[send][n] = '0;
      for (int hitmap = 1; hitmap < (1 << PIXELS); hitmap++) begin
        length = code_length(send[0], PIXELS'(hitmap));
        if (hitmap_of_length[send][length] == '0) hitmap_of_length[send][length] = PIXELS'(hitmap);
      end
    end
    check(code_length(1'b1, '1) == LONGEST_CODE, "longest code with the fine time");
    check(code_length(1'b0, '1) == LONGEST_CODE - FINE_W, "longest code without the fine time");
  endfunction

  // Expected words of one event, and the packer cycles it needs
  function automatic int add_words(event_t event_data);
    bit bits[$];
    int cycles;
    int length;
    logic [PAYLOAD_W-1:0] payload;
    event_desc_t header;
    trailer_t trailer;
    header = event_data.header;
    trailer = event_data.trailer;
    payload = '0;
    payload[7:0] = BT_HEADER;
    payload[12:8] = header.tag;
    payload[21:13] = header.bcid;
    payload[37:22] = header.l1id;
    payload[40:38] = header.window;
    payload[41] = header.skipped;
    payload[49:42] = header.lost;
    payload[52] = header.send;
    payload[53] = header.gate;
    expected_words.push_back('{ctrl: 1'b1, payload: payload});
    cycles = 1;
    for (int n = 0; n < event_data.hit.size(); n++) begin
      length = bits.size();
      put_hit(bits, header.send, event_data.offset[n], event_data.hit[n]);
      length = bits.size() - length;
      cycles += (length > PAYLOAD_W) ? 2 : 1;
    end
    cycles += (bits.size() % PAYLOAD_W != 0) ? 2 : 1;
    while (bits.size() % PAYLOAD_W != 0) bits.push_back(1'b0);
    for (int start = 0; start < bits.size(); start += PAYLOAD_W) begin
      for (int i = 0; i < PAYLOAD_W; i++) payload[PAYLOAD_W-1-i] = bits[start+i];
      expected_words.push_back('{ctrl: 1'b0, payload: payload});
    end
    payload = '0;
    payload[7:0] = BT_TRAILER;
    payload[23:8] = trailer.hits;
    payload[24] = trailer.truncated;
    payload[25] = trailer.corrected;
    payload[30:26] = trailer.tag;
    expected_words.push_back('{ctrl: 1'b1, payload: payload});
    return cycles;
  endfunction

  // Draw a hitmap, often sparse
  function automatic logic [PIXELS-1:0] draw_hitmap();
    logic [PIXELS-1:0] hitmap;
    unique case ($urandom_range(
        0, 3
    ))
      0: hitmap = PIXELS'(1) << $urandom_range(0, PIXELS - 1);
      1: hitmap = '1;
      default: hitmap = PIXELS'($urandom_range(1, 255));
    endcase
    return hitmap;
  endfunction

  // Draw a header with the given fine-time flags
  function automatic event_desc_t draw_header(bit send, bit gate);
    return
    '{
        skipped: 1'($urandom),
        tag: TAG_W'($urandom),
        bcid: BCID_W'($urandom),
        l1id: L1ID_W'($urandom),
        window: WIN_W'($urandom_range(1, 4)),
        lost: LOST_W'($urandom),
        send: send,
        gate: gate
    }
    ;
  endfunction

  // Draw a hit with the given hitmap
  function automatic hit_t draw_hit(logic [PIXELS-1:0] hitmap);
    hit_t hit;
    hit.addr = ADDR_W'($urandom);
    hit.hitmap = hitmap;
    hit.tot = (PIXELS * TOT_W)'($urandom);
    hit.fine = FINE_W'($urandom);
    return hit;
  endfunction

  // Queue an event as items, expected words and decoded values
  function automatic int queue_event(event_t event_data);
    evb_item_t entry;
    event_data.trailer.hits = HITS_W'(event_data.hit.size());
    entry = '0;
    entry.kind = ITEM_HEADER;
    entry.header = event_data.header;
    items.push_back(entry);
    for (int n = 0; n < event_data.hit.size(); n++) begin
      entry = '0;
      entry.kind = ITEM_HIT;
      entry.offset = event_data.offset[n];
      entry.hit = event_data.hit[n];
      items.push_back(entry);
    end
    entry = '0;
    entry.kind = ITEM_TRAILER;
    entry.trailer = event_data.trailer;
    items.push_back(entry);
    expected.push_back(event_data);
    return add_words(event_data);
  endfunction

  // Start an event with the given flags and no hits
  function automatic event_t new_event(bit send, bit gate);
    event_t event_data;
    event_data.header = draw_header(send, gate);
    event_data.trailer = '{
        hits: '0,
        truncated: 1'($urandom),
        corrected: 1'($urandom),
        tag: TAG_W'($urandom)
    };
    return event_data;
  endfunction

  // Add one hit to an event
  function automatic void add_hit(ref event_t event_data, input logic [PIXELS-1:0] hitmap);
    event_data.hit.push_back(draw_hit(hitmap));
    event_data.offset.push_back(OFFSET_W'($urandom));
  endfunction

  // Queue one random event
  function automatic int add_event(int hit_count, bit send, bit gate);
    event_t event_data;
    event_data = new_event(send, gate);
    for (int n = 0; n < hit_count; n++) add_hit(event_data, draw_hitmap());
    return queue_event(event_data);
  endfunction

  // Pick code lengths of one format whose sum is the residue modulo a word
  function automatic void pick_lengths(bit send, int residue, ref int lengths[$]);
    lengths.delete();
    if (residue == 0) return;
    for (int first = 1; first <= LONGEST_CODE; first++) begin
      if (hitmap_of_length[send][first] != '0 && first % PAYLOAD_W == residue) begin
        lengths.push_back(first);
        return;
      end
    end
    for (int first = 1; first <= LONGEST_CODE; first++) begin
      for (int second = 1; second <= LONGEST_CODE; second++) begin
        if (hitmap_of_length[send][first] != '0 && hitmap_of_length[send][second] != '0
            && (first + second) % PAYLOAD_W == residue) begin
          lengths.push_back(first);
          lengths.push_back(second);
          return;
        end
      end
    end
    check(0, $sformatf("no code lengths reach bit %0d", residue));
  endfunction

  // Queue the hitmap 0x01 example and its literal data word
  function automatic void add_example(bit send);
    event_t event_data;
    hit_t hit;
    logic [PAYLOAD_W-1:0] payload;
    lane_word_t modelled;
    hit = '{addr: 13'h1ABC, hitmap: 8'h01, tot: 32'hFFFF_FFFB, fine: 8'hA5};
    event_data.header = '{
        skipped: 1'b0,
        tag: 5'd3,
        bcid: 9'd100,
        l1id: 16'd7,
        window: 3'd1,
        lost: 8'd0,
        send: send,
        gate: 1'b0
    };
    event_data.hit.push_back(hit);
    event_data.offset.push_back(2'd2);
    event_data.trailer = '{hits: 16'd1, truncated: 1'b0, corrected: 1'b0, tag: 5'd3};
    void'(queue_event(event_data));
    if (send) begin
      payload = {2'b10, 13'h1ABC, 8'hA5, 6'b101010, 4'hB, 31'd0};
    end else begin
      payload = {2'b10, 13'h1ABC, 6'b101010, 4'hB, 39'd0};
    end
    modelled = expected_words[expected_words.size()-2];
    check(!modelled.ctrl && modelled.payload == payload, $sformatf(
          "model word of the hitmap 0x01 example %016h, expected %016h", modelled.payload, payload
          ));
  endfunction

  // Take bits of the event stream, most significant first
  function automatic int unsigned pull(ref int position, input int width);
    int unsigned value;
    value = 0;
    for (int i = 0; i < width; i++) begin
      value = value << 1;
      if (position < stream.size()) value = value | int'(stream[position]);
      position++;
    end
    return value;
  endfunction

  // Read a node code as {first child hit, second child hit}
  function automatic logic [1:0] pull_node(ref int position);
    if (pull(position, 1) == 0) return 2'b01;
    if (pull(position, 1) == 0) return 2'b10;
    return 2'b11;
  endfunction

  // Decode the event stream and compare every hit
  function automatic void check_hits();
    int position;
    int offset;
    int addr;
    int fine;
    logic [1:0] root;
    logic [1:0] halves;
    logic [1:0] pairs;
    logic [1:0] pixels;
    logic [PIXELS-1:0] hitmap;
    logic [TOT_W-1:0] tot;
    int count;
    position = 0;
    count = int'(current.trailer.hits);
    for (int n = 0; n < count; n++) begin
      offset = int'(pull(position, OFFSET_W));
      addr   = int'(pull(position, ADDR_W));
      fine   = current.header.send ? int'(pull(position, FINE_W)) : 0;
      root   = 2'(pull(position, 2));
      hitmap = '0;
      halves = {root[0], root[1]};
      for (int half = 0; half < 2; half++) begin
        if (halves[half]) begin
          pairs = pull_node(position);
          for (int pair = 0; pair < 2; pair++) begin
            if (pairs[1-pair]) begin
              pixels = pull_node(position);
              hitmap[4*half+2*pair] = pixels[1];
              hitmap[4*half+2*pair+1] = pixels[0];
            end
          end
        end
      end
      check(offset == int'(current.offset[n]), $sformatf(
            "hit %0d offset %0d, sent %0d", n, offset, current.offset[n]));
      check(addr == int'(current.hit[n].addr), $sformatf(
            "hit %0d address %0h, sent %0h", n, addr, current.hit[n].addr));
      if (current.header.send) begin
        check(fine == int'(current.hit[n].fine), $sformatf(
              "hit %0d fine time %0h, sent %0h", n, fine, current.hit[n].fine));
      end
      check(hitmap == current.hit[n].hitmap, $sformatf(
            "hit %0d hitmap %b, sent %b", n, hitmap, current.hit[n].hitmap));
      for (int pixel = 0; pixel < PIXELS; pixel++) begin
        if (hitmap[pixel]) begin
          tot = TOT_W'(pull(position, TOT_W));
          check(tot == current.hit[n].tot[pixel], $sformatf(
                "hit %0d pixel %0d ToT %0h, sent %0h", n, pixel, tot, current.hit[n].tot[pixel]));
        end
      end
      hits_checked++;
    end
    check(position <= stream.size(), $sformatf(
          "%0d hits need %0d bits, got %0d", count, position, stream.size()));
    check(data_words == (position + 63) / 64, $sformatf(
          "%0d data words for %0d bits", data_words, position));
    for (int i = position; i < stream.size(); i++) begin
      if (stream[i]) begin
        check(0, "padding not zero");
        break;
      end
    end
  endfunction

  // Check one lane word against the model, then decode it
  function automatic void take_word(lane_word_t taken);
    logic [63:0] payload;
    check(expected_words.size() != 0, $sformatf(
          "word %0d:%016h with none expected", taken.ctrl, taken.payload));
    if (expected_words.size() != 0) begin
      check(taken == expected_words[0], $sformatf(
            "word %0d: %0d:%016h, expected %0d:%016h",
            words_checked,
            taken.ctrl,
            taken.payload,
            expected_words[0].ctrl,
            expected_words[0].payload
            ));
      void'(expected_words.pop_front());
    end
    words_checked++;
    payload = taken.payload;
    if (!taken.ctrl) begin
      check(in_event, "data word outside an event");
      for (int i = 63; i >= 0; i--) stream.push_back(payload[i]);
      data_words++;
      return;
    end
    if (payload[7:0] == BT_HEADER) begin
      check(!in_event, "header inside an event");
      check(expected.size() != 0, "header with no event expected");
      if (expected.size() == 0) return;
      current = expected.pop_front();
      check(payload[53:52] == {current.header.gate, current.header.send}, $sformatf(
            "header flags %b, sent %b", payload[53:52], {current.header.gate, current.header.send}
            ));
      in_event = 1;
      stream.delete();
      data_words = 0;
    end else if (payload[7:0] == BT_TRAILER) begin
      check(in_event, "trailer outside an event");
      check_hits();
      in_event = 0;
      events_checked++;
    end else begin
      check(0, $sformatf("control word of type %02h", payload[7:0]));
    end
  endfunction

  // Drive items and take words
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      item_valid <= 1'b0;
      word_ready <= 1'b0;
    end else begin
      if (item_valid && item_ready) begin
        void'(items.pop_front());
        items_taken++;
      end
      if (item_valid && !item_ready) begin
        item_valid <= 1'b1;
      end else if (items.size() != 0 && $urandom_range(0, 99) < valid_percent) begin
        item_valid <= 1'b1;
        item <= items[0];
      end else begin
        item_valid <= 1'b0;
      end
      if (word_valid && word_ready) begin
        take_word(word);
      end
      word_ready <= $urandom_range(0, 99) < ready_percent;
    end
  end

  // Wait until every queued item has left as words
  task automatic drain();
    int guard;
    guard = 0;
    while ((items.size() != 0 || expected_words.size() != 0 || in_event) && guard < 2000000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 2000000, "timed out waiting for words");
  endtask

  // Let a queued burst through at full rate and check its cycles
  task automatic run_burst(int packer_cycles, string name);
    longint unsigned start_cycle;
    int limit;
    start_cycle = cycle;
    drain();
    limit = packer_cycles + LATENCY_CYCLES;
    if (int'(cycle - start_cycle) - packer_cycles > worst_overhead) begin
      worst_overhead = int'(cycle - start_cycle) - packer_cycles;
    end
    check(cycle - start_cycle <= longint'(limit), $sformatf(
          "%s took %0d cycles, limit %0d", name, cycle - start_cycle, limit));
  endtask

  // Set the item and word rates, and let the bench registers follow
  task automatic set_rates(int valid, int ready);
    valid_percent = valid;
    ready_percent = ready;
    repeat (2) @(posedge clk);
  endtask

  // Send the longest code from every bit position of a word
  task automatic test_long();
    event_t event_data;
    int lengths[$];
    int filler[$];
    int packer_cycles;
    $display("tb_enc: longest code at every bit position, output always ready");
    set_rates(100, 100);
    pick_lengths(1'b1, (2 * PAYLOAD_W - LONGEST_CODE) % PAYLOAD_W, filler);
    foreach (filler[n]) begin
      $display("tb_enc: filler code of %0d bits keeps the longest code at one position", filler[n]);
    end
    for (int position = 0; position < PAYLOAD_W; position++) begin
      event_data = new_event(1'b1, 1'($urandom));
      pick_lengths(1'b1, position, lengths);
      foreach (lengths[n]) add_hit(event_data, hitmap_of_length[1][lengths[n]]);
      for (int repeat_index = 0; repeat_index < LONG_REPEATS; repeat_index++) begin
        add_hit(event_data, '1);
        foreach (filler[n]) add_hit(event_data, hitmap_of_length[1][filler[n]]);
      end
      packer_cycles = queue_event(event_data);
      run_burst(packer_cycles, $sformatf("longest code at bit %0d", position));
      if (position % 16 == 15) begin
        $display("tb_enc: bit positions up to %0d done, %0d words checked", position,
                 words_checked);
      end
    end

    // Run the longest codes back to back, each five bits on from the last
    $display("tb_enc: %0d longest codes back to back", PAYLOAD_W);
    event_data = new_event(1'b1, 1'b1);
    for (int n = 0; n < PAYLOAD_W; n++) add_hit(event_data, '1);
    packer_cycles = queue_event(event_data);
    check(packer_cycles == 2 * PAYLOAD_W + 2, $sformatf(
          "model gives %0d cycles for the back-to-back event", packer_cycles));
    run_burst(packer_cycles, "back-to-back longest codes");

    // Repeat the positions under back-pressure
    $display("tb_enc: longest code at every bit position under back-pressure");
    set_rates(90, 30);
    for (int position = 0; position < PAYLOAD_W; position++) begin
      event_data = new_event(1'b1, 1'b0);
      pick_lengths(1'b1, position, lengths);
      foreach (lengths[n]) add_hit(event_data, hitmap_of_length[1][lengths[n]]);
      add_hit(event_data, '1);
      add_hit(event_data, '1);
      void'(queue_event(event_data));
    end
    drain();
  endtask

  // Send events with and without the fine time back to back
  task automatic test_mixed(int events);
    int packer_cycles;
    bit send;
    $display("tb_enc: hitmap 0x01 example in both formats");
    add_example(1'b0);
    add_example(1'b1);
    drain();

    $display("tb_enc: %0d random events, random flags, under back-pressure", events);
    set_rates(90, 20);
    for (int n = 0; n < events; n++) begin
      void'(add_event($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, MAX_HITS), 1'($urandom),
                      1'($urandom)));
    end
    drain();

    $display("tb_enc: alternating formats at full rate");
    set_rates(100, 100);
    packer_cycles = 0;
    send = 1'($urandom);
    for (int n = 0; n < 40; n++) begin
      packer_cycles += add_event($urandom_range(1, 12), send, 1'($urandom));
      send = !send;
    end
    run_burst(packer_cycles, "alternating events");

    $display("tb_enc: short events of alternating formats at full rate");
    packer_cycles = 0;
    for (int n = 0; n < 60; n++) begin
      packer_cycles += add_event($urandom_range(0, 2), send, 1'($urandom));
      send = !send;
    end
    run_burst(packer_cycles, "short alternating events");

    $display("tb_enc: random formats under random output stalls");
    set_rates(100, 50);
    for (int n = 0; n < 100; n++) begin
      void'(add_event($urandom_range(0, 6), 1'($urandom), 1'($urandom)));
    end
    drain();
  endtask

  // Hold split codes behind a stalled output
  task automatic test_split_stall(int events);
    event_t event_data;
    int hit_count;
    int rounds;
    logic [PIXELS-1:0] hitmap;
    $display("tb_enc: %0d events of codes longer than a word, output stalled in bursts", events);
    for (int n = 0; n < events; n++) begin
      event_data = new_event(1'b1, 1'($urandom));
      hit_count  = $urandom_range(1, 6);
      for (int hit = 0; hit < hit_count; hit++) begin
        hitmap = $urandom_range(0, 1) ? '1 : draw_hitmap();
        add_hit(event_data, hitmap);
      end
      void'(queue_event(event_data));
    end

    // Alternate stalls and full rate until every word is out
    rounds = 0;
    while ((items.size() != 0 || expected_words.size() != 0) && rounds < STALL_ROUNDS) begin
      set_rates(100, 0);
      repeat ($urandom_range(2, 30)) @(posedge clk);
      set_rates(100, 100);
      repeat ($urandom_range(1, 12)) @(posedge clk);
      rounds++;
    end
    check(rounds < STALL_ROUNDS, $sformatf("words left after %0d stalls", rounds));
    $display("tb_enc: %0d stalls, %0d words checked", rounds, words_checked);
    drain();
  endtask

  // Send events with both flags clear, as in release 1.0
  task automatic test_release(int events);
    int packer_cycles;
    int start_taken;
    $display("tb_enc: hitmap 0x01 example");
    add_example(1'b0);
    drain();

    $display("tb_enc: %0d random events", events);
    for (int n = 0; n < events; n++) begin
      void'(add_event($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, MAX_HITS), 1'b0, 1'b0));
    end
    drain();

    $display("tb_enc: throughput with the output always ready");
    set_rates(100, 100);
    start_taken   = items_taken;
    packer_cycles = add_event(200, 1'b0, 1'b0);
    run_burst(packer_cycles, "202 items");
    check(items_taken - start_taken == 202, "throughput event item count");
    check(packer_cycles <= 203, $sformatf("model gives %0d cycles for 202 items", packer_cycles));

    $display("tb_enc: output stalled");
    ready_percent = 0;
    void'(add_event(30, 1'b0, 1'b0));
    repeat (200) @(posedge clk);
    check(items.size() != 0, "items all taken with the output stalled");
    ready_percent = 50;
    drain();
  endtask

  initial begin
    int events;
    string test_name;
    if (!$value$plusargs("events=%d", events)) events = 400;
    if (!$value$plusargs("test=%s", test_name)) test_name = "release";
    $display("tb_enc: test %s, reset", test_name);
    build_length_table();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "release": test_release(events);
      "long": test_long();
      "mixed": test_mixed(events);
      "split_stall": test_split_stall(events);
      default: check(0, $sformatf("unknown test %s", test_name));
    endcase

    check(expected_words.size() == 0, $sformatf("%0d words never sent", expected_words.size()));
    $display("tb_enc: bursts took at most %0d cycles over their packer cycles, limit %0d",
             worst_overhead, LATENCY_CYCLES);
    $display("tb_enc: %0d events, %0d hits and %0d words checked", events_checked, hits_checked,
             words_checked);
    $display("tb_enc: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
