// Directed test of records with an empty hitmap

  localparam int HITMAP_LATENCY = 16;
  localparam int HITMAP_WINDOW = 1;
  localparam int HITMAP_EVENT_WAIT = 64;
  localparam int HITMAP_TAKE_CYCLES = 40;

  // Record that a round offers on a port
  typedef struct {
    int port;
    logic [PIXELS-1:0] hitmap;
  } hitmap_offer_t;

  // Offer records of one crossing under a TRIG on every strobe and check their event
  // Every other event of the round must carry no hit, because the matrix
  // offers nothing else.
  task automatic hitmap_round(string what, fine_cfg_t cfg, hitmap_offer_t offers[$]);
    /* verilator no_inline_task */
    rec_t placed[$];
    hit_key_t expected[$];
    bit matched[$];
    rec_t rec;
    logic [BCID_W-1:0] stamp;
    longint crossing;
    longint unsigned late_before;
    longint unsigned mark;
    tb_lane_event seen;
    int first_event;
    int found;
    int waited;
    int empty;
    int bits;
    int blocks_expected;
    int blocks_seen;
    int stored;
    int hit_events;
    bit waiting;

    // Let every earlier event out and activate the settings
    u_fast_cmd.period = 0;
    wait_events(400);
    if (cfg != fine_active) fine_activate(cfg, mark);
    first_event = scoreboard_h.event_log.size();

    // Start a TRIG on every strobe
    u_fast_cmd.period = 1;
    u_fast_cmd.wait_strobes(2);

    // Offer the records of the crossing just started
    @(negedge clk);
    crossing = scoreboard_h.model.seq;
    stamp = u_fast_cmd.chip_bcid;
    late_before = scoreboard_h.model.late_total;
    empty = 0;
    bits = 0;
    foreach (offers[i]) begin
      rec.fine = FINE_W'(urange(0, FINE_MAX));
      rec.addr = ADDR_W'(offers[i].port * REGIONS_PER_PORT + int'(urange(0, REGIONS_PER_PORT - 1)));
      rec.hitmap = offers[i].hitmap;
      rec.tot = draw_word();
      rec.stamp = stamp;
      u_matrix.directed[offers[i].port].push_back(rec);
      placed.push_back(rec);
      expected.push_back(make_key(0, rec, cfg.send));
      matched.push_back(0);
      bits += fine_code_bits(rec.hitmap, cfg.send);
      if (rec.hitmap == 0) empty++;
    end
    blocks_expected = (bits + FINE_BLOCK_BITS - 1) / FINE_BLOCK_BITS;
    info($sformatf(
         "%s: %0d records (%0d with an empty hitmap) at BCID %0d, %0d code bits, SEND %0d",
         what,
         placed.size(),
         empty,
         stamp,
         bits,
         cfg.send
         ));

    // Wait for the ports to take them
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      waiting = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (u_matrix.directed[p].size() > 0) waiting = 1;
      end
    end while (waiting && waited < HITMAP_TAKE_CYCLES);
    @(negedge clk);
    check(!waiting, $sformatf("%s: records not taken within %0d cycles", what, HITMAP_TAKE_CYCLES));
    check(scoreboard_h.model.late_total == late_before, $sformatf(
          "%s: the model judged %0d records late", what, scoreboard_h.model.late_total - late_before
          ));
    stored = 0;
    if (scoreboard_h.model.store.exists(crossing)) begin
      stored = scoreboard_h.model.store[crossing].size();
    end
    check(stored == placed.size(), $sformatf(
          "%s: the model stores %0d of the %0d records with their crossing",
          what,
          stored,
          placed.size()
          ));

    // Keep strobing until the event of the crossing has arrived
    found  = -1;
    waited = 0;
    while (found < 0 && waited < HITMAP_LATENCY + HITMAP_EVENT_WAIT) begin
      u_fast_cmd.wait_strobes(1);
      waited++;
      for (int i = first_event; i < scoreboard_h.event_log.size(); i++) begin
        seen = scoreboard_h.event_log[i];
        if (!seen.skipped && seen.bcid == stamp) found = i;
      end
    end
    u_fast_cmd.period = 0;
    wait_events(400);
    check(found >= 0, $sformatf(
          "%s: no served event of BCID %0d within %0d crossings", what, stamp, waited));
    if (found < 0) return;

    // Compare the event with the records offered
    seen = scoreboard_h.event_log[found];
    check(!seen.truncated && seen.send == cfg.send, $sformatf(
          "%s: event truncated %0d SEND %0d", what, seen.truncated, seen.send));
    check(seen.hit_count == placed.size(), $sformatf(
          "%s: trailer counts %0d hits, expected %0d", what, seen.hit_count, placed.size()));
    foreach (seen.hits[h]) begin
      waiting = 1;
      foreach (expected[i]) begin
        if (waiting && !matched[i] && expected[i] == seen.hits[h]) begin
          matched[i] = 1;
          waiting = 0;
        end
      end
      check(!waiting, $sformatf(
            "%s: event sends a hit never offered: %s", what, key_text(seen.hits[h])));
    end
    foreach (expected[i]) begin
      check(matched[i], $sformatf("%s: event misses the hit %s", what, key_text(expected[i])));
    end
    blocks_seen = found < fine_event_blocks.size() ? fine_event_blocks[found] : -1;
    check(blocks_seen == blocks_expected, $sformatf(
          "%s: event in %0d data blocks, expected %0d for %0d code bits",
          what,
          blocks_seen,
          blocks_expected,
          bits
          ));

    // Check that no other event of the round carries a hit
    hit_events = 0;
    for (int i = first_event; i < scoreboard_h.event_log.size(); i++) begin
      if (i != found && scoreboard_h.event_log[i].hit_count > 0) hit_events++;
    end
    check(hit_events == 0, $sformatf("%s: %0d other events carry hits", what, hit_events));
    info($sformatf(
         "%s: event %0d of the round carries %0d hits in %0d data blocks, %0d events in the round",
         what,
         found - first_event,
         seen.hit_count,
         blocks_seen,
         scoreboard_h.event_log.size() - first_event
         ));
  endtask

  // Offers of a round, one record per listed port
  function automatic void hitmap_add(ref hitmap_offer_t offers[$], input int port,
                                     input logic [PIXELS-1:0] hitmap);
    offers.push_back('{port, hitmap});
  endfunction

  // Records with an empty hitmap alone and beside ordinary ones
  task automatic test_hit_empty_hitmap();
    /* verilator no_inline_task */
    hitmap_offer_t offers[$];
    fine_cfg_t send_cfg;
    send_cfg = fine_cfg(1, 0, 0, GATE_LENGTH_RESET);
    fine_start(HITMAP_LATENCY, HITMAP_WINDOW);

    // One record alone, 17 and 25 code bits
    hitmap_add(offers, 0, 8'h00);
    hitmap_round("one empty record, SEND clear", FINE_OFF, offers);
    hitmap_round("one empty record, SEND set", send_cfg, offers);

    // An empty record and one of 47 or 39 bits, which end exactly at a block boundary
    offers.delete();
    hitmap_add(offers, 0, 8'h00);
    hitmap_add(offers, 1, 8'h05);
    hitmap_round("empty record and hitmap 05 in 64 bits, SEND set", send_cfg, offers);
    offers.delete();
    hitmap_add(offers, 0, 8'h00);
    hitmap_add(offers, 1, 8'h1F);
    hitmap_round("empty record and hitmap 1F in 64 bits, SEND clear", FINE_OFF, offers);

    // Four empty records across a block boundary
    offers.delete();
    for (int p = 0; p < 4; p++) hitmap_add(offers, 2 * p + 1, 8'h00);
    hitmap_round("four empty records, SEND clear", FINE_OFF, offers);

    // Empty and ordinary records on every port
    offers.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      hitmap_add(offers, p, p % 2 == 0 ? 8'h00 : PIXELS'(urange(1, 255)));
      hitmap_add(offers, p, p % 2 == 0 ? PIXELS'(urange(1, 255)) : 8'h00);
    end
    hitmap_round("empty and ordinary records on every port, SEND clear", FINE_OFF, offers);
    hitmap_round("empty and ordinary records on every port, SEND set", send_cfg, offers);

    drain_events();
    fine_check_flags();
    check_counters();
  endtask
