// Encoder unit testbench

module tb_enc;
  import tgr_pkg::*;

  localparam int MAX_HITS = 48;

  typedef struct {
    event_desc_t header;
    logic [OFFSET_W-1:0] offset[$];
    rec_t rec[$];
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
  event_t current;
  bit in_event = 0;
  bit stream[$];
  int data_words = 0;
  int events_checked = 0;
  int hits_checked = 0;
  int items_taken = 0;
  bit example_pending = 0;
  logic [63:0] example_word;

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

  // Queue one random event as items and as expected values
  function automatic void add_event(int hit_count);
    event_t event_data;
    evb_item_t entry;
    rec_t rec;
    logic [OFFSET_W-1:0] offset;
    event_data.header = '{
        skipped: 1'($urandom),
        tag: TAG_W'($urandom),
        bcid: BCID_W'($urandom),
        l1id: L1ID_W'($urandom),
        window: WIN_W'($urandom_range(1, 4)),
        lost: LOST_W'($urandom)
    };
    entry = '0;
    entry.kind = ITEM_HEADER;
    entry.header = event_data.header;
    items.push_back(entry);
    for (int n = 0; n < hit_count; n++) begin
      rec.addr = ADDR_W'($urandom);
      rec.hitmap = draw_hitmap();
      rec.tot = (PIXELS * TOT_W)'($urandom);
      rec.stamp = BCID_W'($urandom);
      offset = OFFSET_W'($urandom);
      event_data.rec.push_back(rec);
      event_data.offset.push_back(offset);
      entry = '0;
      entry.kind = ITEM_HIT;
      entry.offset = offset;
      entry.rec = rec;
      items.push_back(entry);
    end
    event_data.trailer = '{
        hits: HITS_W'(hit_count),
        truncated: 1'($urandom),
        corrected: 1'($urandom),
        tag: TAG_W'($urandom)
    };
    entry = '0;
    entry.kind = ITEM_TRAILER;
    entry.trailer = event_data.trailer;
    items.push_back(entry);
    expected.push_back(event_data);
  endfunction

  // Queue one event whose only hit has hitmap 0x01
  function automatic void add_example();
    event_t event_data;
    evb_item_t entry;
    rec_t rec;
    rec = '{addr: 13'h1ABC, hitmap: 8'h01, tot: 32'hFFFF_FFFB, stamp: 9'd0};
    event_data.header = '{
        skipped: 1'b0,
        tag: 5'd3,
        bcid: 9'd100,
        l1id: 16'd7,
        window: 3'd1,
        lost: 8'd0
    };
    event_data.rec.push_back(rec);
    event_data.offset.push_back(2'd2);
    event_data.trailer = '{hits: 16'd1, truncated: 1'b0, corrected: 1'b0, tag: 5'd3};
    entry = '0;
    entry.kind = ITEM_HEADER;
    entry.header = event_data.header;
    items.push_back(entry);
    entry = '0;
    entry.kind = ITEM_HIT;
    entry.offset = 2'd2;
    entry.rec = rec;
    items.push_back(entry);
    entry = '0;
    entry.kind = ITEM_TRAILER;
    entry.trailer = event_data.trailer;
    items.push_back(entry);
    expected.push_back(event_data);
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
      check(addr == int'(current.rec[n].addr), $sformatf(
            "hit %0d address %0h, sent %0h", n, addr, current.rec[n].addr));
      check(hitmap == current.rec[n].hitmap, $sformatf(
            "hit %0d hitmap %b, sent %b", n, hitmap, current.rec[n].hitmap));
      for (int pixel = 0; pixel < PIXELS; pixel++) begin
        if (hitmap[pixel]) begin
          tot = TOT_W'(pull(position, TOT_W));
          check(tot == current.rec[n].tot[pixel], $sformatf(
                "hit %0d pixel %0d ToT %0h, sent %0h", n, pixel, tot, current.rec[n].tot[pixel]));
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

  // Check one lane word
  function automatic void take_word(lane_word_t taken);
    logic [63:0] payload;
    payload = taken.payload;
    if (!taken.ctrl) begin
      check(in_event, "data word outside an event");
      if (example_pending) begin
        check(payload == example_word, $sformatf(
              "hitmap 0x01 word %016h, expected %016h", payload, example_word));
        example_pending = 0;
      end
      for (int i = 63; i >= 0; i--) stream.push_back(payload[i]);
      data_words++;
      return;
    end
    if (payload[7:0] == BT_HEADER) begin
      check(!in_event, "header inside an event");
      check(expected.size() != 0, "header with no event expected");
      if (expected.size() == 0) return;
      current = expected.pop_front();
      check(
          payload == {14'd0, current.header.lost, current.header.skipped,
                        current.header.window, current.header.l1id, current.header.bcid,
                        current.header.tag, BT_HEADER},
          $sformatf("header payload %016h", payload));
      in_event = 1;
      stream.delete();
      data_words = 0;
    end else if (payload[7:0] == BT_TRAILER) begin
      check(in_event, "trailer outside an event");
      check(
          payload == {33'd0, current.trailer.tag, current.trailer.corrected,
                        current.trailer.truncated, current.trailer.hits, BT_TRAILER},
          $sformatf("trailer payload %016h", payload));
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
    while ((items.size() != 0 || expected.size() != 0 || in_event) && guard < 2000000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 2000000, "timed out waiting for words");
  endtask

  initial begin
    int events;
    int start_taken;
    longint unsigned start_cycle;
    if (!$value$plusargs("events=%d", events)) events = 400;
    $display("tb_enc: reset");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Send the hitmap 0x01 example
    $display("tb_enc: hitmap 0x01 example");
    add_example();
    example_word = {2'b10, 13'h1ABC, 6'b101010, 4'hB, 39'd0};
    example_pending = 1;
    drain();
    check(!example_pending, "hitmap 0x01 example word not seen");

    // Send random events under back-pressure
    $display("tb_enc: %0d random events", events);
    for (int n = 0; n < events; n++) begin
      add_event($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, MAX_HITS));
    end
    drain();

    // Measure the item rate with the lane side always ready
    $display("tb_enc: throughput with the output always ready");
    ready_percent = 100;
    valid_percent = 100;
    add_event(200);
    start_taken = items_taken;
    start_cycle = cycle;
    drain();
    $display("tb_enc: 202 items in %0d cycles", cycle - start_cycle);
    check(items_taken - start_taken == 202, "throughput event item count");
    check(cycle - start_cycle <= 202 + 20, $sformatf(
          "throughput: 202 items took %0d cycles", cycle - start_cycle));

    // Stall the output, then release it
    $display("tb_enc: output stalled");
    ready_percent = 0;
    add_event(30);
    repeat (200) @(posedge clk);
    check(items.size() != 0, "items all taken with the output stalled");
    ready_percent = 50;
    drain();

    $display("tb_enc: %0d events and %0d hits decoded", events_checked, hits_checked);
    $display("tb_enc: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
