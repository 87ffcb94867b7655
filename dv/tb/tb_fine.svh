// Directed tests of the fine time and the time gate

  localparam fine_cfg_t FINE_OFF = '{
      send: 1'b0,
      gate: 1'b0,
      start: '0,
      length: GATE_W'(GATE_LENGTH_RESET)
  };
  localparam int FINE_CAL_DELAY_RESET = 100;
  localparam int FINE_HIT_BITS_ALL = 69;
  localparam int FINE_BLOCK_BITS = 64;

  // Record placed by a test, with the strobe that started its crossing
  typedef struct {
    longint unsigned crossing;
    rec_t rec;
  } fine_record_t;

  // Event expected by a script
  typedef struct {
    logic [TAG_W-1:0] tag;
    fine_cfg_t cfg;
    int window;
    int kept;
    int gated;
    longint bits;
  } fine_script_t;

  // Hit that a scripted event must send
  typedef struct {
    int   event_index;
    int   offset;
    rec_t rec;
  } fine_hit_t;

  fine_record_t fine_records[$];
  fine_script_t fine_script[$];
  fine_hit_t fine_hits[$];
  int fine_script_from = 0;
  int fine_next_address = 0;
  longint fine_gated_expected = 0;

  // Shadow of the programmed and active settings, and the settings of every trigger
  // It follows the register rules on its own, so the header flags are
  // checked against the specification and not against the reference model.
  bit fine_watch = 0;
  fine_cfg_t fine_programmed = FINE_OFF;
  fine_cfg_t fine_active = FINE_OFF;
  int fine_cal_delay = FINE_CAL_DELAY_RESET;
  bit fine_cal_armed = 0;
  longint unsigned fine_cal_fire = 0;
  longint unsigned fine_strobe_count = 0;
  fine_cfg_t fine_trigger_cfg[$];

  // Cycle in which the core reset ended and cycle of the latest APB access
  longint unsigned fine_release_cycle = 0;
  longint unsigned fine_apb_cycle = 0;
  logic fine_rst_before = 1'b0;

  // Data blocks of every event taken on the lane
  int fine_event_blocks[$];
  longint unsigned fine_events_before = 0;

  always @(posedge clk) begin
    bit was_armed;
    if (psel && penable && pready) fine_apb_cycle = cycle;
    if (rst_n && !fine_rst_before) fine_release_cycle = cycle;
    fine_rst_before = rst_n;

    // Core side first, as a write in the cycle of a BCR strobe is not activated by it
    if (!rst_n) begin
      fine_active = fine_programmed;
      fine_cal_armed = 0;

      // Drop the triggers whose events the reset cuts
      if (fine_watch && scoreboard_h != null) begin
        while (fine_trigger_cfg.size() > scoreboard_h.event_log.size()) begin
          void'(fine_trigger_cfg.pop_back());
        end
      end
    end else if (fc_strobe) begin
      fine_strobe_count++;
      if (fc_cmd == FC_BCR) fine_active = fine_programmed;
      was_armed = fine_cal_armed;
      if (fine_watch && fc_cmd == FC_TRIG) fine_trigger_cfg.push_back(fine_active);
      if (fine_cal_armed && fine_strobe_count == fine_cal_fire) begin
        fine_cal_armed = 0;
        if (fine_watch) fine_trigger_cfg.push_back(fine_active);
      end
      if (fc_cmd == FC_CAL && !was_armed) begin
        fine_cal_armed = 1;
        fine_cal_fire  = fine_strobe_count + longint'(fine_cal_delay);
      end
    end

    // Register side
    if (!presetn) begin
      fine_programmed = FINE_OFF;
      fine_cal_delay  = FINE_CAL_DELAY_RESET;
    end else if (psel && penable && pready && pwrite && pstrb == 4'hF) begin
      case (paddr)
        REG_FINE_CTRL: begin
          if (pwdata[31:2] == 0) begin
            fine_programmed.send = pwdata[0];
            fine_programmed.gate = pwdata[1];
          end
        end
        REG_GATE_START: begin
          if (pwdata <= GATE_START_MAX) fine_programmed.start = TIME_W'(pwdata);
        end
        REG_GATE_LENGTH: begin
          if (pwdata >= GATE_LENGTH_MIN && pwdata <= GATE_LENGTH_MAX) begin
            fine_programmed.length = GATE_W'(pwdata);
          end
        end
        REG_CAL_DELAY: begin
          if (pwdata >= 1 && pwdata <= 511) fine_cal_delay = int'(pwdata);
        end
        default: ;
      endcase
    end
  end

  // Note the data blocks of each event once its trailer is taken
  always @(negedge clk) begin
    if (fine_watch && u_lane.events_seen != fine_events_before) begin
      fine_event_blocks.push_back(u_lane.data_blocks);
    end
    fine_events_before = u_lane.events_seen;
  end

  function automatic fine_cfg_t fine_cfg(bit send, bit gate, int start, int length);
    fine_cfg_t cfg;
    cfg.send   = send;
    cfg.gate   = gate;
    cfg.start  = TIME_W'(start);
    cfg.length = GATE_W'(length);
    return cfg;
  endfunction

  function automatic string fine_cfg_text(fine_cfg_t cfg);
    return $sformatf("SEND %0d GATE %0d, gate of %0d from %0d", cfg.send, cfg.gate, cfg.length,
                     cfg.start);
  endfunction

  // Whether a hit time passes the gate
  // The end is summed in int, which matches the 11-bit end of the specification.
  function automatic bit fine_kept(fine_cfg_t cfg, int time_value);
    if (!cfg.gate) return 1;
    return time_value >= int'(cfg.start) && time_value < int'(cfg.start) + int'(cfg.length);
  endfunction

  // Length of a hit code
  function automatic int fine_code_bits(logic [PIXELS-1:0] hitmap, bit send);
    int bits;
    logic [3:0] half;
    bits = OFFSET_W + ADDR_W + 2;
    if (send) bits += FINE_W;
    for (int h = 0; h < 2; h++) begin
      half = hitmap[4*h+:4];
      if (half != 0) begin
        bits += half[1:0] != 0 ? 2 : 1;
        if (half[1:0] != 0) bits += half[0] ? 2 : 1;
        if (half[3:2] != 0) bits += half[2] ? 2 : 1;
      end
    end
    return bits + TOT_W * $countones(hitmap);
  endfunction

  // Fields of a decoded hit
  function automatic int fine_key_offset(hit_key_t key);
    return int'(key[54:53]);
  endfunction

  function automatic logic [ADDR_W-1:0] fine_key_addr(hit_key_t key);
    return key[52:40];
  endfunction

  function automatic logic [39:0] fine_key_pixels(hit_key_t key);
    return key[39:0];
  endfunction

  function automatic logic [FINE_W-1:0] fine_key_fine(hit_key_t key);
    return key[62:55];
  endfunction

  // Header flags of a received event
  function automatic bit fine_event_send(tb_lane_event event_seen);
    return event_seen.send;
  endfunction

  function automatic bit fine_event_gate(tb_lane_event event_seen);
    return event_seen.gate;
  endfunction

  // Write a register and check the response
  task automatic fine_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe_bits,
                            bit error_expected);
    /* verilator no_inline_task */
    bit error;
    u_apb.write_strobe(addr, data, strobe_bits, error);
    check(error == error_expected, $sformatf(
          "write of 0x%08h to 0x%03h with strobe %b answered error %0d, expected %0d",
          data,
          addr,
          strobe_bits,
          error,
          error_expected
          ));
  endtask

  // Program the settings without activating them
  task automatic fine_program(fine_cfg_t cfg);
    /* verilator no_inline_task */
    fine_write(REG_GATE_START, 32'(cfg.start), 4'hF, 0);
    fine_write(REG_GATE_LENGTH, 32'(cfg.length), 4'hF, 0);
    fine_write(REG_FINE_CTRL, {30'd0, cfg.gate, cfg.send}, 4'hF, 0);
  endtask

  // Program the settings and activate them with a BCR
  task automatic fine_activate(fine_cfg_t cfg, output longint unsigned mark);
    /* verilator no_inline_task */
    fine_program(cfg);
    u_fast_cmd.send(FC_BCR);
    mark = u_fast_cmd.strobes;
    info($sformatf("BCR activating %s", fine_cfg_text(cfg)));
  endtask

  // Offer a record of the crossing that started k strobes after a BCR
  // The strobe of that crossing must have been sampled, and the crossing
  // must stay open until the record is taken.
  function automatic void fine_offer(longint unsigned mark, int k, int fine_time,
                                     logic [PIXELS-1:0] hitmap = '0);
    fine_record_t item;
    int port;
    port = fine_next_address % NUM_PORTS;
    item.rec.addr = ADDR_W'(port * REGIONS_PER_PORT +
                            (fine_next_address / NUM_PORTS) % REGIONS_PER_PORT);
    item.rec.hitmap = hitmap != 0 ? hitmap : PIXELS'(urange(1, 255));
    item.rec.tot = draw_word();
    item.rec.fine = FINE_W'(fine_time);
    item.rec.stamp = BCID_W'(k % BCID_SPAN);
    item.crossing = mark + longint'(k);
    fine_next_address++;
    u_matrix.directed[port].push_back(item.rec);
    fine_records.push_back(item);
  endfunction

  // Offer a record at a hit time of the window that starts k strobes after a BCR
  function automatic void fine_offer_time(longint unsigned mark, int k, int time_value, int window,
                                          logic [PIXELS-1:0] hitmap = '0);
    if (time_value < 0 || time_value >= 256 * window) return;
    fine_offer(mark, k + time_value / 256, time_value % 256, hitmap);
  endfunction

  // Start a script once every earlier event has arrived
  task automatic fine_script_start();
    /* verilator no_inline_task */
    wait_events(400);
    fine_script.delete();
    fine_hits.delete();
    fine_records.delete();
    fine_script_from = scoreboard_h.event_log.size();
  endtask

  // Note the event that a trigger on a strobe must bring
  function automatic void fine_expect(logic [TAG_W-1:0] tag, longint unsigned strobe, int latency,
                                      int window, fine_cfg_t cfg);
    fine_script_t item;
    longint unsigned first;
    fine_hit_t hit;
    int offset;
    int time_value;
    item.tag = tag;
    item.cfg = cfg;
    item.window = window;
    item.kept = 0;
    item.gated = 0;
    item.bits = 0;
    first = strobe - longint'(latency + window - 1);
    foreach (fine_records[i]) begin
      if (fine_records[i].crossing >= first &&
          fine_records[i].crossing < first + longint'(window)) begin
        offset = int'(fine_records[i].crossing - first);
        time_value = offset * 256 + int'(fine_records[i].rec.fine);
        if (fine_kept(cfg, time_value)) begin
          item.kept++;
          item.bits += fine_code_bits(fine_records[i].rec.hitmap, cfg.send);
          hit.event_index = fine_script.size();
          hit.offset = offset;
          hit.rec = fine_records[i].rec;
          fine_hits.push_back(hit);
        end else begin
          item.gated++;
        end
      end
    end
    fine_script.push_back(item);
    fine_gated_expected += item.gated;
  endfunction

  // Send a TRIG on a strobe after a mark and note its event
  task automatic fine_trigger(longint unsigned mark, int offset, logic [TAG_W-1:0] tag, int latency,
                              int window, fine_cfg_t cfg);
    /* verilator no_inline_task */
    send_at(mark, offset, FC_TRIG, tag);
    fine_expect(tag, mark + longint'(offset), latency, window, cfg);
  endtask

  // Match the hits of one scripted event
  task automatic fine_compare_hits(string what, int e, tb_lane_event seen);
    /* verilator no_inline_task */
    bit matched[$];
    int found;
    hit_key_t key;
    logic [ADDR_W-1:0] addr;
    string text;
    rec_t rec;
    matched.delete();
    foreach (fine_hits[i]) matched.push_back(0);
    foreach (seen.hits[h]) begin
      key   = seen.hits[h];
      addr  = fine_key_addr(key);
      text  = key_text(key);
      found = -1;
      foreach (fine_hits[i]) begin
        if (fine_hits[i].event_index != e || matched[i]) continue;
        if (found < 0 && fine_hits[i].rec.addr == addr) found = i;
      end
      if (found < 0) begin
        check(0, $sformatf(
              "%s: event %0d sends a hit that was gated or never offered: %s", what, e, text));
        continue;
      end
      matched[found] = 1;
      rec = fine_hits[found].rec;
      check(fine_key_offset(key) == fine_hits[found].offset, $sformatf(
            "%s: event %0d hit decoded as %s, expected offset %0d",
            what,
            e,
            text,
            fine_hits[found].offset
            ));
      check(fine_key_pixels(key) == {rec.hitmap, hit_tot(rec)}, $sformatf(
            "%s: event %0d hit decoded as %s, expected map %02h", what, e, text, rec.hitmap));
      if (fine_script[e].cfg.send) begin
        check(fine_key_fine(key) == rec.fine, $sformatf(
              "%s: event %0d hit decoded as %s, expected fine time %0d", what, e, text, rec.fine));
      end
    end
    foreach (fine_hits[i]) begin
      if (fine_hits[i].event_index == e && !matched[i]) begin
        check(0, $sformatf(
              "%s: event %0d misses the hit of region %0d at time %0d",
              what,
              e,
              fine_hits[i].rec.addr,
              fine_hits[i].offset * 256 + int'(fine_hits[i].rec.fine)
              ));
      end
    end
  endtask

  // Compare the events of the script with what arrived
  task automatic fine_compare_script(string what);
    /* verilator no_inline_task */
    tb_lane_event seen;
    int count;
    int index;
    bit send_seen;
    bit gate_seen;
    string text;
    longint blocks_expected;
    wait_events(400);
    count = scoreboard_h.event_log.size() - fine_script_from;
    check(count == fine_script.size(), $sformatf(
          "%s: %0d events, the script expects %0d", what, count, fine_script.size()));
    if (count > fine_script.size()) count = fine_script.size();
    for (int e = 0; e < count; e++) begin
      index = fine_script_from + e;
      seen  = scoreboard_h.event_log[index];
      check(seen.tag == fine_script[e].tag && !seen.skipped && !seen.truncated, $sformatf(
            "%s: event %0d tag %0d skipped %0d truncated %0d, expected tag %0d served",
            what,
            e,
            seen.tag,
            seen.skipped,
            seen.truncated,
            fine_script[e].tag
            ));
      send_seen = fine_event_send(seen);
      gate_seen = fine_event_gate(seen);
      text = fine_cfg_text(fine_script[e].cfg);
      check(send_seen == fine_script[e].cfg.send && gate_seen == fine_script[e].cfg.gate, $sformatf(
            "%s: event %0d header shows SEND %0d GATE %0d, expected %s",
            what,
            e,
            send_seen,
            gate_seen,
            text
            ));
      check(seen.hit_count == fine_script[e].kept, $sformatf(
            "%s: event %0d carries %0d hits, expected %0d with %0d gated",
            what,
            e,
            seen.hit_count,
            fine_script[e].kept,
            fine_script[e].gated
            ));
      blocks_expected = (fine_script[e].bits + FINE_BLOCK_BITS - 1) / FINE_BLOCK_BITS;
      check(index < fine_event_blocks.size(), $sformatf("%s: no block count for event %0d", what, e
            ));
      if (index < fine_event_blocks.size()) begin
        check(longint'(fine_event_blocks[index]) == blocks_expected, $sformatf(
              "%s: event %0d in %0d data blocks, expected %0d for %0d code bits",
              what,
              e,
              fine_event_blocks[index],
              blocks_expected,
              fine_script[e].bits
              ));
      end
      fine_compare_hits(what, e, seen);
    end
    info($sformatf("%s: %0d events compared hit by hit", what, count));
  endtask

  // Compare GATED_HITS with the hits that the scripts gated
  task automatic fine_check_gated(string what);
    /* verilator no_inline_task */
    logic [31:0] value;
    repeat (COUNTER_LAG + 4) @(negedge clk);
    apb_read(REG_GATED_HITS, value);
    check(longint'(value) == fine_gated_expected, $sformatf(
          "%s: GATED_HITS reads %0d, expected %0d", what, value, fine_gated_expected));
    info($sformatf("%s: GATED_HITS %0d", what, value));
  endtask

  // Compare the header flags of every event with the settings of its trigger's strobe
  task automatic fine_check_flags();
    /* verilator no_inline_task */
    tb_lane_event seen;
    int count;
    int mismatches;
    int skipped;
    bit send_seen;
    bit gate_seen;
    string text;
    count = scoreboard_h.event_log.size();
    check(count == fine_trigger_cfg.size(), $sformatf(
          "%0d events received, %0d triggers taken", count, fine_trigger_cfg.size()));
    if (count > fine_trigger_cfg.size()) count = fine_trigger_cfg.size();
    mismatches = 0;
    skipped = 0;
    for (int i = 0; i < count; i++) begin
      seen = scoreboard_h.event_log[i];
      if (seen.skipped) skipped++;
      send_seen = fine_event_send(seen);
      gate_seen = fine_event_gate(seen);
      if (send_seen != fine_trigger_cfg[i].send || gate_seen != fine_trigger_cfg[i].gate) begin
        mismatches++;
        text = fine_cfg_text(fine_trigger_cfg[i]);
        check(0, $sformatf(
              "event %0d (tag %0d L1ID %0d skipped %0d) shows SEND %0d GATE %0d, its strobe had %s",
              i,
              seen.tag,
              seen.l1id,
              seen.skipped,
              send_seen,
              gate_seen,
              text
              ));
      end
    end
    info($sformatf(
         "header flags of %0d events (%0d skipped) compared, %0d wrong", count, skipped, mismatches
         ));
  endtask

  // Begin a directed test with an empty matrix
  task automatic fine_start(int latency, int window);
    /* verilator no_inline_task */
    hits_mean = 0;
    drain = 0;
    scoreboard_h.keep_events = 1;
    fine_watch = 1;
    start_up(latency, window);
  endtask

  // One gate on one event, with records at the given times and at random ones
  // With write_settings clear, the settings must already be programmed.
  task automatic fine_gate_round(fine_cfg_t cfg, int latency, int window, int times[$], int extra,
                                 logic [TAG_W-1:0] tag, bit write_settings = 1);
    /* verilator no_inline_task */
    longint unsigned mark;
    string what;
    what = $sformatf("WINDOW %0d, gate of %0d from %0d", window, cfg.length, cfg.start);
    fine_script_start();
    if (window != scoreboard_h.model.prog_window) apb_write(REG_WINDOW, window);
    if (write_settings) begin
      fine_activate(cfg, mark);
    end else begin
      u_fast_cmd.send(FC_BCR);
      mark = u_fast_cmd.strobes;
      info($sformatf("BCR activating %s as programmed", fine_cfg_text(cfg)));
    end
    u_fast_cmd.wait_strobes(window);
    foreach (times[i]) fine_offer_time(mark, 1, times[i], window);
    for (int i = 0; i < extra; i++) begin
      fine_offer_time(mark, 1, int'(urange(0, 256 * window - 1)), window);
    end
    fine_trigger(mark, latency + window, tag, latency, window, cfg);
    info($sformatf(
         "%s, SEND %0d: %0d records, %0d to send, %0d to gate",
         what,
         cfg.send,
         fine_records.size(),
         fine_script[0].kept,
         fine_script[0].gated
         ));
    fine_compare_script(what);
    fine_check_gated(what);
  endtask

  // Hits at both sides of both gate edges
  task automatic test_fine_gate_edges();
    /* verilator no_inline_task */
    localparam int LATENCY = 20;
    localparam int GATES = 16;
    int windows[GATES] = '{4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 2, 2, 2, 1, 1};
    int starts[GATES] = '{300, 0, 256, 1023, 5, 700, 1023, 1, 768, 0, 511, 200, 0, 511, 100, 255};
    int lengths[GATES] = '{200, 1, 256, 1, 1000, 1024, 1024, 999, 256, 1024, 2, 312, 511, 1, 50, 1};
    int times[$];
    fine_cfg_t cfg;
    fine_start(LATENCY, 4);
    for (int g = 0; g < GATES; g++) begin
      cfg = fine_cfg(g % 2 == 0, 1, starts[g], lengths[g]);
      times.delete();
      times.push_back(starts[g] - 1);
      times.push_back(starts[g]);
      times.push_back(starts[g] + lengths[g] - 1);
      times.push_back(starts[g] + lengths[g]);

      // Time 0 tells an end taken in 11 bits from one that wraps
      times.push_back(0);
      fine_gate_round(cfg, LATENCY, windows[g], times, 4, TAG_W'(g));
    end
    drain_events();
    fine_check_flags();
    fine_check_gated("after every gate");
    check_counters();
  endtask

  // A gate of the whole window and a gate reaching past it
  task automatic test_fine_gate_full();
    /* verilator no_inline_task */
    localparam int LATENCY = 20;
    int times[$];
    longint unsigned mark;
    logic [31:0] gated_before;
    logic [31:0] gated_after;
    fine_start(LATENCY, 4);

    // Every hit of a WINDOW 4 event kept
    for (int offset = 0; offset < 4; offset++) begin
      times.push_back(256 * offset);
      times.push_back(256 * offset + 255);
    end
    fine_gate_round(fine_cfg(1, 1, 0, 1024), LATENCY, 4, times, 24, 5'd1);
    fine_gate_round(fine_cfg(0, 1, 0, 1024), LATENCY, 4, times, 24, 5'd2);
    check(fine_gated_expected == 0, "the script gates a hit under the gate of the whole window");

    // Times 768 to 1,023 kept
    times = '{0, 255, 256, 511, 512, 766, 767, 768, 769, 1000, 1022, 1023};
    fine_gate_round(fine_cfg(1, 1, 768, 512), LATENCY, 4, times, 40, 5'd3);
    fine_gate_round(fine_cfg(0, 1, 768, 512), LATENCY, 4, times, 40, 5'd4);

    // Random traffic under the gate from 768
    info("random traffic under the gate of 512 from 768");
    hits_mean = 8;
    drain = 4;
    u_fast_cmd.period = 10;
    run_crossings(200);

    // Random traffic under the gate of the whole window
    // Triggers pause until the gate of 768 is out of flight. Every hit is
    // then sent, so triggers come every 20 crossings to leave the lane room.
    info("random traffic under the gate of 1,024 from 0");
    u_fast_cmd.period = 0;
    fine_activate(fine_cfg(1, 1, 0, 1024), mark);
    run_crossings(LATENCY + 10);
    wait_events(400);
    repeat (COUNTER_LAG + 4) @(negedge clk);
    apb_read(REG_GATED_HITS, gated_before);
    u_fast_cmd.period = 20;
    run_crossings(200);
    drain_events();
    apb_read(REG_GATED_HITS, gated_after);
    check(gated_after == gated_before, $sformatf(
          "GATED_HITS rose from %0d to %0d under the gate of the whole window",
          gated_before,
          gated_after
          ));
    fine_check_flags();
    check_counters();
  endtask

  // Gates across crossing boundaries
  task automatic test_fine_gate_boundary();
    /* verilator no_inline_task */
    localparam int LATENCY = 20;
    int times[$];
    longint unsigned mark;
    fine_start(LATENCY, 4);

    // From 200 to 311, across the boundary at 256
    times = '{0, 150, 199, 200, 201, 254, 255, 256, 257, 310, 311, 312, 400, 511};
    for (int i = 0; i < 20; i++) times.push_back(int'(urange(150, 350)));
    fine_gate_round(fine_cfg(1, 1, 200, 112), LATENCY, 4, times, 10, 5'd1);
    fine_gate_round(fine_cfg(0, 1, 200, 112), LATENCY, 4, times, 10, 5'd2);

    // From 700 to 800, across the boundary at 768
    times = '{699, 700, 767, 768, 800, 801, 512, 1023};
    for (int i = 0; i < 20; i++) times.push_back(int'(urange(650, 850)));
    fine_gate_round(fine_cfg(1, 1, 700, 101), LATENCY, 4, times, 10, 5'd3);

    // From 500 to 799, across two boundaries
    times = '{499, 500, 511, 512, 767, 768, 799, 800};
    for (int i = 0; i < 20; i++) times.push_back(int'(urange(450, 850)));
    fine_gate_round(fine_cfg(1, 1, 500, 300), LATENCY, 4, times, 10, 5'd4);

    // From 400 to 649 in a WINDOW 3 event
    times = '{399, 400, 511, 512, 649, 650, 767};
    fine_gate_round(fine_cfg(1, 1, 400, 250), LATENCY, 3, times, 20, 5'd5);

    // Random traffic under a gate across a boundary
    info("random traffic under the gate of 112 from 200");
    apb_write(REG_WINDOW, 4);
    fine_activate(fine_cfg(1, 1, 200, 112), mark);
    hits_mean = 10;
    drain = 4;
    u_fast_cmd.period = 10;
    run_crossings(200);
    drain_events();
    fine_check_flags();
    check_counters();
  endtask

  // Gates that keep nothing
  task automatic test_fine_gate_empty();
    /* verilator no_inline_task */
    localparam int LATENCY = 20;
    int times[$];
    int first_event;
    int served;
    int hits;
    int blocks;
    longint unsigned mark;
    fine_start(LATENCY, 2);

    // Gates starting at the end of the window or later
    times = '{0, 1, 255, 256, 511};
    fine_gate_round(fine_cfg(1, 1, 900, 100), LATENCY, 2, times, 8, 5'd1);
    fine_gate_round(fine_cfg(0, 1, 512, 1), LATENCY, 2, times, 8, 5'd2);
    fine_gate_round(fine_cfg(1, 1, 256, 1024), LATENCY, 1, times, 8, 5'd3);

    // Gate between the hits
    times.delete();
    for (int i = 0; i < 10; i++) times.push_back(int'(urange(0, 99)));
    for (int i = 0; i < 20; i++) times.push_back(int'(urange(200, 1023)));
    times.push_back(99);
    times.push_back(200);
    fine_gate_round(fine_cfg(1, 1, 100, 100), LATENCY, 4, times, 0, 5'd4);
    fine_gate_round(fine_cfg(0, 1, 100, 100), LATENCY, 4, times, 0, 5'd5);

    // No hit at all under a gate
    times.delete();
    fine_gate_round(fine_cfg(1, 1, 0, 10), LATENCY, 4, times, 0, 5'd6);

    // Random traffic under a gate past the window
    info("random traffic under the gate of 100 from 900 with WINDOW 2");
    apb_write(REG_WINDOW, 2);
    fine_activate(fine_cfg(1, 1, 900, 100), mark);
    first_event = scoreboard_h.event_log.size();
    hits_mean = 8;
    drain = 4;
    u_fast_cmd.period = 10;
    run_crossings(150);
    drain_events();
    served = 0;
    for (int i = first_event; i < scoreboard_h.event_log.size(); i++) begin
      if (!scoreboard_h.event_log[i].skipped) served++;
      hits   = scoreboard_h.event_log[i].hit_count;
      blocks = i < fine_event_blocks.size() ? fine_event_blocks[i] : -1;
      check(hits == 0 && blocks == 0, $sformatf(
            "event %0d under a gate past the window: %0d hits in %0d data blocks", i, hits, blocks
            ));
    end
    info($sformatf("%0d served events with every hit gated", served));
    check(served > 10, $sformatf("only %0d served events under the gate past the window", served));
    fine_check_flags();
    check_counters();
  endtask

  // GATE set alone after a register-file reset
  task automatic test_fine_gate_alone();
    /* verilator no_inline_task */
    localparam int LATENCY = 20;
    int times[$];
    logic [31:0] gated;
    fine_start(LATENCY, 4);

    // Program every setting, then reset the register file
    fine_program(fine_cfg(1, 1, 100, 7));
    info("register-file reset with every fine-time setting programmed");
    @(negedge clk);
    presetn = 0;
    repeat (4) @(negedge clk);
    presetn = 1;
    repeat (2) @(negedge clk);
    read_expect(REG_FINE_CTRL, 0, 0);
    read_expect(REG_GATE_START, 0, 0);
    read_expect(REG_GATE_LENGTH, 0, GATE_LENGTH_RESET);
    read_expect(REG_GATED_HITS, 0, 0);
    apb_write(REG_LATENCY, LATENCY);

    // Events of release 1.0 first
    times = '{0, 255, 256, 1023};
    fine_gate_round(FINE_OFF, LATENCY, 4, times, 16, 5'd1, 0);

    // GATE alone with the gate at its reset values
    info("FINE_CTRL.GATE alone");
    fine_write(REG_FINE_CTRL, 32'h2, 4'hF, 0);
    times = '{0, 1, 255, 256, 511, 512, 767, 768, 1022, 1023};
    fine_gate_round(fine_cfg(0, 1, 0, GATE_LENGTH_RESET), LATENCY, 4, times, 30, 5'd2, 0);
    check(fine_gated_expected == 0, "the script gates a hit under the reset gate");

    // Random traffic
    info("random traffic with GATE alone");
    hits_mean = 6;
    drain = 4;
    u_fast_cmd.period = 12;
    run_crossings(300);
    drain_events();
    apb_read(REG_GATED_HITS, gated);
    check(gated == 0, $sformatf("GATED_HITS reads %0d with the gate at its reset values", gated));
    fine_check_flags();
    check_counters();
  endtask

  // Settings changed at BCRs with triggers served, skipped and in flight
  task automatic test_fine_bcr_change();
    /* verilator no_inline_task */
    localparam int LATENCY = 20;
    localparam int WINDOW = 4;
    localparam int BURST = 40;
    localparam int CAL_EVENT_TAG = 30;
    longint unsigned mark;
    longint unsigned skipped_before;
    longint unsigned skipped_after;
    int calibration_events;
    bit send_seen;
    bit gate_seen;
    tb_lane_event seen;
    allow_capacity_skip = 1;
    drain = 4;
    scoreboard_h.keep_events = 1;
    fine_watch = 1;
    start_up(LATENCY, WINDOW);

    // Served with the lane free
    fine_activate(fine_cfg(1, 1, 256, 512), mark);
    for (int i = 0; i < 4; i++) send_at(mark, 30 + 6 * i, FC_TRIG, TAG_W'(i));
    wait_events(400);
    skipped_before = model_h.tally.skipped;

    // Reach the in-flight limit behind a stalled lane
    info($sformatf("%0d triggers on consecutive strobes into a stalled lane", BURST));
    u_lane.force_stall = 1;
    for (int i = 0; i < BURST; i++) u_fast_cmd.send(FC_TRIG, TAG_W'(i % CAL_EVENT_TAG));

    // Change the settings at a BCR on which a calibration trigger fires
    fine_program(fine_cfg(0, 1, 0, 300));
    apb_write(REG_CAL_DELAY, 3);
    apb_write(REG_CAL_TAG, CAL_EVENT_TAG);
    u_fast_cmd.send(FC_TRIG, 5'd20);
    u_fast_cmd.send(FC_CAL);
    u_fast_cmd.send(FC_TRIG, 5'd21);
    u_fast_cmd.send(FC_TRIG, 5'd22);
    u_fast_cmd.send(FC_BCR);
    mark = u_fast_cmd.strobes;
    info("BCR with the lane stalled and a calibration trigger on its strobe");
    u_fast_cmd.send(FC_TRIG, 5'd23);
    u_fast_cmd.send(FC_TRIG, 5'd24);
    run_crossings(10);
    info("releasing the lane");
    u_lane.force_stall = 0;
    for (int i = 0; i < 6; i++) send_at(mark, 20 + 6 * i, FC_TRIG, TAG_W'(24 + i));
    wait_events(600);

    // Program settings that the next core reset activates
    fine_program(fine_cfg(1, 0, 100, 50));
    u_fast_cmd.wait_strobes(1);
    mark = u_fast_cmd.strobes;
    send_at(mark, 2, FC_TRIG, 5'd1);
    wait_events(400);
    info("core reset with SEND alone programmed");
    core_reset_pulse(2);
    mark = u_fast_cmd.strobes;
    send_at(mark, 2, FC_TRIG, 5'd2);
    send_at(mark, 3, FC_TRIG, 5'd3);
    fine_program(fine_cfg(1, 1, 512, 1024));
    send_at(mark, 12, FC_TRIG, 5'd4);

    // Synchronize with a BCR that meets a FINE_CTRL write
    info("synchronizing BCR in the cycle of a FINE_CTRL write");
    write_on_strobe(FC_BCR, REG_FINE_CTRL, 32'h0);
    mark = u_fast_cmd.strobes;
    send_at(mark, 1, FC_TRIG, 5'd5);
    for (int i = 0; i < 4; i++) send_at(mark, LATENCY + WINDOW + 4 * i, FC_TRIG, TAG_W'(6 + i));

    // Activate the write with a plain BCR
    u_fast_cmd.wait_strobes(10);
    u_fast_cmd.send(FC_BCR);
    mark = u_fast_cmd.strobes;
    for (int i = 0; i < 4; i++) send_at(mark, 5 + 4 * i, FC_TRIG, TAG_W'(10 + i));
    run_crossings(20);
    drain_events();
    skipped_after = model_h.tally.skipped;
    info($sformatf(
         "%0d events skipped, %0d while unsynchronized",
         skipped_after - skipped_before,
         model_h.points.skip_unsynced
         ));
    check(skipped_after - skipped_before >= 8, $sformatf(
          "only %0d skipped events, the stall did not reach the in-flight limit",
          skipped_after - skipped_before
          ));
    check(model_h.points.skip_unsynced >= 3, $sformatf(
          "%0d triggers skipped while unsynchronized", model_h.points.skip_unsynced));
    check(model_h.tally.trig_lost == 0, $sformatf("%0d triggers lost", model_h.tally.trig_lost));

    // The calibration trigger takes the settings that its BCR activates
    calibration_events = 0;
    foreach (scoreboard_h.event_log[i]) begin
      seen = scoreboard_h.event_log[i];
      if (seen.tag != CAL_EVENT_TAG) continue;
      calibration_events++;
      send_seen = fine_event_send(seen);
      gate_seen = fine_event_gate(seen);
      check(!send_seen && gate_seen, $sformatf(
            "calibration event skipped %0d shows SEND %0d GATE %0d, its BCR activated SEND 0 GATE 1",
            seen.skipped,
            send_seen,
            gate_seen
            ));
    end
    check(calibration_events == 1, $sformatf("%0d calibration events", calibration_events));
    fine_check_flags();
    check_counters();
  endtask

  // The longest hit code at every bit position of a data block
  task automatic test_fine_packer();
    /* verilator no_inline_task */
    localparam int LATENCY = 20;
    localparam int ROUNDS = 4;
    int counts[ROUNDS] = '{100, 64, 100, 64};
    bit positions[FINE_BLOCK_BITS];
    longint unsigned mark;
    int covered;
    fine_cfg_t cfg;
    fine_start(LATENCY, 1);

    // Check that 64 codes of 69 bits start at every bit position
    foreach (positions[i]) positions[i] = 0;
    for (int k = 0; k < FINE_BLOCK_BITS; k++) begin
      positions[(k*FINE_HIT_BITS_ALL)%FINE_BLOCK_BITS] = 1;
    end
    covered = 0;
    foreach (positions[i]) covered += int'(positions[i]);
    check(covered == FINE_BLOCK_BITS, $sformatf(
          "64 codes of %0d bits start at %0d positions", FINE_HIT_BITS_ALL, covered));
    check(fine_code_bits(8'hFF, 1) == FINE_HIT_BITS_ALL, $sformatf(
          "code of eight pixels with the fine time takes %0d bits", fine_code_bits(8'hFF, 1)));
    check(fine_code_bits(8'h01, 0) == OFFSET_W + ADDR_W + 6 + TOT_W, "code of one pixel");

    // One event of eight-pixel hits per round, with and without the fine time
    for (int round = 0; round < ROUNDS; round++) begin
      cfg = fine_cfg(round < 2, 0, 0, GATE_LENGTH_RESET);
      fine_script_start();
      fine_activate(cfg, mark);
      u_fast_cmd.wait_strobes(1);
      for (int i = 0; i < counts[round]; i++) begin
        fine_offer(mark, 1, i < 2 ? 255 * i : int'(urange(0, 255)), 8'hFF);
      end
      fine_trigger(mark, LATENCY + 1, TAG_W'(round), LATENCY, 1, cfg);
      info($sformatf(
           "%0d hits of eight pixels with SEND %0d: %0d code bits",
           counts[round],
           cfg.send,
           fine_script[0].bits
           ));
      fine_compare_script($sformatf("%0d hits with SEND %0d", counts[round], cfg.send));
    end

    // The same codes with the gate on
    fine_script_start();
    cfg = fine_cfg(1, 1, 0, 256);
    fine_activate(cfg, mark);
    u_fast_cmd.wait_strobes(1);
    for (int i = 0; i < 70; i++) fine_offer(mark, 1, int'(urange(0, 255)), 8'hFF);
    fine_trigger(mark, LATENCY + 1, 5'd9, LATENCY, 1, cfg);
    fine_compare_script("70 hits with SEND and GATE");
    drain_events();
    fine_check_flags();
    fine_check_gated("after every round");
    check_counters();
  endtask

  // One record kept in one event and gated in another
  task automatic test_fine_overlap();
    /* verilator no_inline_task */
    localparam int LATENCY = 20;
    localparam int WINDOW = 4;
    longint unsigned mark;
    fine_cfg_t cfg;
    fine_start(LATENCY, WINDOW);

    // Two triggers one crossing apart see times 256 apart
    cfg = fine_cfg(1, 1, 256, 512);
    fine_script_start();
    fine_activate(cfg, mark);
    u_fast_cmd.wait_strobes(5);
    fine_offer(mark, 1, 10);
    for (int k = 2; k <= 4; k++) begin
      fine_offer(mark, k, 0);
      fine_offer(mark, k, 255);
    end
    fine_offer(mark, 5, 0);
    fine_offer(mark, 5, 128);
    for (int k = 1; k <= 5; k++) begin
      for (int i = 0; i < 4; i++) fine_offer(mark, k, int'(urange(0, 255)));
    end
    fine_trigger(mark, LATENCY + WINDOW, 5'd1, LATENCY, WINDOW, cfg);
    fine_trigger(mark, LATENCY + WINDOW + 1, 5'd2, LATENCY, WINDOW, cfg);
    fine_compare_script("triggers one crossing apart");
    fine_check_gated("triggers one crossing apart");

    // Two triggers two crossings apart see times 512 apart
    cfg = fine_cfg(0, 1, 0, 300);
    fine_script_start();
    fine_activate(cfg, mark);
    u_fast_cmd.wait_strobes(6);
    for (int k = 1; k <= 6; k++) begin
      fine_offer(mark, k, 0);
      fine_offer(mark, k, 43);
      fine_offer(mark, k, 44);
      for (int i = 0; i < 4; i++) fine_offer(mark, k, int'(urange(0, 255)));
    end
    fine_trigger(mark, LATENCY + WINDOW, 5'd3, LATENCY, WINDOW, cfg);
    fine_trigger(mark, LATENCY + WINDOW + 2, 5'd4, LATENCY, WINDOW, cfg);
    fine_compare_script("triggers two crossings apart");
    fine_check_gated("triggers two crossings apart");

    // Four triggers on consecutive strobes
    cfg = fine_cfg(1, 1, 300, 400);
    fine_script_start();
    fine_activate(cfg, mark);
    u_fast_cmd.wait_strobes(7);
    for (int k = 1; k <= 7; k++) begin
      fine_offer(mark, k, 43);
      fine_offer(mark, k, 44);
      fine_offer(mark, k, 187);
      fine_offer(mark, k, 188);
      for (int i = 0; i < 4; i++) fine_offer(mark, k, int'(urange(0, 255)));
    end
    for (int t = 0; t < 4; t++) begin
      fine_trigger(mark, LATENCY + WINDOW + t, TAG_W'(5 + t), LATENCY, WINDOW, cfg);
    end
    fine_compare_script("triggers on four consecutive strobes");
    fine_check_gated("triggers on four consecutive strobes");
    drain_events();
    fine_check_flags();
    check_counters();
  endtask

  // One truncated event under a gate
  // The stimulus of link_error_data: each walk ends at entry 1, so two
  // records of every group are readable and the rest are leaked.
  task automatic fine_truncated_round(fine_cfg_t cfg, bit half_inside, logic [TAG_W-1:0] tag);
    /* verilator no_inline_task */
    localparam int LATENCY = 40;
    localparam int RECORDS = 40;
    localparam int BAD_WORD = 1;
    localparam int READABLE = 2 * NUM_GROUPS;
    longint unsigned mark;
    longint unsigned base;
    int pointer;
    int fine_time;
    int found;
    int inside_gate;
    longint gated;
    longint leaked;
    longint truncated;
    longint uncorrectable;
    bit send_seen;
    bit gate_seen;
    hit_key_t key;
    string text;
    tb_lane_event seen;
    allow_truncation = 1;
    allow_entry_loss = 1;
    fine_start(LATENCY, 1);
    fine_script_start();
    fine_activate(cfg, mark);
    run_crossings(4);

    // Store one crossing of 40 records
    u_fast_cmd.wait_strobes(1);
    base = u_fast_cmd.strobes;
    inside_gate = 0;
    for (int i = 0; i < RECORDS; i++) begin
      if (half_inside) fine_time = i % 2 == 0 ? int'(urange(0, 127)) : int'(urange(128, 255));
      else fine_time = int'(urange(0, 255));
      if (fine_kept(cfg, fine_time)) inside_gate++;
      fine_offer(mark, int'(base - mark), fine_time);
    end
    run_crossings(5);

    // Turn word 1 of every sublist into a pointer to itself
`ifdef TGR_LINK_PATH_PLACEHOLDER
    check(0, "link word path not set, the fault cannot be injected");
`endif
    for (int group = 0; group < NUM_GROUPS; group++) begin
      pointer = link_pointer(read_link_word(group, BAD_WORD));
      check(pointer == BAD_WORD + 1, $sformatf(
            "group %0d sublist word %0d points at %0d before the fault, expected %0d",
            group,
            BAD_WORD,
            pointer,
            BAD_WORD + 1
            ));
      flip_link_word(group, BAD_WORD, POINTER_BITS);
    end
    note_broken_words(NUM_GROUPS);
    text = fine_cfg_text(cfg);
    info($sformatf(
         "%s: %0d records, %0d of them inside the gate, sublists broken at word %0d",
         text,
         RECORDS,
         inside_gate,
         BAD_WORD
         ));
    send_at(base, LATENCY, FC_TRIG, tag);
    wait_events(100);
    repeat (COUNTER_LAG + 4) @(negedge clk);
    read_counter(REG_GATED_HITS, gated);
    read_counter(REG_LEAKED, leaked);
    read_counter(REG_TRUNCATED, truncated);
    read_counter(REG_UNCORRECTABLE, uncorrectable);

    // Check the readable part against the gate
    check(scoreboard_h.event_log.size() == fine_script_from + 1, $sformatf(
          "%0d events after one trigger", scoreboard_h.event_log.size() - fine_script_from));
    if (scoreboard_h.event_log.size() > fine_script_from) begin
      seen = scoreboard_h.event_log[$];
      info($sformatf(
           "truncated %0d, %0d hits sent, GATED_HITS %0d, LEAKED %0d",
           seen.truncated,
           seen.hit_count,
           gated,
           leaked
           ));
      check(!seen.skipped && seen.truncated, $sformatf(
            "event skipped %0d truncated %0d, expected served and truncated",
            seen.skipped,
            seen.truncated
            ));
      send_seen = fine_event_send(seen);
      gate_seen = fine_event_gate(seen);
      check(send_seen == cfg.send && gate_seen == cfg.gate, $sformatf(
            "header shows SEND %0d GATE %0d, expected %s", send_seen, gate_seen, text));
      check(longint'(seen.hit_count) + gated == READABLE, $sformatf(
            "%0d hits sent and %0d gated, the readable part holds %0d",
            seen.hit_count,
            gated,
            READABLE
            ));
      if (inside_gate == RECORDS) begin
        check(seen.hit_count == READABLE && gated == 0, $sformatf(
              "gate of every record: %0d hits sent, %0d gated", seen.hit_count, gated));
      end
      if (inside_gate == 0) begin
        check(seen.hit_count == 0 && gated == READABLE, $sformatf(
              "gate of no record: %0d hits sent, %0d gated", seen.hit_count, gated));
      end
      foreach (seen.hits[h]) begin
        key   = seen.hits[h];
        text  = key_text(key);
        found = -1;
        foreach (fine_records[i]) begin
          if (fine_records[i].rec.addr == fine_key_addr(key)) found = i;
        end
        check(found >= 0, $sformatf("truncated event sends a hit never offered: %s", text));
        if (found < 0) continue;
        check(fine_kept(cfg, int'(fine_records[found].rec.fine)), $sformatf(
              "truncated event sends a hit outside the gate: %s", text));
        if (cfg.send) begin
          check(
              fine_key_fine(key) == fine_records[found].rec.fine, $sformatf(
              "truncated event sends %s, expected fine time %0d", text, fine_records[found].rec.fine
              ));
        end
      end
    end
    check(leaked == RECORDS - READABLE, $sformatf(
          "LEAKED reads %0d, expected %0d", leaked, RECORDS - READABLE));
    check(truncated == 1, $sformatf("TRUNCATED reads %0d, expected 1", truncated));
    check(uncorrectable == NUM_GROUPS, $sformatf(
          "UNCORRECTABLE reads %0d, expected %0d", uncorrectable, NUM_GROUPS));
    run_crossings(10);
    drain_events();
    check_counters();
  endtask

  // Truncated events under gates of every, no and half the records
  task automatic test_fine_truncated();
    /* verilator no_inline_task */
    info("gate of every record");
    fine_truncated_round(fine_cfg(1, 1, 0, 1024), 0, 5'd1);
    info("gate past the window");
    fine_truncated_round(fine_cfg(0, 1, 256, 100), 0, 5'd2);
    info("gate of half the records");
    fine_truncated_round(fine_cfg(1, 1, 0, 128), 1, 5'd3);
    fine_check_flags();
  endtask

  // Read FINE_CTRL in the first cycle after a core reset of a number of crossings
  // It runs next to core_reset_pulse, which releases the reset 12 cycles a
  // crossing after asserting it.
  task automatic fine_read_after_core_reset(int crossings_low, logic [31:0] expected);
    /* verilator no_inline_task */
    logic [31:0] value;
    bit error;
    @(negedge rst_n);
    repeat (CROSSING_CYCLES * crossings_low - 2) @(negedge clk);
    u_apb.transfer(0, REG_FINE_CTRL, 0, 4'h0, value, error, 1);
    check(fine_apb_cycle == fine_release_cycle, $sformatf(
          "APB read completed in cycle %0d, the core reset ended in cycle %0d",
          fine_apb_cycle,
          fine_release_cycle
          ));
    check(!error && value == expected, $sformatf(
          "FINE_CTRL reads 0x%08h error %0d in the first cycle after the core reset, expected 0x%08h",
          value,
          error,
          expected
          ));
  endtask

  // Core reset with changed programmed settings
  task automatic test_fine_core_reset();
    /* verilator no_inline_task */
    localparam int LATENCY = 20;
    longint unsigned mark;
    fine_cfg_t changed;
    int first_after;
    int skipped_after;
    drain = 8;
    scoreboard_h.keep_events = 1;
    fine_watch = 1;
    start_up(LATENCY, 4);
    fine_activate(fine_cfg(1, 0, 0, 1024), mark);
    u_fast_cmd.period = 12;
    run_crossings(60);

    // Program without a BCR
    changed = fine_cfg(0, 1, 128, 640);
    fine_program(changed);
    info($sformatf("%s programmed without a BCR", fine_cfg_text(changed)));
    run_crossings(30);

    // Reset the core in mid-traffic
    // A strobe with an ECR, a record and an APB read meet the first cycle after it.
    info("core reset in mid-traffic");
    fork
      core_reset_pulse(2, 1);
      fine_read_after_core_reset(2, {30'd0, changed.gate, changed.send});
    join
    first_after = scoreboard_h.event_log.size();
    run_crossings(40);
    skipped_after = 0;
    for (int i = first_after; i < scoreboard_h.event_log.size(); i++) begin
      if (scoreboard_h.event_log[i].skipped) skipped_after++;
    end
    info($sformatf("%0d events skipped while unsynchronized", skipped_after));
    check(skipped_after >= 2, $sformatf(
          "%0d skipped events between the core reset and the BCR", skipped_after));

    // Synchronize on the reloaded settings, then change them at a BCR
    info("BCR after the core reset");
    u_fast_cmd.send(FC_BCR);
    run_crossings(100);
    fine_activate(fine_cfg(1, 1, 600, 300), mark);
    run_crossings(100);
    drain_events();
    fine_check_flags();
    check_counters();
  endtask

  // Register-file reset with changed settings
  task automatic test_fine_apb_reset();
    /* verilator no_inline_task */
    localparam int LATENCY = 20;
    longint unsigned mark;
    logic [31:0] value;
    logic [31:0] gated_before;
    logic [31:0] gated_after;
    longint gated_low;
    longint gated_high;
    bit error;
    int first_after;
    int flagged;
    tb_lane_event seen;
    drain = 8;
    scoreboard_h.keep_events = 1;
    fine_watch = 1;
    start_up(LATENCY, 4);
    fine_activate(fine_cfg(1, 1, 300, 400), mark);
    u_fast_cmd.period = 12;
    run_crossings(60);
    fine_program(fine_cfg(0, 1, 0, 200));
    run_crossings(10);

    // Reset the register file alone, with a read in the first cycle after it
    info("register-file reset in mid-traffic");
    counter_slack = scoreboard_h.model.pending.size() + 2;
    first_after   = scoreboard_h.event_log.size();
    @(negedge clk);
    presetn = 0;
    repeat (5) @(negedge clk);
    presetn = 1;
    u_apb.transfer(0, REG_FINE_CTRL, 0, 4'h0, value, error, 1);
    check(!error && value == 0, $sformatf(
          "FINE_CTRL reads 0x%08h error %0d in the first cycle after the register-file reset",
          value,
          error
          ));
    read_expect(REG_GATE_START, 0, 0);
    read_expect(REG_GATE_LENGTH, 0, GATE_LENGTH_RESET);

    // Keep the active settings until the next BCR
    run_crossings(80);
    flagged = 0;
    for (int i = first_after; i < scoreboard_h.event_log.size(); i++) begin
      seen = scoreboard_h.event_log[i];
      if (fine_event_send(seen) && fine_event_gate(seen)) flagged++;
    end
    info($sformatf("%0d events after the reset built with the settings active before it", flagged));
    check(flagged >= 4, $sformatf("%0d events with the settings active before the reset", flagged));
    gated_low = scoreboard_h.gated_low();
    apb_read(REG_GATED_HITS, value);
    gated_high = scoreboard_h.gated_high();
    info($sformatf(
         "GATED_HITS %0d since the reset, %0d to %0d by the events since it", value, gated_low,
         gated_high));
    check_range("GATED_HITS", value, gated_low, gated_high);

    // Activate the reset values with the next BCR
    // LATENCY is written back first, because its reset value would skip
    // every trigger after the BCR.
    info("BCR after the register-file reset");
    apb_write(REG_LATENCY, LATENCY);
    u_fast_cmd.send(FC_BCR);
    mark = u_fast_cmd.strobes;
    run_crossings(LATENCY + 10);
    wait_events(400);
    repeat (COUNTER_LAG + 4) @(negedge clk);
    apb_read(REG_GATED_HITS, gated_before);
    first_after = scoreboard_h.event_log.size();
    run_crossings(150);
    drain_events();
    apb_read(REG_GATED_HITS, gated_after);
    check(gated_after == gated_before, $sformatf(
          "GATED_HITS rose from %0d to %0d with the reset values active", gated_before, gated_after
          ));
    flagged = 0;
    for (int i = first_after; i < scoreboard_h.event_log.size(); i++) begin
      seen = scoreboard_h.event_log[i];
      if (!seen.skipped && !fine_event_send(seen) && !fine_event_gate(seen)) flagged++;
    end
    info($sformatf("%0d events served with the reset values after the BCR", flagged));
    check(flagged >= 8, $sformatf("%0d events served with the reset values", flagged));
    fine_check_flags();
    check_counters();
  endtask

  // Writes that every fine-time register must refuse
  task automatic fine_range_refusals();
    /* verilator no_inline_task */
    logic [3:0] partial[4] = '{4'b0001, 4'b0111, 4'b1110, 4'b0000};
    fine_write(REG_GATE_START, GATE_START_MAX + 1, 4'hF, 1);
    fine_write(REG_GATE_START, 32'h8000_0005, 4'hF, 1);
    fine_write(REG_GATE_START, 32'hFFFF_FFFF, 4'hF, 1);
    fine_write(REG_GATE_LENGTH, 0, 4'hF, 1);
    fine_write(REG_GATE_LENGTH, GATE_LENGTH_MAX + 1, 4'hF, 1);
    fine_write(REG_GATE_LENGTH, 2047, 4'hF, 1);
    fine_write(REG_GATE_LENGTH, 32'h8000_0010, 4'hF, 1);
    fine_write(REG_FINE_CTRL, 32'h4, 4'hF, 1);
    fine_write(REG_FINE_CTRL, 32'h7, 4'hF, 1);
    fine_write(REG_FINE_CTRL, 32'h8000_0000, 4'hF, 1);
    fine_write(REG_FINE_CTRL, 32'h8000_0003, 4'hF, 1);
    foreach (partial[i]) begin
      fine_write(REG_FINE_CTRL, 32'h2, partial[i], 1);
      fine_write(REG_GATE_START, 32'd5, partial[i], 1);
      fine_write(REG_GATE_LENGTH, 32'd10, partial[i], 1);
    end
  endtask

  // Reset values and range limits written out as numbers
  // The other checks take the limits from the package that the design
  // shares, so they would pass with a wrong limit in it. These use the
  // numbers of the register table and end at the reset values.
  task automatic fine_range_numbers();
    /* verilator no_inline_task */
    read_expect(REG_FINE_CTRL, 0, 32'd0);
    read_expect(REG_GATE_START, 0, 32'd0);
    read_expect(REG_GATE_LENGTH, 0, 32'd1024);
    read_expect(REG_GATED_HITS, 0, 32'd0);

    // Check GATE_START from 0 to 1,023
    fine_write(REG_GATE_START, 32'd1024, 4'hF, 1);
    read_expect(REG_GATE_START, 0, 32'd0);
    fine_write(REG_GATE_START, 32'd1023, 4'hF, 0);
    read_expect(REG_GATE_START, 0, 32'd1023);
    fine_write(REG_GATE_START, 32'd1024, 4'hF, 1);
    read_expect(REG_GATE_START, 0, 32'd1023);

    // Check GATE_LENGTH from 1 to 1,024
    fine_write(REG_GATE_LENGTH, 32'd1025, 4'hF, 1);
    read_expect(REG_GATE_LENGTH, 0, 32'd1024);
    fine_write(REG_GATE_LENGTH, 32'd1, 4'hF, 0);
    read_expect(REG_GATE_LENGTH, 0, 32'd1);
    fine_write(REG_GATE_LENGTH, 32'd0, 4'hF, 1);
    read_expect(REG_GATE_LENGTH, 0, 32'd1);
    fine_write(REG_GATE_LENGTH, 32'd1024, 4'hF, 0);
    read_expect(REG_GATE_LENGTH, 0, 32'd1024);

    // Refuse FINE_CTRL bits above bit 1, then restore the reset values
    fine_write(REG_FINE_CTRL, 32'd3, 4'hF, 0);
    fine_write(REG_FINE_CTRL, 32'd4, 4'hF, 1);
    read_expect(REG_FINE_CTRL, 0, 32'd3);
    fine_write(REG_FINE_CTRL, 32'd0, 4'hF, 0);
    fine_write(REG_GATE_START, 32'd0, 4'hF, 0);
    read_expect(REG_FINE_CTRL, 0, 32'd0);
    read_expect(REG_GATE_START, 0, 32'd0);
  endtask

  // Out-of-range and partial writes, and the edge values
  task automatic test_fine_range();
    /* verilator no_inline_task */
    localparam int LATENCY = 20;
    int times[$];
    fine_cfg_t cfg;
    fine_start(LATENCY, 4);

    // Compare the reset values and range limits with the register table
    info("reset values and range limits as numbers");
    fine_range_numbers();

    // Refuse every bad write at the reset values
    info("out-of-range and partial writes at the reset values");
    fine_range_refusals();
    read_expect(REG_FINE_CTRL, 0, 0);
    read_expect(REG_GATE_START, 0, 0);
    read_expect(REG_GATE_LENGTH, 0, GATE_LENGTH_RESET);

    // Refuse them over programmed values
    info("out-of-range and partial writes over programmed values");
    fine_program(fine_cfg(1, 1, 400, 100));
    fine_range_refusals();
    read_expect(REG_FINE_CTRL, 0, 3);
    read_expect(REG_GATE_START, 0, 400);
    read_expect(REG_GATE_LENGTH, 0, 100);
    fine_write(REG_GATED_HITS, 0, 4'hF, 1);
    read_expect(REG_GATED_HITS, 0, 0);

    // Take the edge values
    info("edge values");
    fine_write(REG_GATE_START, GATE_START_MAX, 4'hF, 0);
    read_expect(REG_GATE_START, 0, GATE_START_MAX);
    fine_write(REG_GATE_LENGTH, GATE_LENGTH_MIN, 4'hF, 0);
    read_expect(REG_GATE_LENGTH, 0, GATE_LENGTH_MIN);
    fine_write(REG_GATE_LENGTH, GATE_LENGTH_MAX, 4'hF, 0);
    read_expect(REG_GATE_LENGTH, 0, GATE_LENGTH_MAX);
    fine_write(REG_GATE_START, 0, 4'hF, 0);
    read_expect(REG_GATE_START, 0, 0);
    for (int value = 0; value < 4; value++) begin
      fine_write(REG_FINE_CTRL, value, 4'hF, 0);
      read_expect(REG_FINE_CTRL, 0, value);
    end

    // Events under the edge values, each BCR after a refused write
    cfg = fine_cfg(1, 1, GATE_START_MAX, GATE_LENGTH_MIN);
    fine_program(cfg);
    fine_write(REG_GATE_LENGTH, 0, 4'hF, 1);
    times = '{0, 1022, 1023, 1023};
    fine_gate_round(cfg, LATENCY, 4, times, 8, 5'd1, 0);
    cfg = fine_cfg(1, 1, GATE_START_MAX, GATE_LENGTH_MAX);
    fine_program(cfg);
    fine_write(REG_GATE_START, GATE_START_MAX + 1, 4'hF, 1);
    times = '{0, 1, 1022, 1023};
    fine_gate_round(cfg, LATENCY, 4, times, 8, 5'd2, 0);
    cfg = fine_cfg(0, 1, 0, GATE_LENGTH_MIN);
    fine_program(cfg);
    fine_write(REG_FINE_CTRL, 32'h4, 4'hF, 1);
    times = '{0, 0, 1, 256, 1023};
    fine_gate_round(cfg, LATENCY, 4, times, 8, 5'd3, 0);
    cfg = fine_cfg(1, 1, 0, GATE_LENGTH_MAX);
    fine_program(cfg);
    fine_write(REG_GATE_LENGTH, 32'd5, 4'b0001, 1);
    times = '{0, 1023};
    fine_gate_round(cfg, LATENCY, 4, times, 8, 5'd4, 0);
    drain_events();
    fine_check_flags();
    fine_check_gated("after every round");
    check_counters();
  endtask

  // Fine times of the random matrix as received on the lane
  // Every hit of these events is compared with its record, so the counts
  // are those that the matrix drew. Apart from the ends, which one record
  // in FINE_EDGE_EVERY takes, every value of a crossing is drawn alike.
  task automatic test_fine_draw();
    /* verilator no_inline_task */
    localparam int LATENCY = 20;
    localparam int WINDOW = 4;
    localparam int SLICES = 16;
    localparam int SLICE_VALUES = (FINE_MAX + 1) / SLICES;
    localparam real SLICE_TOLERANCE = 0.2;
    localparam real EDGE_TOLERANCE = 0.25;
    longint unsigned counts[FINE_MAX + 1];
    longint unsigned slices[SLICES];
    longint unsigned total;
    longint unsigned served;
    real value_share;
    real edge_share;
    real expected;
    int values_seen;
    tb_lane_event seen;
    foreach (counts[i]) counts[i] = 0;
    foreach (slices[i]) slices[i] = 0;
    scoreboard_h.keep_events = 1;
    fine_settings.send = 1;
    start_up(LATENCY, WINDOW);

    // Run random traffic at the trigger rate specified for SEND without a gate
    u_fast_cmd.period = trig_spacing;
    run_crossings(crossings);
    drain_events();

    // Count the fine times of the hits received
    total  = 0;
    served = 0;
    foreach (scoreboard_h.event_log[e]) begin
      seen = scoreboard_h.event_log[e];
      if (seen.skipped) continue;
      served++;
      check(seen.send, $sformatf("event L1ID %0d sent without the fine time", seen.l1id));
      foreach (seen.hits[h]) begin
        counts[fine_key_fine(seen.hits[h])]++;
        total++;
      end
    end
    foreach (counts[v]) slices[v/SLICE_VALUES] += counts[v];
    info($sformatf(
         "%0d hits in %0d served events, %0d at fine time 0 and %0d at %0d",
         total,
         served,
         counts[0],
         counts[FINE_MAX],
         FINE_MAX
         ));
    check(total >= 4000, $sformatf("only %0d hits received", total));

    // Work out the shares that the matrix draws
    value_share = (1.0 - 1.0 / real'(FINE_EDGE_EVERY)) / real'(FINE_MAX + 1);
    edge_share  = 0.5 / real'(FINE_EDGE_EVERY) + value_share;

    // Check both ends, each at its own share
    expected = edge_share * real'(total);
    check(real'(counts[0]) >= expected * (1.0 - EDGE_TOLERANCE) &&
              real'(counts[0]) <= expected * (1.0 + EDGE_TOLERANCE), $sformatf(
          "%0d hits at fine time 0, expected about %.0f", counts[0], expected));
    check(real'(counts[FINE_MAX]) >= expected * (1.0 - EDGE_TOLERANCE) &&
              real'(counts[FINE_MAX]) <= expected * (1.0 + EDGE_TOLERANCE), $sformatf(
          "%0d hits at fine time %0d, expected about %.0f", counts[FINE_MAX], FINE_MAX, expected));

    // Check every value and every sixteenth of the crossing
    values_seen = 0;
    foreach (counts[v]) if (counts[v] > 0) values_seen++;
    check(values_seen == FINE_MAX + 1, $sformatf(
          "%0d of the %0d fine times received", values_seen, FINE_MAX + 1));
    for (int slice = 0; slice < SLICES; slice++) begin
      expected = value_share * real'(SLICE_VALUES) * real'(total);
      if (slice == 0 || slice == SLICES - 1) expected += 0.5 / real'(FINE_EDGE_EVERY) * real'(total);
      info($sformatf(
           "fine times %0d to %0d: %0d hits, expected about %.0f",
           slice * SLICE_VALUES,
           (slice + 1) * SLICE_VALUES - 1,
           slices[slice],
           expected
           ));
      check(real'(slices[slice]) >= expected * (1.0 - SLICE_TOLERANCE) &&
                real'(slices[slice]) <= expected * (1.0 + SLICE_TOLERANCE), $sformatf(
            "%0d hits at fine times %0d to %0d, expected about %.0f",
            slices[slice],
            slice * SLICE_VALUES,
            (slice + 1) * SLICE_VALUES - 1,
            expected
            ));
    end
    check_fine_seen();
    check_counters();
  endtask

  // A truncated gated event against the readable part sent whole
  // A calibration trigger fires on the BCR strobe that follows the gated
  // trigger and takes SEND alone, which that BCR activates. Its walk meets
  // the same broken link words, so it sends the whole readable part of the
  // crossing, and the gated event must send exactly the hits of that part
  // inside its gate and count the others.
  task automatic test_fine_truncated_readable();
    /* verilator no_inline_task */
    localparam int LATENCY = 40;
    localparam int WINDOW = 2;
    localparam int RECORDS = 40;
    localparam int BAD_WORD = 1;
    localparam int READABLE = 2 * NUM_GROUPS;
    localparam int CAL_DELAY = 2;
    localparam logic [TAG_W-1:0] GATED_TAG = 5'd1;
    localparam logic [TAG_W-1:0] CAL_EVENT_TAG = 5'd30;
    fine_cfg_t gated_cfg;
    fine_cfg_t open_cfg;
    longint unsigned mark;
    longint unsigned base;
    int pointer;
    int fine_time;
    int found;
    int kept_expected;
    int gated_expected;
    longint gated;
    longint leaked;
    longint truncated;
    longint uncorrectable;
    logic [31:0] status;
    bit readable[int];
    bit kept[int];
    hit_key_t key;
    rec_t rec;
    string text;
    tb_lane_event gated_event;
    tb_lane_event open_event;
    allow_truncation = 1;
    allow_entry_loss = 1;

    // The crossing is the last of the gated window and the first of the
    // calibration window, so the gate from 128 to 383 keeps fine times
    // below 128 of it in the first event.
    gated_cfg = fine_cfg(1, 1, 128, 256);
    open_cfg  = fine_cfg(1, 0, 0, 1024);
    fine_start(LATENCY, WINDOW);
    fine_script_start();
    apb_write(REG_CAL_DELAY, CAL_DELAY);
    apb_write(REG_CAL_TAG, 32'(CAL_EVENT_TAG));
    fine_activate(gated_cfg, mark);
    run_crossings(4);

    // Store one crossing of 40 records, half of them on each side of the gate
    u_fast_cmd.wait_strobes(1);
    base = u_fast_cmd.strobes;
    for (int i = 0; i < RECORDS; i++) begin
      fine_time = i % 2 == 0 ? int'(urange(0, 127)) : int'(urange(128, 255));
      fine_offer(mark, int'(base - mark), fine_time);
    end
    run_crossings(5);

    // Turn word 1 of every sublist into a pointer to itself
`ifdef TGR_LINK_PATH_PLACEHOLDER
    check(0, "link word path not set, the fault cannot be injected");
`endif
    for (int group = 0; group < NUM_GROUPS; group++) begin
      pointer = link_pointer(read_link_word(group, BAD_WORD));
      check(pointer == BAD_WORD + 1, $sformatf(
            "group %0d sublist word %0d points at %0d before the fault, expected %0d",
            group,
            BAD_WORD,
            pointer,
            BAD_WORD + 1
            ));
      flip_link_word(group, BAD_WORD, POINTER_BITS);
    end
    note_broken_words(NUM_GROUPS);
    info($sformatf("%0d records, sublists broken at word %0d", RECORDS, BAD_WORD));

    // Send the gated trigger, then a BCR with the calibration trigger on its strobe
    fine_program(open_cfg);
    send_at(base, LATENCY - CAL_DELAY + 1, FC_CAL);
    send_at(base, LATENCY, FC_TRIG, GATED_TAG);
    send_at(base, LATENCY + 1, FC_BCR);
    info($sformatf(
         "TRIG with %s, then the calibration trigger on a BCR activating %s",
         fine_cfg_text(gated_cfg),
         fine_cfg_text(open_cfg)
         ));
    wait_events(100);
    repeat (COUNTER_LAG + 4) @(negedge clk);
    read_counter(REG_GATED_HITS, gated);
    read_counter(REG_LEAKED, leaked);
    read_counter(REG_TRUNCATED, truncated);
    read_counter(REG_UNCORRECTABLE, uncorrectable);
    info($sformatf(
         "GATED_HITS %0d, TRUNCATED %0d, LEAKED %0d, UNCORRECTABLE %0d",
         gated,
         truncated,
         leaked,
         uncorrectable
         ));

    // Check the counts of the broken words
    // Each list is cut once, so its leaked entries count once. Each broken
    // word is read by the walk that cuts it and at most once more by the
    // other walk, which may have started the list before the cut.
    check(leaked == RECORDS - READABLE, $sformatf(
          "LEAKED reads %0d, expected %0d behind the broken words", leaked, RECORDS - READABLE));
    check(uncorrectable >= NUM_GROUPS && uncorrectable <= 2 * NUM_GROUPS, $sformatf(
          "UNCORRECTABLE reads %0d, expected %0d to %0d for %0d broken words and two walks",
          uncorrectable,
          NUM_GROUPS,
          2 * NUM_GROUPS,
          NUM_GROUPS
          ));

    check(scoreboard_h.event_log.size() == fine_script_from + 2, $sformatf(
          "%0d events after two triggers", scoreboard_h.event_log.size() - fine_script_from));
    if (scoreboard_h.event_log.size() >= fine_script_from + 2) begin
      gated_event = scoreboard_h.event_log[fine_script_from];
      open_event  = scoreboard_h.event_log[fine_script_from+1];
      check(gated_event.tag == GATED_TAG && open_event.tag == CAL_EVENT_TAG, $sformatf(
            "events of tags %0d and %0d, expected %0d and then %0d",
            gated_event.tag,
            open_event.tag,
            GATED_TAG,
            CAL_EVENT_TAG
            ));
      check(!gated_event.skipped && gated_event.truncated && gated_event.send && gated_event.gate,
            $sformatf(
            "gated event skipped %0d truncated %0d SEND %0d GATE %0d, expected served, truncated, SEND 1 GATE 1",
            gated_event.skipped,
            gated_event.truncated,
            gated_event.send,
            gated_event.gate
            ));
      check(!open_event.skipped && open_event.truncated && open_event.send && !open_event.gate,
            $sformatf(
            "calibration event skipped %0d truncated %0d SEND %0d GATE %0d, expected served, truncated, SEND 1 GATE 0",
            open_event.skipped,
            open_event.truncated,
            open_event.send,
            open_event.gate
            ));
      check(open_event.hit_count == READABLE, $sformatf(
            "calibration event sends %0d hits, the readable part holds %0d",
            open_event.hit_count,
            READABLE
            ));

      // Take the readable part from the event without a gate
      kept_expected  = 0;
      gated_expected = 0;
      foreach (open_event.hits[h]) begin
        key   = open_event.hits[h];
        text  = key_text(key);
        found = -1;
        foreach (fine_records[i]) begin
          if (fine_records[i].rec.addr == fine_key_addr(key)) found = i;
        end
        check(found >= 0 && !readable.exists(found), $sformatf(
              "calibration event sends a hit never offered or twice: %s", text));
        if (found < 0 || readable.exists(found)) continue;
        rec = fine_records[found].rec;
        readable[found] = 1;
        check(fine_key_offset(key) == 0 && fine_key_fine(key) == rec.fine &&
                  fine_key_pixels(key) == {rec.hitmap, hit_tot(rec)}, $sformatf(
              "calibration event sends %s, expected offset 0, fine time %0d, map %02h",
              text,
              rec.fine,
              rec.hitmap
              ));
        if (fine_kept(gated_cfg, 256 + int'(rec.fine))) begin
          kept[found] = 1;
          kept_expected++;
        end else begin
          gated_expected++;
        end
      end
      info($sformatf(
           "readable part: %0d hits, %0d inside the gate of the first event", readable.num(),
           kept_expected));
      check(kept_expected > 0 && gated_expected > 0, $sformatf(
            "readable part has %0d hits inside the gate and %0d outside, both sides needed",
            kept_expected,
            gated_expected
            ));

      // Match the gated event with the readable hits inside its gate
      check(gated_event.hit_count == kept_expected, $sformatf(
            "gated event sends %0d hits, %0d of the readable part lie inside its gate",
            gated_event.hit_count,
            kept_expected
            ));
      foreach (gated_event.hits[h]) begin
        key   = gated_event.hits[h];
        text  = key_text(key);
        found = -1;
        foreach (fine_records[i]) begin
          if (fine_records[i].rec.addr == fine_key_addr(key)) found = i;
        end
        check(found >= 0 && kept.exists(found), $sformatf(
              "gated event sends a hit outside its gate, outside the readable part or twice: %s",
              text));
        if (found < 0 || !kept.exists(found)) continue;
        kept.delete(found);
        rec = fine_records[found].rec;
        check(fine_key_offset(key) == 1 && fine_key_fine(key) == rec.fine &&
                  fine_key_pixels(key) == {rec.hitmap, hit_tot(rec)}, $sformatf(
              "gated event sends %s, expected offset 1, fine time %0d, map %02h",
              text,
              rec.fine,
              rec.hitmap
              ));
      end
      check(kept.num() == 0, $sformatf(
            "gated event misses %0d readable hits inside its gate", kept.num()));
      check(gated == longint'(gated_expected), $sformatf(
            "GATED_HITS reads %0d, the readable part holds %0d hits outside the gate",
            gated,
            gated_expected
            ));
    end
    check(truncated == 2, $sformatf("TRUNCATED reads %0d, expected 2", truncated));
    run_crossings(10);
    drain_events();

    // Check that no free list was cut
    // The readable part of every list goes back to the free list with the
    // broken word as its tail link, which the prefetch must never read.
    apb_read(REG_STATUS, status);
    check(status[1] == 1'b0,
          "STATUS.FLIST_ERR set after the readable lists went back to the free lists");
    fine_check_flags();
    check_counters();
  endtask

  `include "tb_fine_dense.svh"
