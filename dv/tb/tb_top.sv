// Top-level testbench of tgr_top

`include "tb_paths.svh"

// Keep tasks out of line with no_inline_task to stop the initial block from
// growing into one C++ function that a single compiler process must build.
// The IMPURE warning on their use of testbench signals is waived.
/* verilator lint_off IMPURE */

module tb_top;

  import tgr_pkg::*;
  import tb_pkg::*;
  import tb_model_pkg::*;
  import tb_scoreboard_pkg::*;

  // Clock and resets
  logic clk = 0;
  logic rst_n = 0;
  logic presetn = 0;

  always #1 clk = ~clk;

  // Design ports
  logic [NUM_PORTS-1:0] cg_valid;
  logic [NUM_PORTS-1:0] cg_ready;
  rec_t cg_record[NUM_PORTS];
  logic fc_strobe;
  logic [2:0] fc_cmd;
  logic [TAG_W-1:0] fc_tag;
  logic [BCID_W-1:0] strobe_bcid;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic lane_valid;
  logic [65:0] lane_block;
  logic lane_ready;
  logic lane_raw_request = 1'b0;
  logic lane_raw;

  // Spare link words for an unset fault path
  logic [LINK_W-1:0] link_word_placeholder[NUM_GROUPS][4];

  tgr_top u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_presetn   (presetn),
      .i_cg_valid  (cg_valid),
      .o_cg_ready  (cg_ready),
      .i_cg_record (cg_record),
      .i_fc_strobe (fc_strobe),
      .i_fc_cmd    (fc_cmd),
      .i_fc_tag    (fc_tag),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_pprot     (pprot),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_lane_valid(lane_valid),
      .o_lane_block(lane_block),
      .i_lane_ready(lane_ready),
      .i_lane_raw  (lane_raw_request),
      .o_lane_raw  (lane_raw)
  );

  tb_matrix u_matrix (
      .i_clk        (clk),
      .i_strobe     (fc_strobe),
      .i_cmd        (fc_cmd),
      .i_strobe_bcid(strobe_bcid),
      .i_ready      (cg_ready),
      .o_valid      (cg_valid),
      .o_record     (cg_record)
  );

  tb_fast_cmd u_fast_cmd (
      .i_clk        (clk),
      .o_strobe     (fc_strobe),
      .o_cmd        (fc_cmd),
      .o_tag        (fc_tag),
      .o_strobe_bcid(strobe_bcid)
  );

  tb_apb_bfm u_apb (
      .i_clk    (clk),
      .i_presetn(presetn),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_pready (pready),
      .i_prdata (prdata),
      .i_pslverr(pslverr)
  );

  tb_lane_rx u_lane (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_lane_valid(lane_valid),
      .i_lane_block(lane_block),
      .i_lane_raw  (lane_raw),
      .o_lane_ready(lane_ready)
  );

  tb_monitor u_monitor (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_presetn  (presetn),
      .i_cg_valid (cg_valid),
      .o_cg_ready (cg_ready),
      .i_cg_record(cg_record),
      .i_fc_strobe(fc_strobe),
      .i_fc_cmd   (fc_cmd),
      .i_fc_tag   (fc_tag),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .i_pstrb    (pstrb),
      .o_pready   (pready),
      .o_prdata   (prdata),
      .o_pslverr  (pslverr)
  );

  tb_checks u_checks (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_presetn   (presetn),
      .i_cg_valid  (cg_valid),
      .o_cg_ready  (cg_ready),
      .i_cg_record (cg_record),
      .i_fc_strobe (fc_strobe),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_paddr     (paddr),
      .i_pwrite    (pwrite),
      .o_pready    (pready),
      .o_lane_valid(lane_valid),
      .o_lane_block(lane_block),
      .i_lane_ready(lane_ready)
  );

  // Port dumps, written only with +port_dump
  tb_lane_dump u_lane_dump (
      .i_clk       (clk),
      .i_lane_valid(lane_valid),
      .i_lane_block(lane_block),
      .i_lane_ready(lane_ready),
      .i_lane_raw  (lane_raw)
  );

  tb_cg_dump u_cg_dump (
      .i_clk      (clk),
      .i_cg_valid (cg_valid),
      .i_cg_ready (cg_ready),
      .i_cg_record(cg_record),
      .i_fc_strobe(fc_strobe),
      .i_fc_cmd   (fc_cmd),
      .i_fc_tag   (fc_tag)
  );

  // Count cycles between falling edges so every sampling process sees one value
  always @(negedge clk) cycle++;

  // Give the model the lane mode that decides which frames survive a register-file reset
  always @(negedge clk) begin
    if (scoreboard_h != null) begin
      scoreboard_h.model.lane_raw = lane_raw;
      scoreboard_h.model.lane_frames = lane_raw ? LANE_FRAMES_RAW : LANE_FRAMES_PACED;
      scoreboard_h.model.lane_watched = 1;
    end
  end

  // Watchdog on event progress while the lane is free
  int idle_cycles = 0;
  longint unsigned last_event_blocks = 0;
  longint unsigned cycle_limit = 64'd50_000_000;

  always @(posedge clk) begin
    if (!rst_n || !lane_ready || scoreboard_h == null || !scoreboard_h.model.events_due() ||
        u_lane.event_blocks != last_event_blocks) begin
      idle_cycles = 0;
    end else begin
      idle_cycles++;
    end
    last_event_blocks = u_lane.event_blocks;
    if (idle_cycles > WATCHDOG_CYCLES) begin
      check(0, $sformatf(
            "watchdog: no event data for %0d cycles with events due and the lane free", idle_cycles
            ));
      end_test();
    end
    if (cycle > cycle_limit) begin
      check(0, $sformatf("cycle limit %0d reached", cycle_limit));
      end_test();
    end
  end

  // Slack on counters that move inside the design before the lane shows them
  int counter_slack = 0;

  // Upsets injected into configuration copies
  int scrubs_expected = 0;

  // Cover counts seen by the test tasks
  longint unsigned groups_out_of_entries = 0;
  longint unsigned free_list_errors = 0;
  longint unsigned repairs_on_bcr = 0;
  longint unsigned clears_while_counting = 0;

  // Counters in address order
  localparam logic [11:0] COUNTER_REGS[11] = '{
      REG_LOST_HITS,
      REG_LATE_HITS,
      REG_TRIG_LOST,
      REG_SKIPPED,
      REG_EVENTS,
      REG_CORRECTED,
      REG_UNCORRECTABLE,
      REG_LEAKED,
      REG_TRUNCATED,
      REG_SCRUBBED,
      REG_GATED_HITS
  };

  localparam logic [11:0] READABLE_REGS[22] = '{
      REG_ID,
      REG_STATUS,
      REG_LATENCY,
      REG_WINDOW,
      REG_CAL_DELAY,
      REG_CAL_TAG,
      REG_LANE_CTRL,
      REG_MON_PERIOD,
      REG_FINE_CTRL,
      REG_GATE_START,
      REG_GATE_LENGTH,
      REG_LOST_HITS,
      REG_LATE_HITS,
      REG_TRIG_LOST,
      REG_SKIPPED,
      REG_EVENTS,
      REG_CORRECTED,
      REG_UNCORRECTABLE,
      REG_LEAKED,
      REG_TRUNCATED,
      REG_SCRUBBED,
      REG_GATED_HITS
  };

  // Late records taken up to each cycle
  // The specification gives no counter latency, so bounds assume up to
  // COUNTER_LAG cycles between taking a record and its count.
  localparam int COUNTER_LAG = 32;
  localparam int HISTORY = 1024;
  longint unsigned late_history[HISTORY];

  always @(negedge clk) begin
    if (scoreboard_h != null) late_history[cycle%HISTORY] = scoreboard_h.model.late_total;
  end

  function automatic longint late_at(longint at);
    if (at < 0) return 0;
    return longint'(late_history[at%HISTORY]);
  endfunction

  // Late records whose count may land after the model zeroed its tallies
  bit counters_zeroed = 0;

  always @(posedge clk) begin
    counters_zeroed = !presetn || (psel && penable && pready && pwrite && !pslverr &&
                                   paddr == REG_COUNTER_CLEAR && pwdata == 32'd1);
  end

  always @(negedge clk) begin
    if (counters_zeroed && scoreboard_h != null) begin
      scoreboard_h.model.late_slack = scoreboard_h.model.late_total -
          late_at(longint'(cycle) - COUNTER_LAG - 4);
      scoreboard_h.note_zeroing(cycle > COUNTER_LAG + 4 ? cycle - COUNTER_LAG - 4 : 0);
    end
  end

  // Count clears taken while late records arrive
  always @(posedge clk) begin
    if (presetn && psel && penable && pready && pwrite && !pslverr &&
        paddr == REG_COUNTER_CLEAR && pwdata == 32'd1 && scoreboard_h != null) begin
      if (longint'(scoreboard_h.model.late_total) > late_at(longint'(cycle) - 8)) begin
        clears_while_counting++;
      end
    end
  end
  bit counters_checked = 0;

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    /* verilator no_inline_task */
    bit error;
    u_apb.write(addr, data, error);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    /* verilator no_inline_task */
    bit error;
    u_apb.read(addr, data, error);
  endtask

  // Program the fine-time settings, which the next BCR activates
  task automatic program_fine(fine_cfg_t settings);
    /* verilator no_inline_task */
    apb_write(REG_FINE_CTRL, {30'd0, settings.gate, settings.send});
    apb_write(REG_GATE_START, 32'(settings.start));
    apb_write(REG_GATE_LENGTH, 32'(settings.length));
  endtask

  // Reset both domains, program the window and the fine time, and synchronize
  task automatic start_up(int latency, int window);
    /* verilator no_inline_task */
    u_matrix.enable = 0;
    rst_n = 0;
    presetn = 0;
    repeat (8) @(negedge clk);
    rst_n   = 1;
    presetn = 1;
    repeat (2) @(negedge clk);
    if (latency != LAT_RESET) apb_write(REG_LATENCY, latency);
    if (window != WIN_RESET) apb_write(REG_WINDOW, window);
    if (fine_settings != FINE_RESET) program_fine(fine_settings);
    u_fast_cmd.send(FC_ECR);
    u_fast_cmd.send(FC_BCR);
    u_matrix.enable = 1;
    info($sformatf("synchronized with LATENCY %0d WINDOW %0d", latency, window));
    if (fine_settings != FINE_RESET) info($sformatf("fine time: %s", fine_text(fine_settings)));
  endtask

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
           scoreboard_h.model.tally.records_taken,
           scoreboard_h.model.tally.events
           ));
    end
  endtask

  // Triggers whose event must still come
  function automatic int outstanding();
    int count;
    count = 0;
    foreach (scoreboard_h.model.pending[i]) begin
      if (!(scoreboard_h.model.pending[i].may_lose && allow_capacity_skip)) count++;
    end
    return count;
  endfunction

  // Wait until the model holds no armed calibration trigger
  // Checking on the falling edge lets the model take the strobe sampled at
  // the rising edge. The trigger fires at most 511 strobes after its CAL,
  // well inside the watchdog, so a longer wait is a failure.
  task automatic wait_calibration();
    /* verilator no_inline_task */
    longint unsigned start_cycle;
    longint start_seq;
    @(negedge clk);
    if (!scoreboard_h.model.cal_armed) return;
    start_cycle = cycle;
    start_seq   = scoreboard_h.model.seq;
    info($sformatf(
         "calibration trigger armed, due in %0d crossings",
         scoreboard_h.model.cal_fire_seq - start_seq
         ));
    while (scoreboard_h.model.cal_armed && cycle - start_cycle <= WATCHDOG_CYCLES) @(negedge clk);
    check(!scoreboard_h.model.cal_armed, $sformatf(
          "watchdog: calibration trigger still armed %0d cycles into the drain", cycle - start_cycle
          ));
    if (scoreboard_h.model.cal_armed) end_test();
    info(
        $sformatf(
        "calibration trigger fired %0d crossings into the drain", scoreboard_h.model.seq - start_seq
        ));
  endtask

  // Stop triggers and wait until every expected event has arrived
  task automatic drain_events();
    /* verilator no_inline_task */
    int waited;
    longint unsigned events_before;
    u_fast_cmd.random_triggers = 0;
    u_fast_cmd.period = 0;
    u_fast_cmd.burst_left = 0;
    u_lane.force_stall = 0;
    while (u_fast_cmd.directed.size() > 0) @(posedge clk);

    // Let an armed calibration trigger fire while the matrix still runs
    wait_calibration();
    u_matrix.enable = 0;
    waited = 0;
    while ((outstanding() > 0 || u_matrix.backlog() > 0 || scoreboard_h.model.readbacks_due() > 0)
           && waited < 3000) begin
      u_fast_cmd.wait_strobes(1);
      waited++;
    end

    // Wait out the skipped events of triggers that may have been lost
    // Such an event can still be queued behind others, and the counters count
    // it before the lane sends it, so wait until the lane falls quiet.
    while (scoreboard_h.model.pending.size() > 0 && waited < 6000) begin
      events_before = u_lane.events_seen;
      u_fast_cmd.wait_strobes(40);
      waited += 40;
      if (u_lane.events_seen == events_before) break;
    end

    // Let the counts of the last records and events land before any read
    repeat (COUNTER_LAG + 4) @(negedge clk);
    info($sformatf("drained after %0d crossings", waited));
  endtask

  // Pulse the core reset so that a strobe falls in the first cycle after it
  // With feed set, that strobe carries an ECR and a record waits on its port.
  task automatic core_reset_pulse(int crossings_low, bit feed = 0);
    /* verilator no_inline_task */
    rec_t rec;
    u_fast_cmd.wait_strobes(1);
    @(negedge clk);
    rst_n = 0;
    if (feed) begin
      rec.addr = ADDR_W'(urange(0, REGIONS - 1));
      rec.hitmap = PIXELS'(urange(1, 255));
      // Take the ToT and the stamp from one draw, as release 1.1 did
      {rec.tot, rec.stamp} = (PIXELS * TOT_W + BCID_W)'(draw_long_word());
      u_matrix.directed[int'(rec.addr)/REGIONS_PER_PORT].push_back(rec);
      repeat (CROSSING_CYCLES * crossings_low - 2) @(negedge clk);
      void'(u_fast_cmd.push(FC_ECR));
      @(negedge clk);
    end else begin
      repeat (CROSSING_CYCLES * crossings_low - 1) @(negedge clk);
    end
    rst_n = 1;
    @(posedge clk);
    check(fc_strobe, "no strobe in the first cycle after the core reset");
    if (feed) check(fc_cmd == FC_ECR, "first strobe after the core reset is not the ECR");
    check(cg_valid != 0, "no record offered in the first cycle after the core reset");
    check((cg_valid & ~cg_ready) == 0, $sformatf(
          "records offered in the first cycle after the core reset not taken (%b %b)",
          cg_valid,
          cg_ready
          ));
  endtask

  // Check one counter against a range
  function automatic void check_range(string name, logic [31:0] value, longint low, longint high);
    longint reading;
    reading = longint'(value);
    check(reading >= low && reading <= high, $sformatf(
          "%s reads %0d, expected %0d to %0d", name, value, low, high));
  endfunction

  // Read every counter and compare with the model
  task automatic check_counters();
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
    logic [31:0] status;
    longint slack;
    longint tail_lost;
    longint uncorrectable_low;
    longint words_low;
    longint words_high;
    longint gated_low;
    longint gated_high;
    tally_t tally;
    apb_read(REG_LOST_HITS, lost_hits);
    apb_read(REG_LATE_HITS, late_hits);
    apb_read(REG_TRIG_LOST, trig_lost);
    apb_read(REG_SKIPPED, skipped);
    apb_read(REG_EVENTS, events);
    apb_read(REG_CORRECTED, corrected);
    apb_read(REG_UNCORRECTABLE, uncorrectable);
    apb_read(REG_LEAKED, leaked);
    apb_read(REG_TRUNCATED, truncated);
    apb_read(REG_SCRUBBED, scrubbed);
    apb_read(REG_GATED_HITS, gated_hits);
    apb_read(REG_STATUS, status);
    tally = scoreboard_h.model.tally;

    // Triggers lost after the last event show no gap in any header
    tail_lost = 0;
    foreach (scoreboard_h.model.pending[i]) begin
      if (scoreboard_h.model.pending[i].may_lose) tail_lost++;
    end
    info($sformatf(
         "counters: LOST_HITS %0d LATE_HITS %0d TRIG_LOST %0d SKIPPED %0d EVENTS %0d",
         lost_hits,
         late_hits,
         trig_lost,
         skipped,
         events
         ));
    info($sformatf(
         "counters: CORRECTED %0d UNCORRECTABLE %0d LEAKED %0d TRUNCATED %0d SCRUBBED %0d",
         corrected,
         uncorrectable,
         leaked,
         truncated,
         scrubbed
         ));
    gated_low  = scoreboard_h.gated_low();
    gated_high = scoreboard_h.gated_high();
    info($sformatf(
         "GATED_HITS %0d, model %0d (%0d may be uncounted, %0d more may be counted)",
         gated_hits,
         tally.gated_hits,
         tally.gated_short,
         gated_high - longint'(tally.gated_hits)
         ));
    info($sformatf(
         "model: records %0d late %0d missing %0d events %0d skipped %0d lost %0d",
         tally.records_taken,
         tally.late_hits,
         tally.missing,
         tally.events,
         tally.skipped,
         tally.trig_lost
         ));
    slack = longint'(scoreboard_h.model.late_slack);
    check_range("LATE_HITS", late_hits, tally.late_hits - counter_slack * 64,
                tally.late_hits + slack);
    if (allow_entry_loss || tally.double_flips > 0) begin
      check(longint'(lost_hits) + slack >= longint'(late_hits), "LOST_HITS below LATE_HITS");
      check(tally.missing <= longint'(lost_hits) - longint'(late_hits) + slack, $sformatf(
            "%0d records missing from events, only %0d counted as lost for entries",
            tally.missing,
            lost_hits - late_hits
            ));
    end else begin
      check(
          longint'(lost_hits) - longint'(late_hits) <= slack &&
                longint'(late_hits) - longint'(lost_hits) <= slack,
          $sformatf(
          "LOST_HITS %0d differs from LATE_HITS %0d by more than %0d", lost_hits, late_hits, slack
          ));
    end
    check_range("EVENTS", events, longint'(tally.events) - counter_slack,
                tally.events + tally.dropped_events + model_h.events_slack);
    check_range("SKIPPED", skipped, longint'(tally.skipped) - counter_slack,
                tally.skipped + tally.dropped_skips + model_h.skipped_slack);
    check_range("TRIG_LOST", trig_lost, longint'(tally.trig_lost) - counter_slack,
                tally.trig_lost + tail_lost + tally.dropped_skips + model_h.lost_slack);
    check_range("TRUNCATED", truncated, longint'(tally.truncated) - counter_slack,
                tally.truncated + tally.dropped_events + model_h.truncated_slack);
    if (!allow_corrected && tally.single_flips == 0) begin
      check(corrected == 0, "CORRECTED not zero without injected errors");
    end else begin
      check(
          longint'(corrected) >= longint'(tally.corrected_events) - counter_slack, $sformatf(
          "CORRECTED %0d below the %0d events flagged corrected", corrected, tally.corrected_events
          ));
    end
    if (!allow_truncation && tally.double_flips == 0) begin
      check(uncorrectable == 0, "UNCORRECTABLE not zero without injected errors");
      check(leaked == 0, "LEAKED not zero without injected errors");
      check(status[1] == 0, "STATUS.FLIST_ERR set without injected errors");
    end else begin
      uncorrectable_low = model_h.uncorrectable_low();
      if (model_h.words_noted) begin
        model_h.uncorrectable_range(64'(COUNTER_LAG + 4), words_low, words_high);
        info($sformatf(
             "UNCORRECTABLE %0d, %0d to %0d for the noted words, at least %0d for the truncated events",
             uncorrectable,
             words_low,
             words_high,
             uncorrectable_low
             ));
        if (words_low > uncorrectable_low) uncorrectable_low = words_low;
        check_range("UNCORRECTABLE", uncorrectable, uncorrectable_low, words_high);
      end else begin
        info($sformatf(
             "UNCORRECTABLE %0d, at least %0d for the truncated events with windows apart",
             uncorrectable,
             uncorrectable_low
             ));
        check(longint'(uncorrectable) >= uncorrectable_low, $sformatf(
              "UNCORRECTABLE %0d below the %0d truncated events whose windows share no crossing",
              uncorrectable,
              uncorrectable_low
              ));
      end
    end
    check(scrubbed == scrubs_expected, $sformatf(
          "SCRUBBED reads %0d, expected %0d", scrubbed, scrubs_expected));
    check_range("GATED_HITS", gated_hits, gated_low, gated_high);
    counters_checked = 1;
  endtask

  // Print the summary and stop
  task automatic end_test();
    /* verilator no_inline_task */
    scoreboard_h.finish();
    info($sformatf(
         "matrix: %0d records generated, %0d taken, %0d waiting",
         u_matrix.generated,
         u_matrix.taken,
         u_matrix.backlog()
         ));
    info($sformatf(
         "lane: %0d blocks, %0d event, %0d idle, %0d service, %0d PRBS",
         u_lane.blocks,
         u_lane.event_blocks,
         u_lane.idle_blocks,
         u_lane.service_blocks,
         u_lane.prbs_blocks
         ));
    info($sformatf(
         "events: %0d received, %0d served, %0d hits, worst header latency %0d cycles",
         u_lane.events_seen,
         scoreboard_h.served_events,
         scoreboard_h.hits_received,
         scoreboard_h.header_latency_worst
         ));
    info($sformatf(
         "cover: stored at close %0d, late after close %0d, late unsynced %0d, late unresolved %0d",
         model_h.points.stored_at_close,
         model_h.points.late_after_close,
         model_h.points.late_unsynced,
         model_h.points.late_unresolved
         ));
    info($sformatf(
         "cover: older epoch %0d, skip unsynced %0d, skip closed %0d, capacity skip %0d, lost %0d",
         model_h.points.older_epoch,
         model_h.points.skip_unsynced,
         model_h.points.skip_closed,
         model_h.points.capacity_skip,
         model_h.points.lost
         ));
    info($sformatf(
         "cover: old-schedule closes %0d, calibration with TRIG %0d, readback frames %0d",
         model_h.points.old_schedule,
         model_h.points.cal_with_trig,
         scoreboard_h.readback_frames
         ));
    info($sformatf(
         "cover: CAL ignored %0d, monitor frames %0d, corrected events %0d, truncated events %0d",
         model_h.points.cal_ignored,
         scoreboard_h.monitor_frames,
         scoreboard_h.corrected_events,
         scoreboard_h.truncated_events
         ));
    info($sformatf(
         "cover: close BCR pairs %0d, ECR next to TRIG %0d, CAL on firing strobe %0d, ECR on firing strobe %0d",
         model_h.points.close_bcr_pairs,
         model_h.points.ecr_next_to_trig,
         model_h.points.cal_on_fire,
         model_h.points.ecr_on_fire
         ));
    info($sformatf(
         "cover: readbacks refused %0d, all registers read back %0d, clears while counting %0d, free-list errors %0d",
         model_h.points.readbacks_refused,
         scoreboard_h.all_read_back,
         clears_while_counting,
         free_list_errors
         ));
    info($sformatf(
         "cover: frames dropped at a register-file reset %0d, frames kept at a register-file reset %0d, old frames after a register-file reset %0d, two raw frames after a register-file reset %0d",
         model_h.points.frames_cut_at_reset,
         model_h.points.frames_kept_at_reset,
         model_h.points.frames_after_reset,
         model_h.points.raw_pairs_after_reset
         ));
    info($sformatf(
         "cover: groups out of entries %0d, repairs on BCR %0d, PRBS exits %0d, first blocks after reset %0d",
         groups_out_of_entries,
         repairs_on_bcr,
         u_lane.prbs_exits,
         u_lane.first_blocks
         ));
    info($sformatf(
         "cover: events with the fine time %0d, gated events %0d, skipped events with flags %0d, gated hits %0d, events with every hit gated %0d",
         model_h.points.fine_events,
         model_h.points.gate_events,
         model_h.points.skipped_with_flags,
         model_h.points.gated_seen,
         model_h.points.all_gated_events
         ));
    info($sformatf(
         "cover: hits at fine time 0 or %0d sent %0d, hits on a gate edge %0d, gates past the window %0d, settings changed with triggers in flight %0d",
         FINE_MAX,
         model_h.points.fine_edge_hits,
         model_h.points.gate_edge_hits,
         model_h.points.gate_past_window,
         model_h.points.fine_changes_in_flight
         ));
    $display("%s: %0d passed, %0d failed", test_name, checks_passed, checks_failed);
    if (checks_failed > 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  // Check register access rules
  task automatic register_checks();
    /* verilator no_inline_task */
    logic [31:0] value;
    bit error;
    logic [11:0] config_regs[9] = '{
        REG_LATENCY,
        REG_WINDOW,
        REG_CAL_DELAY,
        REG_CAL_TAG,
        REG_LANE_CTRL,
        REG_MON_PERIOD,
        REG_FINE_CTRL,
        REG_GATE_START,
        REG_GATE_LENGTH
    };
    info("register checks");

    // Read the reset values
    apb_read(REG_ID, value);
    check(value == ID_VALUE, $sformatf("ID reads 0x%08h", value));
    foreach (config_regs[i]) apb_read(config_regs[i], value);
    read_expect(REG_FINE_CTRL, 0, 0);
    read_expect(REG_GATE_START, 0, 0);
    read_expect(REG_GATE_LENGTH, 0, GATE_LENGTH_RESET);
    read_expect(REG_GATED_HITS, 0, 0);
    apb_read(REG_READBACK, value);
    apb_read(REG_COUNTER_CLEAR, value);
    apb_read(12'h100, value);
    apb_read(12'h034, value);
    apb_read(12'h038, value);
    apb_read(12'h06C, value);

    // Refuse bad writes
    apb_write(REG_LATENCY, LAT_MIN - 1);
    apb_write(REG_LATENCY, LAT_MAX + 1);
    apb_write(REG_WINDOW, 0);
    apb_write(REG_WINDOW, WIN_MAX + 1);
    apb_write(REG_CAL_DELAY, 0);
    apb_write(REG_CAL_DELAY, 512);
    apb_write(REG_CAL_TAG, 32);
    apb_write(REG_LANE_CTRL, 4);
    apb_write(REG_MON_PERIOD, 31);
    apb_write(REG_MON_PERIOD, 65536);
    apb_write(REG_COUNTER_CLEAR, 2);
    apb_write(REG_ID, 0);
    apb_write(REG_STATUS, 1);
    apb_write(REG_EVENTS, 1);
    apb_write(12'h100, 1);
    apb_write(REG_READBACK, 12'h100);
    apb_write(REG_READBACK, REG_READBACK);
    u_apb.write_strobe(REG_LATENCY, 100, 4'b0111, error);
    u_apb.write_strobe(REG_WINDOW, 2, 4'b0001, error);

    // Refuse bad fine-time writes
    apb_write(REG_FINE_CTRL, 4);
    apb_write(REG_FINE_CTRL, 32'h8000_0003);
    apb_write(REG_GATE_START, GATE_START_MAX + 1);
    apb_write(REG_GATE_START, 32'hFFFF_FFFF);
    apb_write(REG_GATE_LENGTH, 0);
    apb_write(REG_GATE_LENGTH, GATE_LENGTH_MAX + 1);
    apb_write(REG_GATE_LENGTH, 32'h0001_0200);
    apb_write(REG_GATED_HITS, 0);
    apb_write(12'h034, 1);
    u_apb.write_strobe(REG_FINE_CTRL, 3, 4'b1110, error);
    u_apb.write_strobe(REG_GATE_START, 5, 4'b0001, error);
    u_apb.write_strobe(REG_GATE_LENGTH, 5, 4'b0000, error);
    apb_write(REG_READBACK, 12'h034);
    foreach (config_regs[i]) apb_read(config_regs[i], value);

    // Accept good writes and read them back
    apb_write(REG_CAL_DELAY, 511);
    apb_write(REG_CAL_TAG, 31);
    apb_write(REG_MON_PERIOD, 32);
    apb_write(REG_MON_PERIOD, 65535);
    foreach (config_regs[i]) apb_read(config_regs[i], value);
    apb_write(REG_READBACK, REG_ID);
    apb_write(REG_READBACK, REG_CAL_DELAY);
    apb_write(REG_READBACK, REG_MON_PERIOD);
    apb_write(REG_CAL_DELAY, 100);
    apb_write(REG_CAL_TAG, 0);
    apb_write(REG_MON_PERIOD, 1024);

    // Accept the ends of the fine-time ranges, read them back, then restore
    apb_write(REG_FINE_CTRL, 3);
    apb_write(REG_GATE_START, GATE_START_MAX);
    apb_write(REG_GATE_LENGTH, GATE_LENGTH_MIN);
    foreach (config_regs[i]) apb_read(config_regs[i], value);
    apb_write(REG_READBACK, REG_FINE_CTRL);
    apb_write(REG_READBACK, REG_GATE_START);
    apb_write(REG_READBACK, REG_GATE_LENGTH);
    apb_write(REG_READBACK, REG_GATED_HITS);
    apb_write(REG_FINE_CTRL, 2);
    apb_write(REG_GATE_START, 0);
    apb_write(REG_GATE_LENGTH, GATE_LENGTH_MAX);
    foreach (config_regs[i]) apb_read(config_regs[i], value);
    program_fine(FINE_RESET);
    read_expect(REG_FINE_CTRL, 0, 0);
    read_expect(REG_GATE_LENGTH, 0, GATE_LENGTH_RESET);
  endtask

  task automatic test_smoke();
    /* verilator no_inline_task */
    int latency = 20;
    start_up(latency, 4);
    register_checks();
    u_fast_cmd.period = 10;
    run_crossings(150);

    // Calibration trigger meeting a TRIG on its strobe
    u_fast_cmd.period = 0;
    apb_write(REG_CAL_DELAY, latency + 1);
    apb_write(REG_CAL_TAG, 7);
    u_fast_cmd.send(FC_CAL);
    u_fast_cmd.wait_strobes(3);
    u_fast_cmd.send(FC_CAL);
    u_fast_cmd.wait_strobes(latency + 1 - 5);
    u_fast_cmd.send(FC_TRIG, 5'd3);
    u_fast_cmd.send(FC_BCR);
    u_fast_cmd.period = 7;
    run_crossings(100);
    drain_events();
    check_counters();
  endtask

  task automatic test_random();
    /* verilator no_inline_task */
    int latency;
    int window;
    allow_capacity_skip = 1;
    latency = int'(urange(LAT_MIN, 80));
    window = int'(urange(1, WIN_MAX));
    start_up(latency, window);
    u_fast_cmd.random_triggers = 1;
    for (int block = 0; block < crossings / 100; block++) begin
      run_crossings(100);
      case (urange(
          0, 5
      ))
        0: u_fast_cmd.send(FC_BCR);
        1: u_fast_cmd.send(FC_ECR);
        2: u_fast_cmd.burst_left = int'(urange(2, 12));
        3: begin
          apb_write(REG_CAL_DELAY, urange(latency, latency + window - 1));
          u_fast_cmd.send(FC_CAL);
        end
        default: ;
      endcase
    end
    drain_events();
    check_counters();
  endtask

  task automatic test_bcid_wrap();
    /* verilator no_inline_task */
    start_up(100, 3);
    u_fast_cmd.random_triggers = 1;
    run_crossings(700);
    u_fast_cmd.send(FC_BCR);
    run_crossings(19);
    u_fast_cmd.send(FC_BCR);
    run_crossings(590);
    u_fast_cmd.send(FC_BCR);
    run_crossings(490);
    u_fast_cmd.send(FC_BCR);
    run_crossings(600);
    drain_events();
    check_counters();
  endtask

  task automatic test_core_reset();
    /* verilator no_inline_task */
    logic [31:0] status;
    start_up(30, 4);
    u_fast_cmd.random_triggers = 1;
    run_crossings(300);

    // Reset the core alone with an ECR waiting for the first strobe after it
    info("core reset in mid-traffic");
    fork
      core_reset_pulse(3);
      begin
        repeat (20) @(posedge clk);
        void'(u_fast_cmd.push(FC_ECR));
      end
    join
    run_crossings(100);
    apb_read(REG_STATUS, status);
    check(status[0] == 0, "STATUS.SYNCED set before a BCR");
    info("BCR after the core reset");
    u_fast_cmd.send(FC_BCR);
    run_crossings(300);
    apb_read(REG_STATUS, status);
    check(status[0] == 1, "STATUS.SYNCED clear after the BCR");
    drain_events();
    check_counters();
  endtask

  task automatic test_apb_reset();
    /* verilator no_inline_task */
    logic [31:0] value;
    bit error;
    drain = 16;
    start_up(30, 3);
    apb_write(REG_CAL_TAG, 9);
    apb_write(REG_MON_PERIOD, 77);
    u_fast_cmd.random_triggers = 1;
    run_crossings(300);

    // Queue readback frames just ahead of the reset
    apb_write(REG_READBACK, REG_CAL_TAG);
    apb_write(REG_READBACK, REG_MON_PERIOD);
    apb_write(REG_READBACK, REG_LATENCY);
    apb_write(REG_READBACK, REG_ID);

    // Reset the register file alone
    info($sformatf(
         "register-file reset in mid-traffic with %0d readback frames due",
         scoreboard_h.model.readbacks_due()
         ));
    counter_slack = scoreboard_h.model.pending.size() + 2;
    @(negedge clk);
    presetn = 0;
    repeat (7) @(negedge clk);
    presetn = 1;
    u_apb.transfer(0, REG_LATENCY, 0, 0, value, error, 1);
    check(value == LAT_RESET && !error, $sformatf("LATENCY reads %0d after the reset", value));
    apb_read(REG_WINDOW, value);
    apb_read(REG_CAL_TAG, value);
    apb_read(REG_MON_PERIOD, value);
    run_crossings(200);

    // The next BCR activates the defaults
    u_fast_cmd.send(FC_BCR);
    run_crossings(700);
    drain_events();
    check_counters();
  endtask

  task automatic test_overlap_stall();
    /* verilator no_inline_task */
    start_up(20, 4);
    run_crossings(30);
    u_lane.force_stall = 1;
    u_fast_cmd.send(FC_TRIG, 5'd11);
    u_fast_cmd.send(FC_TRIG, 5'd12);
    run_crossings(40);
    info("releasing the lane");
    u_lane.force_stall = 0;
    run_crossings(20);
    drain_events();
    check(scoreboard_h.served_events == 2, $sformatf(
          "%0d events served, expected 2", scoreboard_h.served_events));
    check_counters();
  endtask

  task automatic test_latency_change();
    /* verilator no_inline_task */
    drain = 8;
    hits_mean = 4;
    start_up(16, 4);
    u_fast_cmd.period = 12;
    run_crossings(600);
    info("LATENCY 16 to 500 at a BCR one crossing after a TRIG");
    apb_write(REG_LATENCY, 500);
    bcr_after_trigger();
    run_crossings(700);
    info("LATENCY 500 to 16 at a BCR");
    apb_write(REG_LATENCY, 16);
    u_fast_cmd.send(FC_BCR);
    run_crossings(200);
    drain_events();
    check(scoreboard_h.model.tally.trig_lost == 0, "triggers lost across the latency change");
    check_raise_cases(1);
    check_counters();
  endtask

  task automatic test_lost_triggers();
    /* verilator no_inline_task */
    allow_capacity_skip = 1;
    hits_mean = 2;
    start_up(20, 1);
    run_crossings(30);
    u_lane.force_stall = 1;
    info("70 triggers into a stalled lane");
    u_fast_cmd.burst_left = 70;
    run_crossings(100);
    u_lane.force_stall = 0;
    u_fast_cmd.period  = 5;
    run_crossings(60);
    drain_events();
    info($sformatf("%0d triggers lost", scoreboard_h.model.tally.trig_lost));
    check_counters();
  endtask

  task automatic test_prbs();
    /* verilator no_inline_task */
    logic [31:0] status;
    start_up(30, 4);
    u_fast_cmd.period = 8;
    run_crossings(200);
    info("entering PRBS mode");
    u_lane.prbs_allowed = 1;
    apb_write(REG_LANE_CTRL, 1);
    run_crossings(100);
    apb_read(REG_STATUS, status);
    check(status[2] == 1, "STATUS.PRBS clear in PRBS mode");
    info("leaving PRBS mode");
    apb_write(REG_LANE_CTRL, 0);
    run_crossings(100);
    apb_read(REG_STATUS, status);
    check(status[2] == 0, "STATUS.PRBS set after leaving PRBS mode");
    check(!u_lane.in_prbs, "lane still in PRBS mode");
    u_lane.prbs_allowed = 0;
    drain_events();
    check(u_lane.prbs_segments == 1 && u_lane.prbs_blocks > 0, $sformatf(
          "%0d PRBS segments, %0d blocks", u_lane.prbs_segments, u_lane.prbs_blocks));
    check_counters();
  endtask

  task automatic test_reset_stalled();
    /* verilator no_inline_task */
    longint unsigned blocks_before;
    hits_mean = 4;
    start_up(20, 2);
    run_crossings(30);
    u_lane.force_stall = 1;
    u_fast_cmd.send(FC_TRIG, 5'd21);
    run_crossings(10);
    info("core reset behind a stalled lane");
    fork
      core_reset_pulse(1);
      begin
        repeat (2) @(posedge clk);
        void'(u_fast_cmd.push(FC_ECR));
      end
    join
    blocks_before = u_lane.blocks;
    u_lane.force_stall = 0;
    run_crossings(2);
    check(u_lane.blocks > blocks_before, "no block after the core reset");
    u_fast_cmd.send(FC_BCR);
    u_fast_cmd.period = 6;
    run_crossings(100);
    drain_events();
    check_counters();
  endtask

  task automatic test_big_event_stall();
    /* verilator no_inline_task */
    int latency = 20;
    allow_capacity_skip = 1;
    hits_mean = 0;
    drain = 2;
    start_up(latency, 4);
    run_crossings(10);
    u_lane.force_stall = 1;

    // Fill four crossings and trigger on them
    u_matrix.extra_hits = 150;
    u_matrix.extra_crossings = 4;
    u_fast_cmd.wait_strobes(4);
    u_fast_cmd.wait_strobes(latency - 1);
    u_fast_cmd.send(FC_TRIG, 5'd1);
    info("large event triggered, then empty triggers");
    u_fast_cmd.burst_left = 60;
    run_crossings(80);
    u_lane.force_stall = 0;
    run_crossings(40);
    drain_events();
    check_counters();
  endtask

  task automatic test_link_error();
    /* verilator no_inline_task */
    int latency = 40;
    allow_truncation = 1;
    hits_mean = 0;
    drain = 0;
    start_up(latency, 1);
    run_crossings(4);

    // Arm the matrix away from the strobe edge so the next strobe takes it
    @(negedge clk);
    u_matrix.extra_hits = 24;
    u_matrix.extra_crossings = 1;
    u_fast_cmd.wait_strobes(1);
    run_crossings(5);

    // Flip two bits of the first link word of every group
`ifdef TGR_LINK_PATH_PLACEHOLDER
    check(0, "link word path not set, the fault cannot be injected");
`endif
    `TGR_LINK_WORD(0, 0) = `TGR_LINK_WORD(0, 0) ^ LINK_W'(3);
    `TGR_LINK_WORD(1, 0) = `TGR_LINK_WORD(1, 0) ^ LINK_W'(3);
    `TGR_LINK_WORD(2, 0) = `TGR_LINK_WORD(2, 0) ^ LINK_W'(3);
    `TGR_LINK_WORD(3, 0) = `TGR_LINK_WORD(3, 0) ^ LINK_W'(3);
    info("link words corrupted");
    u_fast_cmd.wait_strobes(latency - 6);
    u_fast_cmd.send(FC_TRIG, 5'd2);
    run_crossings(20);
    check(scoreboard_h.model.tally.truncated == 1, $sformatf(
          "%0d truncated events, expected 1", scoreboard_h.model.tally.truncated));

    // Traffic goes on after the error
    hits_mean = 4;
    u_fast_cmd.period = 10;
    run_crossings(200);
    drain_events();
    check_counters();
    begin
      logic [31:0] value;
      apb_read(REG_UNCORRECTABLE, value);
      check(value >= 1, "UNCORRECTABLE did not count the link error");
    end
  endtask

  // Every crossing triggered once while many records arrive late
  task automatic test_late_rule();
    /* verilator no_inline_task */
    hits_mean = 2;
    drain = 40;
    start_up(20, 4);
    u_fast_cmd.period = 4;
    run_crossings(crossings > 0 ? crossings : 1500);
    drain_events();
    check_counters();
  endtask

  // Records meeting the strobe that closes their crossing
  task automatic test_close_edge();
    /* verilator no_inline_task */
    int latency = 20;
    int port;
    rec_t rec;
    logic [BCID_W-1:0] stamp;
    hits_mean = 0;
    start_up(latency, 1);
    run_crossings(latency + 4);
    for (int round = 0; round < 16; round++) begin
      port = round % NUM_PORTS;

      // Aim at the crossing that the next strobe closes and triggers
      u_fast_cmd.wait_strobes(1);
      stamp = u_fast_cmd.chip_bcid - BCID_W'(latency - 1);
      void'(u_fast_cmd.push(FC_TRIG, TAG_W'(round)));
      repeat (CROSSING_CYCLES - 1) @(posedge clk);
      rec.addr = ADDR_W'(port * REGIONS_PER_PORT + round);
      rec.hitmap = 8'h01;
      rec.tot = 32'h0000_0005;
      rec.stamp = stamp;
      u_matrix.directed[port].push_back(rec);

      // The record of the closing cycle is stored, the one after it is late
      @(posedge clk);
      check(fc_strobe && cg_valid[port] && cg_ready[port], $sformatf(
            "round %0d: record not taken in the closing strobe's cycle", round));
      rec.addr = ADDR_W'(port * REGIONS_PER_PORT + 100 + round);
      u_matrix.directed[port].push_back(rec);
      @(posedge clk);
      check(cg_valid[port] && cg_ready[port], $sformatf(
            "round %0d: record not taken in the cycle after the close", round));
      run_crossings(3);
    end
    drain_events();
    check(scoreboard_h.model.tally.late_hits == 16, $sformatf(
          "model judged %0d records late, expected 16", scoreboard_h.model.tally.late_hits));
    check_counters();
  endtask

  task automatic test_latency_target();
    /* verilator no_inline_task */
    int worst;
    hits_mean = 1;
    drain = 2;
    worst = 0;
    start_up(16, 1);
    for (int window = 1; window <= WIN_MAX; window++) begin
      apb_write(REG_WINDOW, window);
      u_fast_cmd.send(FC_BCR);
      run_crossings(30);
      scoreboard_h.header_latency_worst = 0;
      for (int i = 0; i < 5; i++) begin
        u_fast_cmd.send(FC_TRIG, TAG_W'(i));
        u_fast_cmd.wait_strobes(20);
      end
      info($sformatf(
           "WINDOW %0d: worst header latency %0d cycles", window, scoreboard_h.header_latency_worst
           ));
      check(scoreboard_h.header_latency_worst <= HEADER_LATENCY_LIMIT, $sformatf(
            "WINDOW %0d header latency %0d cycles", window, scoreboard_h.header_latency_worst));
      check(scoreboard_h.header_latency_worst > 0, "no header latency measured");
      if (scoreboard_h.header_latency_worst > worst) worst = scoreboard_h.header_latency_worst;
    end
    info($sformatf("worst header latency %0d cycles, limit %0d", worst, HEADER_LATENCY_LIMIT));
    drain_events();
    check_counters();
  endtask

  task automatic test_lane_efficiency();
    /* verilator no_inline_task */
    real fraction;
    start_up(100, 4);
    run_crossings(110);
    u_fast_cmd.random_triggers = 1;
    run_crossings(100);
    u_lane.measure = 1;
    info("building a backlog behind a stalled lane");
    u_lane.force_stall = 1;
    run_crossings(150);
    u_lane.force_stall = 0;
    run_crossings(crossings);
    u_lane.measure = 0;
    drain_events();
    fraction = u_lane.waiting_blocks > 0 ?
        real'(u_lane.waiting_event_blocks) / real'(u_lane.waiting_blocks) : 0.0;
    info($sformatf(
         "lane efficiency %.4f over %0d blocks with event data waiting",
         fraction,
         u_lane.waiting_blocks
         ));
    check(fraction >= 0.95, $sformatf("lane efficiency %.4f below 0.95", fraction));
    check(scoreboard_h.model.tally.skipped == 0, $sformatf(
          "%0d events skipped", scoreboard_h.model.tally.skipped));
    check_counters();
  endtask

  // Operating-point tests

  localparam int MON_PERIOD_MIN = 32;
  localparam int READBACK_SPACING = 10;
  localparam int OP_CROSSINGS = 50000;

  bit readbacks_running = 0;
  bit readbacks_stopped = 1;
  longint unsigned readbacks_written = 0;
  longint unsigned readbacks_refused = 0;
  int pending_peak = 0;

  // Track the most triggers waiting for their events while measuring
  always @(negedge clk) begin
    if (u_lane.measure && scoreboard_h != null) begin
      if (scoreboard_h.model.pending.size() > pending_peak) begin
        pending_peak = scoreboard_h.model.pending.size();
      end
    end
  end

  // Write READBACK of a random readable register every READBACK_SPACING crossings on average
  task automatic readback_traffic();
    /* verilator no_inline_task */
    bit error;
    readbacks_stopped = 0;
    while (readbacks_running) begin
      u_fast_cmd.wait_strobes(int'(urange(1, 2 * READBACK_SPACING - 1)));
      if (!readbacks_running) break;
      u_apb.write(REG_READBACK, 32'(READABLE_REGS[urange(0, $size(READABLE_REGS)-1)]), error);
      readbacks_written++;
      if (error) readbacks_refused++;
    end
    readbacks_stopped = 1;
  endtask

  // The lane load at LATENCY 500 and WINDOW 4
  // With efficiency_target set, at least 95 % of the blocks taken while event
  // data waits must carry event data. Service frames run unless +no_service.
  task automatic test_lane_efficiency_op(bit efficiency_target = 1);
    /* verilator no_inline_task */
    int latency = 500;
    int window = 4;
    real fraction;
    logic [31:0] skipped;
    logic [31:0] trig_lost;
    if (crossings == 0) crossings = OP_CROSSINGS;
    info($sformatf(
         "operating point: LATENCY %0d WINDOW %0d, %.1f hits, drain 0 to %0d, trigger spacing %0d, %0d crossings, service frames %0d",
         latency,
         window,
         hits_mean,
         drain,
         trig_spacing,
         crossings,
         service_frames
         ));
    start_up(latency, window);

    // Monitor at the shortest period with readbacks throughout
    if (service_frames) begin
      scoreboard_h.monitor_allowed = 1;
      apb_write(REG_MON_PERIOD, MON_PERIOD_MIN);
      apb_write(REG_LANE_CTRL, 2);
      readbacks_running = 1;
      fork
        readback_traffic();
      join_none
    end

    // Fill the buffer through the latency before the first trigger
    run_crossings(latency + 20);

    // Measure over the traffic phase
    u_fast_cmd.random_triggers = 1;
    u_lane.measure = 1;
    run_crossings(crossings);
    u_lane.measure = 0;

    // Stop readbacks before draining so that every frame is due
    readbacks_running = 0;
    wait (readbacks_stopped);
    drain_events();
    fraction = u_lane.waiting_blocks > 0 ?
        real'(u_lane.waiting_event_blocks) / real'(u_lane.waiting_blocks) : 0.0;
    info($sformatf(
         "lane efficiency %.4f over %0d blocks with event data waiting, %0d blocks in all",
         fraction,
         u_lane.waiting_blocks,
         u_lane.blocks
         ));
    info($sformatf(
         "blocks not carrying event data while it waits: %0d idles and %0d service frames inside events, %0d idles and %0d service frames between them",
         u_lane.waiting_idles_inside,
         u_lane.waiting_service_inside,
         u_lane.waiting_idles_outside,
         u_lane.waiting_service_outside
         ));
    info($sformatf(
         "service: %0d READBACK writes, %0d refused, %0d readback frames, %0d monitor frames",
         readbacks_written,
         readbacks_refused,
         scoreboard_h.readback_frames,
         scoreboard_h.monitor_frames
         ));
    info($sformatf(
         "at most %0d triggers waiting for their events, limit %0d", pending_peak, TQ_DEPTH));
    check(u_lane.waiting_blocks > 0, "no block taken while event data waits");
    if (efficiency_target) begin
      check(fraction >= 0.95, $sformatf("lane efficiency %.4f below 0.95", fraction));
    end
    check(scoreboard_h.model.tally.skipped == 0, $sformatf(
          "%0d events skipped", scoreboard_h.model.tally.skipped));
    check(scoreboard_h.model.tally.trig_lost == 0, $sformatf(
          "%0d triggers lost", scoreboard_h.model.tally.trig_lost));
    if (service_frames) begin
      check(scoreboard_h.monitor_frames > 0, "no monitor frame");
      check(readbacks_written > readbacks_refused, "every READBACK write refused");
    end else begin
      check(scoreboard_h.monitor_frames == 0 && scoreboard_h.readback_frames == 0, $sformatf(
            "%0d monitor and %0d readback frames with service frames off",
            scoreboard_h.monitor_frames,
            scoreboard_h.readback_frames
            ));
    end
    check_fine_seen();

    // Stop monitoring and read the trigger counters
    apb_write(REG_LANE_CTRL, 0);
    apb_read(REG_SKIPPED, skipped);
    apb_read(REG_TRIG_LOST, trig_lost);
    info($sformatf("SKIPPED %0d TRIG_LOST %0d", skipped, trig_lost));
    check(skipped == 0, $sformatf("SKIPPED reads %0d", skipped));
    check(trig_lost == 0, $sformatf("TRIG_LOST reads %0d", trig_lost));
    check_counters();
  endtask

  // Idle header latency at LATENCY 500, WINDOW 1 to 4
  task automatic test_latency_target_500();
    /* verilator no_inline_task */
    int latency = 500;
    int worst;
    int worst_window;
    hits_mean = 1;
    drain = 2;
    worst = 0;
    worst_window = 0;
    start_up(latency, 1);
    for (int window = 1; window <= WIN_MAX; window++) begin
      if (window > 1) begin
        apb_write(REG_WINDOW, window);
        u_fast_cmd.send(FC_BCR);
      end

      // Let the whole window follow the BCR
      run_crossings(latency + 20);
      scoreboard_h.header_latency_worst = 0;
      for (int i = 0; i < 5; i++) begin
        u_fast_cmd.send(FC_TRIG, TAG_W'(i));
        u_fast_cmd.wait_strobes(20);
      end
      info($sformatf(
           "LATENCY %0d WINDOW %0d: worst header latency %0d cycles",
           latency,
           window,
           scoreboard_h.header_latency_worst
           ));
      check(scoreboard_h.header_latency_worst <= HEADER_LATENCY_LIMIT, $sformatf(
            "LATENCY %0d WINDOW %0d header latency %0d cycles",
            latency,
            window,
            scoreboard_h.header_latency_worst
            ));
      check(scoreboard_h.header_latency_worst > 0, "no header latency measured");
      if (scoreboard_h.header_latency_worst > worst) begin
        worst = scoreboard_h.header_latency_worst;
        worst_window = window;
      end
    end
    info($sformatf(
         "LATENCY %0d: worst header latency %0d cycles at WINDOW %0d, limit %0d",
         latency,
         worst,
         worst_window,
         HEADER_LATENCY_LIMIT
         ));
    drain_events();
    check_counters();
  endtask

  // Check that every served event came with the settings of the run
  // Served events with SEND set had the fine time of each hit compared.
  task automatic check_fine_seen();
    /* verilator no_inline_task */
    info($sformatf(
         "fine time: %0d served events, %0d sent with the fine time, %0d gated, %0d hits at fine time 0 or %0d, %0d hits gated",
         scoreboard_h.served_events,
         model_h.points.fine_events,
         model_h.points.gate_events,
         model_h.points.fine_edge_hits,
         FINE_MAX,
         model_h.points.gated_seen
         ));
    check(scoreboard_h.served_events > 0, "no served event");
    if (fine_settings.send) begin
      check(model_h.points.fine_events == scoreboard_h.served_events, $sformatf(
            "%0d of %0d served events sent with the fine time",
            model_h.points.fine_events,
            scoreboard_h.served_events
            ));
      check(model_h.points.fine_edge_hits > 0, "no hit with fine time 0 or 255 received");
    end
    if (fine_settings.gate) begin
      check(model_h.points.gate_events == scoreboard_h.served_events, $sformatf(
            "%0d of %0d served events gated", model_h.points.gate_events, scoreboard_h.served_events
            ));
    end
  endtask

  task automatic test_hit_loss();
    /* verilator no_inline_task */
    real fraction;
    if (hits_mean > 12.0) allow_entry_loss = 1;
    start_up(500, 4);
    u_fast_cmd.random_triggers = 1;
    run_crossings(crossings);
    drain_events();
    check_counters();
    check_fine_seen();
    begin
      logic [31:0] lost_hits;
      logic [31:0] truncated;
      apb_read(REG_LOST_HITS, lost_hits);
      apb_read(REG_TRUNCATED, truncated);
      fraction = real'(lost_hits) / real'(scoreboard_h.model.tally.records_taken);
      info($sformatf(
           "%0d records, %0d lost (%.5f %%), %0d events, %0d truncated",
           scoreboard_h.model.tally.records_taken,
           lost_hits,
           100.0 * fraction,
           scoreboard_h.model.tally.events,
           truncated
           ));
      if (allow_entry_loss) check(fraction < 0.001, "more than 0.1 % of records lost");
      else check(lost_hits == 0, $sformatf("%0d records lost", lost_hits));
      check(truncated == 0, $sformatf("%0d events truncated", truncated));
    end
  endtask

  // Flip one link bit under a stored crossing and trigger on it
  task automatic test_single_error();
    /* verilator no_inline_task */
    int latency = 40;
    logic [31:0] value;
    tb_lane_event seen;
    allow_corrected = 1;
    hits_mean = 0;
    drain = 0;
    scoreboard_h.keep_events = 1;
    start_up(latency, 1);
    run_crossings(4);

    // Arm the matrix away from the strobe edge so the next strobe takes it
    @(negedge clk);
    u_matrix.extra_hits = 24;
    u_matrix.extra_crossings = 1;
    u_fast_cmd.wait_strobes(1);
    run_crossings(5);

`ifdef TGR_LINK_PATH_PLACEHOLDER
    check(0, "link word path not set, the fault cannot be injected");
`endif
    `TGR_LINK_WORD(0, 0) = `TGR_LINK_WORD(0, 0) ^ LINK_W'(1 << 5);
    info("one bit flipped in link word 0 of group 0");
    read_expect(REG_CORRECTED, 0, 0);
    u_fast_cmd.wait_strobes(latency - 6);
    u_fast_cmd.send(FC_TRIG, 5'd9);
    run_crossings(20);

    // Check the one event
    check(scoreboard_h.event_log.size() == 1, $sformatf(
          "%0d events after one trigger", scoreboard_h.event_log.size()));
    if (scoreboard_h.event_log.size() > 0) begin
      seen = scoreboard_h.event_log[0];
      check(!seen.skipped && !seen.truncated, $sformatf(
            "event skipped %0d truncated %0d", seen.skipped, seen.truncated));
      check(seen.corrected, "trailer corrected flag clear after a single-bit link error");
      check(seen.hit_count == 24, $sformatf("event carries %0d hits, expected 24", seen.hit_count));
    end
    // The word is not rewritten, so the free-list prefetch may read and count
    // it once more after the walk
    apb_read(REG_CORRECTED, value);
    check(value >= 1 && value <= 2, $sformatf("CORRECTED reads %0d, expected 1 or 2", value));

    // Traffic goes on after the error
    hits_mean = 4;
    u_fast_cmd.period = 10;
    run_crossings(200);
    drain_events();
    check_counters();
    check(scoreboard_h.corrected_events == 1, $sformatf(
          "%0d events flagged corrected, expected 1", scoreboard_h.corrected_events));
    check(scoreboard_h.truncated_events == 0, $sformatf(
          "%0d events truncated", scoreboard_h.truncated_events));
    apb_read(REG_CORRECTED, value);
    check(value >= 1 && value <= 2, $sformatf(
          "CORRECTED reads %0d at the end, expected 1 or 2", value));
  endtask

  // Read one register and expect an error or not
  task automatic read_expect(logic [11:0] addr, bit error_expected, logic [31:0] value_expected);
    /* verilator no_inline_task */
    logic [31:0] value;
    bit error;
    u_apb.read(addr, value, error);
    check(error == error_expected, $sformatf(
          "read of 0x%03h answered error %0d, expected %0d", addr, error, error_expected));
    if (!error_expected) begin
      check(value == value_expected, $sformatf(
            "read of 0x%03h returned 0x%08h, expected 0x%08h", addr, value, value_expected));
    end
  endtask

  // Wait until every queued readback frame has been received
  task automatic wait_readbacks(int limit);
    /* verilator no_inline_task */
    int waited = 0;
    while (scoreboard_h.model.readbacks.size() > 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(scoreboard_h.model.readbacks.size() == 0, $sformatf(
          "%0d readback frames missing after %0d cycles", scoreboard_h.model.readbacks.size(), limit
          ));
  endtask

  task automatic test_counters_clear();
    /* verilator no_inline_task */
    logic [31:0] value;
    logic [31:0] previous_value;
    bit error;
    longint clear_cycle;
    longint read_cycle;
    longint low;
    longint high;
    logic [11:0] target;
    longint unsigned frames_before;
    hits_mean = 6;
    drain = 40;
    start_up(20, 1);

    // Skip a trigger whose window lies before the synchronization
    u_fast_cmd.send(FC_TRIG, 5'd1);
    u_fast_cmd.period = 5;
    run_crossings(200);
    drain_events();
    check_counters();
    apb_read(REG_LATE_HITS, value);
    check(value > 0, "no late records before the clear");
    apb_read(REG_SKIPPED, value);
    check(value > 0, "no skipped trigger before the clear");
    apb_read(REG_EVENTS, value);
    check(value > 0, "no event before the clear");

    // Clear with nothing moving
    info("COUNTER_CLEAR at a quiet time");
    apb_write(REG_COUNTER_CLEAR, 1);
    foreach (COUNTER_REGS[i]) read_expect(COUNTER_REGS[i], 0, 0);

    // Clear while late records count in almost every cycle
    info("COUNTER_CLEAR against a stream of late records");
    hits_mean = 36;
    u_matrix.fixed_drain = 30;
    u_matrix.enable = 1;
    run_crossings(40);
    for (int round = 0; round < 8; round++) begin
      target = round % 2 == 0 ? REG_LATE_HITS : REG_LOST_HITS;
      repeat (urange(0, 11)) @(negedge clk);
      apb_read(target, previous_value);
      apb_write(REG_COUNTER_CLEAR, 1);
      clear_cycle = longint'(cycle) - 1;
      repeat (urange(40, 80)) @(negedge clk);
      apb_read(target, value);
      read_cycle = longint'(cycle) - 1;
      high = longint'(scoreboard_h.model.late_total) - late_at(clear_cycle - COUNTER_LAG - 2);
      low = late_at(read_cycle - COUNTER_LAG - 2) - late_at(clear_cycle + 2);
      if (verbose || round == 0) begin
        info($sformatf(
             "0x%03h read %0d before the clear, %0d after it, bounds %0d to %0d",
             target,
             previous_value,
             value,
             low,
             high
             ));
      end
      check(longint'(value) >= low && longint'(value) <= high, $sformatf(
            "0x%03h reads %0d %0d cycles after COUNTER_CLEAR, expected %0d to %0d",
            target,
            value,
            read_cycle - clear_cycle,
            low,
            high
            ));
    end
    u_matrix.enable = 0;
    u_matrix.fixed_drain = -1;
    hits_mean = 4;
    drain = 4;
    drain_events();

    // Register rules
    info("unaligned and write-only accesses");
    apb_write(REG_COUNTER_CLEAR, 1);
    read_expect(12'h041, 1, 0);
    read_expect(12'h046, 1, 0);
    read_expect(12'h00B, 1, 0);
    read_expect(12'h001, 1, 0);
    read_expect(12'h029, 1, 0);
    read_expect(12'h032, 1, 0);
    read_expect(12'h06B, 1, 0);
    u_apb.write(12'h009, 100, error);
    check(error, "write to an unaligned LATENCY address accepted");
    u_apb.write(12'h026, 1, error);
    check(error, "write to an unaligned COUNTER_CLEAR address accepted");
    u_apb.write(12'h02E, 1, error);
    check(error, "write to an unaligned GATE_START address accepted");
    read_expect(REG_GATE_START, 0, 0);
    read_expect(REG_LATENCY, 0, 20);
    read_expect(REG_READBACK, 0, 0);
    read_expect(REG_COUNTER_CLEAR, 0, 0);

    // One readback frame per readable register, values read while quiet
    info("READBACK of every readable register");
    frames_before = scoreboard_h.readback_frames;
    foreach (READABLE_REGS[i]) begin
      apb_read(READABLE_REGS[i], value);
      u_apb.write(REG_READBACK, 32'(READABLE_REGS[i]), error);
      check(!error, $sformatf("READBACK of 0x%03h refused", READABLE_REGS[i]));
      if (!error && scoreboard_h.model.readbacks.size() > 0) begin
        scoreboard_h.model.readbacks[$].value = value;
        scoreboard_h.model.readbacks[$].value_known = 1;
      end
      wait_readbacks(400);
    end
    check(scoreboard_h.readback_frames == frames_before + $size(READABLE_REGS), $sformatf(
          "%0d readback frames, expected %0d",
          scoreboard_h.readback_frames - frames_before,
          $size(
              READABLE_REGS
          )
          ));

    // Fill the queue behind a stalled lane
    info("fifth READBACK with four queued and the lane stalled");
    frames_before = scoreboard_h.readback_frames;
    u_lane.force_stall = 1;
    repeat (20) @(negedge clk);
    check(lane_valid, "no block held while the lane is stalled");
    for (int i = 0; i < 4; i++) begin
      u_apb.write(REG_READBACK, 32'(READABLE_REGS[2+i]), error);
      check(!error, $sformatf("READBACK %0d of 4 refused with the queue not full", i + 1));
    end
    u_apb.write(REG_READBACK, 32'(REG_ID), error);
    check(error, "fifth READBACK accepted with four frames queued");
    repeat (60) @(negedge clk);
    check(scoreboard_h.readback_frames == frames_before, "readback frame sent while stalled");
    u_lane.force_stall = 0;
    wait_readbacks(400);
    check(scoreboard_h.readback_frames == frames_before + 4, $sformatf(
          "%0d readback frames after the stall, expected 4",
          scoreboard_h.readback_frames - frames_before
          ));

    // Count again from zero
    info("traffic after the clears");
    apb_write(REG_COUNTER_CLEAR, 1);
    u_matrix.enable   = 1;
    u_fast_cmd.period = 5;
    run_crossings(150);
    drain_events();
    check_counters();
  endtask

  task automatic test_monitor();
    /* verilator no_inline_task */
    logic [31:0] readings[11];
    longint unsigned events_before;
    longint unsigned gap;
    int first;
    int index;
    int frames_off;
    logic [15:0] next_addr;
    logic [31:0] last_value[10];
    hits_mean = 3;
    drain = 40;
    start_up(20, 1);
    u_fast_cmd.send(FC_TRIG, 5'd1);

    // Monitor every 32 blocks during traffic
    info("monitor on, MON_PERIOD 32");
    scoreboard_h.monitor_allowed = 1;
    apb_write(REG_MON_PERIOD, 32);
    apb_write(REG_LANE_CTRL, 2);
    u_fast_cmd.period = 8;
    events_before = u_lane.events_seen;
    run_crossings(400);
    check(u_lane.events_seen >= events_before + 40, $sformatf(
          "%0d events in 400 crossings with monitoring on", u_lane.events_seen - events_before));
    drain_events();

    // Read the counters while quiet, then let the frames come
    foreach (COUNTER_REGS[i]) apb_read(COUNTER_REGS[i], readings[i]);
    first = scoreboard_h.monitor_log.size();
    u_fast_cmd.wait_strobes(250);
    check(scoreboard_h.monitor_log.size() >= first + 12, $sformatf(
          "%0d monitor frames in 250 quiet crossings", scoreboard_h.monitor_log.size() - first));
    for (int i = first; i < scoreboard_h.monitor_log.size(); i++) begin
      index = (int'(scoreboard_h.monitor_log[i].addr) - int'(REG_LOST_HITS)) / 4;
      if (index >= 0 && index < 10) begin
        check(scoreboard_h.monitor_log[i].value == readings[index], $sformatf(
              "monitor frame of 0x%03h value %0d, APB read %0d",
              scoreboard_h.monitor_log[i].addr,
              scoreboard_h.monitor_log[i].value,
              readings[index]
              ));
      end
    end

    // Order, spacing and counter values of every frame
    info($sformatf("%0d monitor frames in all", scoreboard_h.monitor_log.size()));
    check(scoreboard_h.monitor_log.size() > 0, "no monitor frame");
    if (scoreboard_h.monitor_log.size() > 0) begin
      check(scoreboard_h.monitor_log[0].addr == 16'(REG_LOST_HITS), $sformatf(
            "first monitor frame of 0x%03h, expected LOST_HITS", scoreboard_h.monitor_log[0].addr));
    end
    foreach (last_value[i]) last_value[i] = 0;
    for (int i = 0; i < scoreboard_h.monitor_log.size(); i++) begin
      index = (int'(scoreboard_h.monitor_log[i].addr) - int'(REG_LOST_HITS)) / 4;
      if (i > 0) begin
        next_addr = scoreboard_h.monitor_log[i-1].addr == 16'(REG_SCRUBBED) ?
            16'(REG_LOST_HITS) : scoreboard_h.monitor_log[i-1].addr + 16'd4;
        check(scoreboard_h.monitor_log[i].addr == next_addr, $sformatf(
              "monitor frame %0d of 0x%03h after 0x%03h",
              i,
              scoreboard_h.monitor_log[i].addr,
              scoreboard_h.monitor_log[i-1].addr
              ));
        gap = scoreboard_h.monitor_log[i].cycle - scoreboard_h.monitor_log[i-1].cycle;
        check(gap >= 28 * BLOCK_CYCLES && gap <= 36 * BLOCK_CYCLES, $sformatf(
              "monitor frames %0d and %0d are %0d cycles apart", i - 1, i, gap));
      end
      if (index >= 0 && index < 10) begin
        check(scoreboard_h.monitor_log[i].value >= last_value[index], $sformatf(
              "monitor frame of 0x%03h went down from %0d to %0d",
              scoreboard_h.monitor_log[i].addr,
              last_value[index],
              scoreboard_h.monitor_log[i].value
              ));
        last_value[index] = scoreboard_h.monitor_log[i].value;
      end
    end

    // Monitoring off stops the frames
    info("monitor off");
    apb_write(REG_LANE_CTRL, 0);
    repeat (100) @(negedge clk);
    frames_off = scoreboard_h.monitor_log.size();
    u_fast_cmd.wait_strobes(100);
    check(scoreboard_h.monitor_log.size() == frames_off, $sformatf(
          "%0d monitor frames after monitoring was turned off",
          scoreboard_h.monitor_log.size() - frames_off
          ));
    check_counters();
  endtask

  typedef struct {
    logic [TAG_W-1:0] tag;
    int window;
    bit is_cal;
    bit l1id_zero;
    bit follows_trig;
  } cal_expect_t;

  task automatic test_cal_trigger();
    /* verilator no_inline_task */
    int latency = 30;
    int window;
    int delay;
    int kind;
    int count;
    logic [TAG_W-1:0] cal_tag;
    logic [TAG_W-1:0] trig_tag;
    cal_expect_t expected[$];
    tb_lane_event seen;
    tb_lane_event previous;
    hits_mean = 3;
    drain = 4;
    scoreboard_h.keep_events = 1;
    start_up(latency, 1);
    run_crossings(latency + 6);
    for (int round = 0; round < 16; round++) begin
      kind = round % 4;
      window = int'(urange(1, WIN_MAX));
      delay = latency + int'(urange(0, window - 1));
      cal_tag = TAG_W'(urange(0, 31));
      trig_tag = ~cal_tag;

      // Activate the window, then arm
      apb_write(REG_WINDOW, window);
      u_fast_cmd.send(FC_BCR);
      u_fast_cmd.wait_strobes(latency + WIN_MAX + 2);
      apb_write(REG_CAL_DELAY, delay);
      apb_write(REG_CAL_TAG, cal_tag);
      info($sformatf(
           "round %0d: CAL with delay %0d tag %0d, WINDOW %0d, firing strobe carries %s",
           round,
           delay,
           cal_tag,
           window,
           kind == 0 ? "NOP" : kind == 1 ? "TRIG" : kind == 2 ? "CAL" : "ECR"
           ));
      u_fast_cmd.send(FC_CAL);

      // Change the programmed tag and send a CAL while armed
      apb_write(REG_CAL_TAG, trig_tag);
      u_fast_cmd.wait_strobes(2);
      u_fast_cmd.send(FC_CAL);
      u_fast_cmd.wait_strobes(delay - 4);
      case (kind)
        1: begin
          u_fast_cmd.send(FC_TRIG, trig_tag);
          expected.push_back('{trig_tag, window, 0, 0, 0});
        end
        2: u_fast_cmd.send(FC_CAL);
        3: u_fast_cmd.send(FC_ECR);
        default: u_fast_cmd.send(FC_NOP);
      endcase
      expected.push_back('{cal_tag, window, 1, kind == 3, kind == 1});
      u_fast_cmd.wait_strobes(window + 6);
    end
    drain_events();

    // Compare with the script
    count = scoreboard_h.event_log.size();
    check(count == expected.size(), $sformatf("%0d events, expected %0d", count, expected.size()));
    if (count > expected.size()) count = expected.size();
    for (int i = 0; i < count; i++) begin
      seen = scoreboard_h.event_log[i];
      check(seen.tag == expected[i].tag && seen.window == expected[i].window && !seen.skipped,
            $sformatf(
            "event %0d tag %0d window %0d skipped %0d, expected tag %0d window %0d served",
            i,
            seen.tag,
            seen.window,
            seen.skipped,
            expected[i].tag,
            expected[i].window
            ));
      if (expected[i].is_cal) begin
        check(seen.hit_count >= u_matrix.cal_hits, $sformatf(
              "calibration event %0d carries %0d hits", i, seen.hit_count));
      end
      if (expected[i].l1id_zero) begin
        check(seen.l1id == 0, $sformatf("calibration event %0d on an ECR has L1ID %0d", i, seen.l1id
              ));
      end else if (i > 0) begin
        check(seen.l1id == previous.l1id + 1'b1, $sformatf(
              "event %0d L1ID %0d after %0d", i, seen.l1id, previous.l1id));
      end
      if (expected[i].follows_trig && i > 0) begin
        check(seen.bcid == previous.bcid && seen.window == previous.window, $sformatf(
              "calibration event %0d BCID %0d, TRIG event BCID %0d", i, seen.bcid, previous.bcid));
      end
      previous = seen;
    end
    info($sformatf(
         "calibration with TRIG %0d, CAL on the firing strobe %0d, CAL ignored %0d",
         model_h.points.cal_with_trig,
         model_h.points.cal_on_fire,
         model_h.points.cal_ignored
         ));
    check(model_h.points.cal_with_trig == 4 && model_h.points.cal_on_fire == 4,
          "cases not reached");
    check_counters();
  endtask

  // Cover one crossing by a full window of TRIGs and a calibration trigger
  task automatic test_cal_refs();
    /* verilator no_inline_task */
    int latency = 20;
    int delay = 10;
    hits_mean = 2;
    drain = 2;
    start_up(latency, WIN_MAX);
    run_crossings(latency + WIN_MAX + 6);
    apb_write(REG_CAL_DELAY, delay);
    apb_write(REG_CAL_TAG, 5'd30);
    info($sformatf(
         "CAL with CAL_DELAY %0d, then TRIG on the %0d strobes up to its firing", delay, WIN_MAX));
    u_fast_cmd.send(FC_CAL);
    u_fast_cmd.wait_strobes(delay - WIN_MAX);
    u_fast_cmd.burst_left = WIN_MAX;
    run_crossings(latency + 20);
    drain_events();
    check(scoreboard_h.served_events == WIN_MAX + 1, $sformatf(
          "%0d events served, expected %0d", scoreboard_h.served_events, WIN_MAX + 1));
    check_counters();
  endtask

  task automatic test_ecr_l1id();
    /* verilator no_inline_task */
    int l1id;
    int value;
    int ecrs;
    logic [2:0] script[$];
    int expected[$];
    logic [TAG_W-1:0] tags[$];
    int count;
    hits_mean = 3;
    drain = 4;
    scoreboard_h.keep_events = 1;
    start_up(20, 2);
    run_crossings(24);

    // Build the command script and its L1IDs
    script = '{FC_TRIG, FC_ECR, FC_TRIG, FC_TRIG, FC_ECR, FC_ECR, FC_TRIG, FC_NOP, FC_ECR};
    for (int n = 0; n < 400; n++) begin
      value = int'(urange(0, 99));
      script.push_back(value < 30 ? FC_TRIG : value < 37 ? FC_ECR : FC_NOP);
    end
    l1id = 0;
    ecrs = 0;
    foreach (script[n]) begin
      if (script[n] == FC_TRIG) begin
        expected.push_back(l1id);
        tags.push_back(TAG_W'(n));
        l1id = (l1id + 1) % 65536;
      end else if (script[n] == FC_ECR) begin
        l1id = 0;
        ecrs++;
      end
      void'(u_fast_cmd.push(script[n], TAG_W'(n)));
    end
    info($sformatf("%0d strobes, %0d triggers, %0d ECRs", script.size(), expected.size(), ecrs));
    while (u_fast_cmd.directed.size() > 0) u_fast_cmd.wait_strobes(1);
    drain_events();

    // Compare every header
    count = scoreboard_h.event_log.size();
    check(count == expected.size(), $sformatf("%0d events, expected %0d", count, expected.size()));
    if (count > expected.size()) count = expected.size();
    for (int i = 0; i < count; i++) begin
      check(
          scoreboard_h.event_log[i].l1id == L1ID_W'(expected[i]) &&
                scoreboard_h.event_log[i].tag == tags[i] && !scoreboard_h.event_log[i].skipped,
          $sformatf(
          "event %0d tag %0d L1ID %0d skipped %0d, expected tag %0d L1ID %0d served",
          i,
          scoreboard_h.event_log[i].tag,
          scoreboard_h.event_log[i].l1id,
          scoreboard_h.event_log[i].skipped,
          tags[i],
          expected[i]
          ));
    end
    check_counters();
  endtask

  // Upset copy 0 of LATENCY for one cycle and check its repair
  // Keep this task and its callers inline because Verilator rejects a blocking
  // write into a design flop from an out-of-line task.
  task automatic latency_upset();
    logic [31:0] saved;
    saved = 32'(`TGR_LATENCY_COPY0);
    `TGR_LATENCY_COPY0 = ~`TGR_LATENCY_COPY0;
    repeat (3) @(negedge clk);
    check(32'(`TGR_LATENCY_COPY0) == saved, $sformatf(
          "LATENCY copy 0 holds 0x%0h after the upset, expected 0x%0h", `TGR_LATENCY_COPY0, saved));
  endtask

  // Upset one copy each of the active LATENCY and WINDOW in the same cycle
  // Keep this task and its callers inline for the same reason as latency_upset.
  task automatic active_upset();
    logic [31:0] latency_saved;
    logic [31:0] window_saved;
    latency_saved = 32'(`TGR_ACTIVE_LATENCY_COPY1);
    window_saved  = 32'(`TGR_ACTIVE_WINDOW_COPY2);
    `TGR_ACTIVE_LATENCY_COPY1 = ~`TGR_ACTIVE_LATENCY_COPY1;
    `TGR_ACTIVE_WINDOW_COPY2  = ~`TGR_ACTIVE_WINDOW_COPY2;
    repeat (3) @(negedge clk);
    check(32'(`TGR_ACTIVE_LATENCY_COPY1) == latency_saved, $sformatf(
          "active LATENCY copy 1 holds 0x%0h after the upset, expected 0x%0h",
          `TGR_ACTIVE_LATENCY_COPY1, latency_saved));
    check(32'(`TGR_ACTIVE_WINDOW_COPY2) == window_saved, $sformatf(
          "active WINDOW copy 2 holds 0x%0h after the upset, expected 0x%0h",
          `TGR_ACTIVE_WINDOW_COPY2, window_saved));
  endtask

  // Left inline because it calls latency_upset and active_upset
  task automatic test_scrub();
    logic [31:0] value;
    bit on_bcr;
    hits_mean = 4;
    drain = 4;
    start_up(24, 2);
    u_fast_cmd.period = 6;
    run_crossings(100);
`ifdef TGR_LATENCY_PATH_PLACEHOLDER
    check(0, "LATENCY copy path not set, the upset cannot be injected");
`endif

    // Upset in a cycle with nothing else going on
    info("upset in LATENCY copy 0");
    @(negedge clk);
    latency_upset();
    scrubs_expected = 1;
    read_expect(REG_LATENCY, 0, 24);
    read_expect(REG_SCRUBBED, 0, 1);
    run_crossings(50);

    // Upset in the cycle of a BCR strobe that loads a new LATENCY
    info("upset in LATENCY copy 0 in the cycle of a BCR loading LATENCY 40");
    apb_write(REG_LATENCY, 40);
    u_fast_cmd.wait_strobes(1);
    void'(u_fast_cmd.push(FC_BCR));
    repeat (CROSSING_CYCLES - 1) @(posedge clk);
    @(negedge clk);
    on_bcr = 0;
    fork
      latency_upset();
      begin
        @(posedge clk);
        on_bcr = fc_strobe && fc_cmd == FC_BCR;
        check(on_bcr, "upset missed the BCR strobe cycle");
      end
    join
    scrubs_expected = 2;
    read_expect(REG_LATENCY, 0, 40);
    read_expect(REG_SCRUBBED, 0, 2);

    // Count the repair when SCRUBBED took exactly the upset of the BCR cycle
    apb_read(REG_SCRUBBED, value);
    if (on_bcr && value == 2) repairs_on_bcr++;
    run_crossings(50);

    // Upset two active registers in one cycle, which count as two repairs
    info("upset in active LATENCY copy 1 and active WINDOW copy 2 in one cycle");
    @(negedge clk);
    active_upset();
    scrubs_expected = 4;
    read_expect(REG_SCRUBBED, 0, 4);
    run_crossings(200);
    drain_events();
    check_counters();
  endtask

  // Cut every free list at an entry returned by an untriggered crossing
  task automatic test_flist_error();
    /* verilator no_inline_task */
    int latency = 20;
    int waited;
    logic [31:0] status;
    logic [31:0] value;
    allow_truncation = 1;
    allow_entry_loss = 1;
    hits_mean = 0;
    drain = 2;
    start_up(latency, 1);
    run_crossings(4);

    // Arm the matrix away from the strobe edge so the next strobe takes it
    @(negedge clk);
    u_matrix.extra_hits = 200;
    u_matrix.extra_crossings = 1;
    u_fast_cmd.wait_strobes(1);
    run_crossings(latency + 30);

    // Corrupt the first entries while nothing allocates
    // The returned list of the untriggered crossing is longer than the
    // prefetch pool, so most of it waits unread on the free list. Every other
    // word is rewritten before it is next read.
`ifdef TGR_LINK_PATH_PLACEHOLDER
    check(0, "link word path not set, the fault cannot be injected");
`endif
    for (int entry = 0; entry < 128; entry++) begin
      `TGR_LINK_WORD(0, entry) = `TGR_LINK_WORD(0, entry) ^ LINK_W'(3);
      `TGR_LINK_WORD(1, entry) = `TGR_LINK_WORD(1, entry) ^ LINK_W'(3);
      `TGR_LINK_WORD(2, entry) = `TGR_LINK_WORD(2, entry) ^ LINK_W'(3);
      `TGR_LINK_WORD(3, entry) = `TGR_LINK_WORD(3, entry) ^ LINK_W'(3);
    end
    info("two bits flipped in link words 0 to 127 of every group");

    // Use up the fresh entries so that the free lists are read
    apb_read(REG_STATUS, status);
    check(!status[1], "STATUS.FLIST_ERR set before the free lists were read");
    hits_mean = 32;
    u_fast_cmd.period = 20;
    status = 0;
    waited = 0;
    while (!status[1] && waited < 1200) begin
      u_fast_cmd.wait_strobes(20);
      waited += 20;
      apb_read(REG_STATUS, status);
    end
    info($sformatf("STATUS.FLIST_ERR %0d after %0d crossings", status[1], waited));
    check(status[1], $sformatf("STATUS.FLIST_ERR clear after %0d crossings", waited));
    if (status[1]) free_list_errors++;

    // Traffic goes on
    hits_mean = 8;
    u_fast_cmd.period = 10;
    run_crossings(300);
    drain_events();
    check_counters();
    apb_read(REG_LEAKED, value);
    check(value >= 1, "LEAKED did not count the cut entries");
    apb_read(REG_UNCORRECTABLE, value);
    check(value >= 1, "UNCORRECTABLE did not count the free-list link words");
    apb_read(REG_STATUS, status);
    check(status[1], "STATUS.FLIST_ERR did not stay set");
    check(scoreboard_h.truncated_events == 0, $sformatf(
          "%0d events truncated by free-list errors", scoreboard_h.truncated_events));

    // COUNTER_CLEAR clears the flag
    apb_write(REG_COUNTER_CLEAR, 1);
    apb_read(REG_STATUS, status);
    check(!status[1], "STATUS.FLIST_ERR still set after COUNTER_CLEAR");
  endtask

  // Flip bits of one link word
  task automatic flip_link_word(int group, int entry, logic [LINK_W-1:0] mask);
    /* verilator no_inline_task */
    case (group)
      0: `TGR_LINK_WORD(0, entry) = `TGR_LINK_WORD(0, entry) ^ mask;
      1: `TGR_LINK_WORD(1, entry) = `TGR_LINK_WORD(1, entry) ^ mask;
      2: `TGR_LINK_WORD(2, entry) = `TGR_LINK_WORD(2, entry) ^ mask;
      default: `TGR_LINK_WORD(3, entry) = `TGR_LINK_WORD(3, entry) ^ mask;
    endcase
  endtask

  // Note broken link words in the lists of the one stored crossing
  function automatic void note_broken_words(int count);
    longint crossing;
    check(model_h.store.num() == 1, $sformatf(
          "%0d crossings hold records where the broken words expect one", model_h.store.num()));
    if (model_h.store.last(crossing) != 0) model_h.note_broken_words(crossing, count);
  endfunction

  // Cut every free list where the read issued behind the cut meets a bad word
  task automatic test_flist_phantom();
    /* verilator no_inline_task */
    localparam int USED_ENTRY = 9;
    localparam int CUT_ENTRY = 10;
    localparam int NEXT_ENTRY = 11;
    localparam logic [LINK_W-1:0] ONE_BIT = LINK_W'(1 << 3);
    localparam logic [LINK_W-1:0] TWO_BITS = LINK_W'(3);
    int latency = 20;
    int waited;
    logic [31:0] status;
    logic [31:0] value;
    allow_truncation = 1;
    allow_entry_loss = 1;
    allow_corrected = 1;
    hits_mean = 0;
    drain = 2;
    start_up(latency, 1);
    run_crossings(4);

    // Arm the matrix away from the strobe edge so the next strobe takes it
    @(negedge clk);
    u_matrix.extra_hits = 200;
    u_matrix.extra_crossings = 1;
    u_fast_cmd.wait_strobes(1);
    run_crossings(latency + 30);

    // Corrupt three words of every returned list
    // Fresh entries are handed out from entry 0, so the list of the
    // untriggered crossing links 0, 1, 2 and so on, and its first eight
    // entries already sit in the prefetch pool. The two bits flipped at
    // CUT_ENTRY are check bits, so the word still points at NEXT_ENTRY. That
    // word is read in the cycle the cut is found and is then discarded.
`ifdef TGR_LINK_PATH_PLACEHOLDER
    check(0, "link word path not set, the fault cannot be injected");
`endif
    for (int group = 0; group < NUM_GROUPS; group++) begin
      flip_link_word(group, USED_ENTRY, ONE_BIT);
      flip_link_word(group, CUT_ENTRY, TWO_BITS);
      flip_link_word(group, NEXT_ENTRY, (group < NUM_GROUPS / 2) ? ONE_BIT : TWO_BITS);
    end
    info($sformatf("link word %0d: one bit flipped in every group", USED_ENTRY));
    info($sformatf("link word %0d: two bits flipped in every group", CUT_ENTRY));
    info($sformatf("link word %0d: one bit flipped in groups 0 and 1, two in 2 and 3", NEXT_ENTRY));

    // Use up the fresh entries at a high load
    // No trigger is sent, so no walk takes a pool entry before the fresh
    // entries run out and the pool drains at close to one entry a cycle.
    apb_read(REG_STATUS, status);
    check(!status[1], "STATUS.FLIST_ERR set before the free lists were read");
    hits_mean = 40;
    waited = 0;
    while (!status[1] && waited < 1200) begin
      u_fast_cmd.wait_strobes(20);
      waited += 20;
      apb_read(REG_STATUS, status);
    end
    info($sformatf("STATUS.FLIST_ERR %0d after %0d crossings", status[1], waited));
    check(status[1], $sformatf("STATUS.FLIST_ERR clear after %0d crossings", waited));
    if (status[1]) free_list_errors++;
    run_crossings(60);

    // Traffic with triggers goes on
    hits_mean = 8;
    u_fast_cmd.period = 10;
    run_crossings(300);
    drain_events();
    check_counters();

    // Count only the words that were used
    apb_read(REG_CORRECTED, value);
    check(value == NUM_GROUPS, $sformatf(
          "CORRECTED reads %0d, expected %0d for word %0d of every group",
          value,
          NUM_GROUPS,
          USED_ENTRY
          ));
    apb_read(REG_UNCORRECTABLE, value);
    check(value == NUM_GROUPS, $sformatf(
          "UNCORRECTABLE reads %0d, expected %0d for word %0d of every group",
          value,
          NUM_GROUPS,
          CUT_ENTRY
          ));
    apb_read(REG_LEAKED, value);
    check(value >= NUM_GROUPS, $sformatf("LEAKED reads %0d after %0d cuts", value, NUM_GROUPS));
    check(scoreboard_h.truncated_events == 0, $sformatf(
          "%0d events truncated by free-list errors", scoreboard_h.truncated_events));
  endtask

  // Run every group out of entries, then recover at a light load
  task automatic test_buffer_full();
    /* verilator no_inline_task */
    logic [31:0] lost_hits;
    logic [31:0] late_hits;
    logic [31:0] lost_previous;
    logic [31:0] late_previous;
    logic [31:0] lost_settled;
    logic [31:0] late_settled;
    longint unsigned missing_settled;
    longint unsigned served_settled;
    allow_entry_loss = 1;
    start_up(500, 4);
    u_fast_cmd.random_triggers = 1;

    // Read the loss counters once per crossing under full load
    info($sformatf("%.0f hits per crossing for %0d crossings", hits_mean, crossings));
    lost_previous = 0;
    late_previous = 0;
    for (int done = 1; done <= crossings; done++) begin
      u_fast_cmd.wait_strobes(1);
      apb_read(REG_LOST_HITS, lost_hits);
      apb_read(REG_LATE_HITS, late_hits);
      if (lost_hits > lost_previous && late_hits == late_previous) groups_out_of_entries++;
      lost_previous = lost_hits;
      late_previous = late_hits;
      if (done % 150 == 0) begin
        info($sformatf(
             "crossing %0d of %0d: LOST_HITS %0d LATE_HITS %0d, %0d crossings out of entries",
             done,
             crossings,
             lost_hits,
             late_hits,
             groups_out_of_entries
             ));
      end
    end
    check(groups_out_of_entries > 0, "LOST_HITS never rose without LATE_HITS under full load");

    // Drop the load, let every full crossing close and its events leave
    // Events queue behind the lane for hundreds of crossings at full load, so
    // the drain separates the events of full crossings from the later ones.
    info("load back to 4 hits per crossing");
    hits_mean = 4;
    run_crossings(LAT_MAX + 200);
    drain_events();
    apb_read(REG_LOST_HITS, lost_settled);
    apb_read(REG_LATE_HITS, late_settled);
    missing_settled = scoreboard_h.model.tally.missing;
    served_settled  = scoreboard_h.served_events;

    // Check that events after the recovery are complete
    info("traffic after the recovery");
    u_matrix.enable = 1;
    u_fast_cmd.random_triggers = 1;
    run_crossings(LAT_MAX + 300);
    drain_events();
    info($sformatf(
         "after recovery: %0d events served, %0d records missing",
         scoreboard_h.served_events - served_settled,
         scoreboard_h.model.tally.missing - missing_settled
         ));
    check(scoreboard_h.served_events > served_settled, "no event served after the load dropped");
    check(scoreboard_h.model.tally.missing == missing_settled, $sformatf(
          "%0d records missing from events after the load dropped",
          scoreboard_h.model.tally.missing - missing_settled
          ));
    apb_read(REG_LOST_HITS, lost_hits);
    apb_read(REG_LATE_HITS, late_hits);
    check(lost_hits - late_hits == lost_settled - late_settled, $sformatf(
          "%0d records lost for entries after the load dropped",
          (lost_hits - late_hits) - (lost_settled - late_settled)
          ));
    check_counters();
  endtask

  // Link word bits of pointer bits 0 and 1
  // The link word is an extended Hamming code with the entry index at code
  // positions 3, 5, 6, 7, 9 to 15 and 17, so these two flips change the
  // pointer and leave a double error.
  localparam logic [LINK_W-1:0] POINTER_BITS = LINK_W'((1 << 3) | (1 << 5));

  // Read one link word
  function automatic logic [LINK_W-1:0] read_link_word(int group, int entry);
    case (group)
      0: return `TGR_LINK_WORD(0, entry);
      1: return `TGR_LINK_WORD(1, entry);
      2: return `TGR_LINK_WORD(2, entry);
      default: return `TGR_LINK_WORD(3, entry);
    endcase
  endfunction

  // Take the entry index out of a link word
  function automatic int link_pointer(logic [LINK_W-1:0] word);
    int pointer;
    int bit_index;
    pointer   = 0;
    bit_index = 0;
    for (int position = 3; position < LINK_W; position++) begin
      if (position != 4 && position != 8 && position != 16) begin
        pointer |= int'(word[position]) << bit_index;
        bit_index++;
      end
    end
    return pointer;
  endfunction

  // Read one counter
  task automatic read_counter(logic [11:0] addr, output longint value);
    /* verilator no_inline_task */
    logic [31:0] data;
    apb_read(addr, data);
    value = longint'(data);
  endtask

  // Wait until STATUS.FLIST_ERR is set
  task automatic wait_free_list_error(int limit, output int waited);
    /* verilator no_inline_task */
    logic [31:0] status;
    status = 0;
    waited = 0;
    while (!status[1] && waited < limit) begin
      u_fast_cmd.wait_strobes(10);
      waited += 10;
      apb_read(REG_STATUS, status);
    end
    info($sformatf("STATUS.FLIST_ERR %0d after %0d crossings", status[1], waited));
    check(status[1], $sformatf("STATUS.FLIST_ERR clear after %0d crossings", waited));
    if (status[1]) free_list_errors++;
  endtask

  // Leave an untriggered list of 200 records on every free list
  // Fresh entries are handed out from entry 0, so every group's list links
  // entries 0, 1, 2 and so on, and the free-list prefetch reads word 9 and
  // then word 10 once the fresh entries are used up (see flist_phantom).
  task automatic park_free_list(int latency);
    /* verilator no_inline_task */
    allow_truncation = 1;
    allow_entry_loss = 1;
    hits_mean = 0;
    drain = 2;
    start_up(latency, 1);
    run_crossings(4);

    // Arm the matrix away from the strobe edge so the next strobe takes it
    @(negedge clk);
    u_matrix.extra_hits = 200;
    u_matrix.extra_crossings = 1;
    u_fast_cmd.wait_strobes(1);
    run_crossings(latency + 30);
  endtask

  // Cut a free list by two flipped pointer bits at word 10
  // Word 10 points at entry 11, and the flips turn that into entry 8, which
  // the pool has already handed out.
  localparam int CUT_WORD = 10;

  task automatic cut_free_list(int group);
    /* verilator no_inline_task */
    int pointer;
    pointer = link_pointer(read_link_word(group, CUT_WORD));
    check(pointer == CUT_WORD + 1, $sformatf(
          "group %0d free-list word %0d points at %0d before the fault, expected %0d",
          group,
          CUT_WORD,
          pointer,
          CUT_WORD + 1
          ));
    flip_link_word(group, CUT_WORD, POINTER_BITS);
    info($sformatf(
         "group %0d: pointer bits 0 and 1 flipped in free-list word %0d, now pointing at %0d",
         group,
         CUT_WORD,
         link_pointer(
             read_link_word(group, CUT_WORD)
         )
         ));
  endtask

  // Flip pointer bits in a triggered sublist and then in a free list
  task automatic test_link_error_data();
    /* verilator no_inline_task */
    localparam int RECORDS = 40;
    localparam int BAD_WORD = 1;
    int latency = 40;
    int waited;
    int pointer;
    longint uncorrectable;
    longint leaked;
    longint truncated;
    longint walk_leaked;
    tb_lane_event seen;
    allow_truncation = 1;
    allow_entry_loss = 1;
    hits_mean = 0;
    drain = 0;
    scoreboard_h.keep_events = 1;
    start_up(latency, 1);
    run_crossings(4);

    // Store one crossing of 40 records
    // The groups take about ten records each, so every sublist holds
    // entries 0, 1, 2 and more, linked in that order.
    @(negedge clk);
    u_matrix.extra_hits = RECORDS;
    u_matrix.extra_crossings = 1;
    u_fast_cmd.wait_strobes(1);
    run_crossings(5);

`ifdef TGR_LINK_PATH_PLACEHOLDER
    check(0, "link word path not set, the fault cannot be injected");
`endif
    // Turn word 1 of every sublist into a pointer to itself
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
    info($sformatf("pointer bits 0 and 1 flipped in sublist word %0d of every group", BAD_WORD));
    u_fast_cmd.wait_strobes(latency - 6);
    u_fast_cmd.send(FC_TRIG, 5'd4);
    run_crossings(20);

    // Check the truncated event and the counts
    // Each walk ends at entry 1, so two records of every group are sent and
    // the rest of each sublist is leaked.
    check(scoreboard_h.event_log.size() == 1, $sformatf(
          "%0d events after one trigger", scoreboard_h.event_log.size()));
    read_counter(REG_UNCORRECTABLE, uncorrectable);
    read_counter(REG_LEAKED, leaked);
    read_counter(REG_TRUNCATED, truncated);
    if (scoreboard_h.event_log.size() > 0) begin
      seen = scoreboard_h.event_log[0];
      info($sformatf(
           "event: skipped %0d truncated %0d, %0d hits; UNCORRECTABLE %0d LEAKED %0d TRUNCATED %0d",
           seen.skipped,
           seen.truncated,
           seen.hit_count,
           uncorrectable,
           leaked,
           truncated
           ));
      check(!seen.skipped && seen.truncated, $sformatf(
            "event skipped %0d truncated %0d, expected served and truncated",
            seen.skipped,
            seen.truncated
            ));
      check(seen.hit_count == 2 * NUM_GROUPS, $sformatf(
            "truncated event carries %0d hits, expected %0d", seen.hit_count, 2 * NUM_GROUPS));
      check(longint'(seen.hit_count) + leaked == RECORDS, $sformatf(
            "%0d hits sent and %0d leaked, expected %0d in all", seen.hit_count, leaked, RECORDS));
    end
    check(uncorrectable == NUM_GROUPS, $sformatf(
          "UNCORRECTABLE reads %0d, expected %0d", uncorrectable, NUM_GROUPS));
    check(leaked == RECORDS - 2 * NUM_GROUPS, $sformatf(
          "LEAKED reads %0d, expected %0d", leaked, RECORDS - 2 * NUM_GROUPS));
    check(truncated == 1, $sformatf("TRUNCATED reads %0d, expected 1", truncated));
    walk_leaked = leaked;

    // Traffic goes on after the walk error
    hits_mean = 4;
    u_fast_cmd.period = 10;
    run_crossings(100);
    drain_events();
    check(scoreboard_h.truncated_events == 1, $sformatf(
          "%0d events truncated, expected 1", scoreboard_h.truncated_events));
    read_counter(REG_UNCORRECTABLE, uncorrectable);
    check(uncorrectable == NUM_GROUPS, $sformatf(
          "UNCORRECTABLE reads %0d after the traffic, expected %0d", uncorrectable, NUM_GROUPS));
    check_counters();

    // Cut every free list with a wrong pointer
    // Both resets restart the counters and the fresh entries.
    info("free-list part");
    scoreboard_h.keep_events = 0;
    u_fast_cmd.period = 0;
    park_free_list(20);
    for (int group = 0; group < NUM_GROUPS; group++) cut_free_list(group);

    // Use up the fresh entries without triggers
    hits_mean = 40;
    wait_free_list_error(1200, waited);
    run_crossings(60);

    // Traffic with triggers goes on
    hits_mean = 8;
    u_fast_cmd.period = 10;
    run_crossings(300);
    drain_events();
    check_counters();
    read_counter(REG_UNCORRECTABLE, uncorrectable);
    read_counter(REG_LEAKED, leaked);
    info($sformatf("after the cuts: UNCORRECTABLE %0d LEAKED %0d", uncorrectable, leaked));
    check(uncorrectable == NUM_GROUPS, $sformatf(
          "UNCORRECTABLE reads %0d, expected %0d for word %0d of every group",
          uncorrectable,
          NUM_GROUPS,
          CUT_WORD
          ));
    check(leaked >= NUM_GROUPS, $sformatf("LEAKED reads %0d after %0d cuts", leaked, NUM_GROUPS));
    check(scoreboard_h.truncated_events == 1, $sformatf(
          "%0d events truncated, expected only the one of the walk error",
          scoreboard_h.truncated_events
          ));
  endtask

  // Cycles in which the cut group reports no free entry
  longint unsigned cut_group_empty_cycles = 0;

`ifndef TGR_STEER_PATH_PLACEHOLDER
  always @(posedge clk) begin
    if (rst_n && `TGR_FREE_COUNT(0) == 0) cut_group_empty_cycles++;
  end
`endif

  // Cut the free list of group 0 and load the other groups
  task automatic test_group_empty();
    /* verilator no_inline_task */
    localparam int CUT_GROUP = 0;
    int waited;
    longint lost_hits;
    longint late_hits;
    longint lost_at_cut;
    longint late_at_cut;
    park_free_list(20);
`ifdef TGR_LINK_PATH_PLACEHOLDER
    check(0, "link word path not set, the fault cannot be injected");
`endif
    cut_free_list(CUT_GROUP);

    // Use up the fresh entries so that group 0 loses its free list
    // Triggers wait for the cut. With walks running, the free list is read
    // long before the fresh entries run out, and the cut group keeps them.
    hits_mean = 40;
    wait_free_list_error(1200, waited);
    u_fast_cmd.period = 15;
    read_counter(REG_LOST_HITS, lost_at_cut);
    read_counter(REG_LATE_HITS, late_at_cut);
    info($sformatf("at the cut: %0d records lost for entries", lost_at_cut - late_at_cut));

    // Records queued for group 0 when its count fell may be dropped
    check(lost_at_cut - late_at_cut <= STREAM_DEPTH + 1, $sformatf(
          "%0d records lost for entries up to the cut, at most %0d may be queued for the cut group",
          lost_at_cut - late_at_cut,
          STREAM_DEPTH + 1
          ));

    // Load the instance while group 0 holds only what comes back
    info("40 hits per crossing with group 0 cut");
    cut_group_empty_cycles = 0;
    run_crossings(400);
    hits_mean = 8;
    run_crossings(100);
    drain_events();
    read_counter(REG_LOST_HITS, lost_hits);
    read_counter(REG_LATE_HITS, late_hits);
    info($sformatf(
         "after the cut: %0d records lost for entries, %0d missing in all, group %0d at zero free entries in %0d cycles",
         (lost_hits - late_hits) - (lost_at_cut - late_at_cut),
         scoreboard_h.model.tally.missing,
         CUT_GROUP,
         cut_group_empty_cycles
         ));
    check(lost_hits - late_hits == lost_at_cut - late_at_cut, $sformatf(
          "%0d records lost for entries while three groups had room",
          (lost_hits - late_hits) - (lost_at_cut - late_at_cut)
          ));
    // A record dropped at the cut shows as missing once its event arrives
    check(scoreboard_h.model.tally.missing <= lost_at_cut - late_at_cut, $sformatf(
          "%0d records missing from events, %0d lost for entries at the cut",
          scoreboard_h.model.tally.missing,
          lost_at_cut - late_at_cut
          ));
    check(scoreboard_h.truncated_events == 0, $sformatf(
          "%0d events truncated by the free-list cut", scoreboard_h.truncated_events));
    check_counters();
  endtask

  // Offer a record on every port in every cycle
  // Records are stamped with the current crossing and queued a few crossings
  // deep, so none is late at LATENCY 16.
  localparam int SATURATION_DEPTH = 16;
  localparam int RECORDS_PER_CROSSING = GRANTS * (CROSSING_CYCLES - 1);
  localparam int WAIT_BOUND = 4;

  bit saturating = 0;
  longint unsigned saturation_strobes = 0;
  longint unsigned saturation_cycles = 0;
  longint unsigned saturation_taken = 0;
  longint unsigned saturation_short = 0;
  longint unsigned saturation_idle_ports = 0;
  longint unsigned port_taken[NUM_PORTS];
  longint unsigned port_last[NUM_PORTS];
  int port_wait_worst[NUM_PORTS];
  longint unsigned taken_histogram[NUM_PORTS+1];

  function automatic rec_t port_record(int port, logic [BCID_W-1:0] stamp);
    rec_t rec;
    rec.addr = ADDR_W'(port * REGIONS_PER_PORT + int'(urange(0, REGIONS_PER_PORT - 1)));
    rec.hitmap = PIXELS'(urange(1, 255));
    rec.tot = draw_word();
    rec.stamp = stamp;
    return rec;
  endfunction

  // Count handshakes, then top the port queues up on every strobe
  always @(posedge clk) begin
    int taken;
    if (saturating) begin
      taken = $countones(cg_valid & cg_ready);
      saturation_cycles++;
      saturation_taken += taken;
      taken_histogram[taken]++;
      if (cg_valid != '1) saturation_idle_ports++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (cg_valid[p] && cg_ready[p]) begin
          if (port_taken[p] > 0 && int'(cycle - port_last[p]) > port_wait_worst[p]) begin
            port_wait_worst[p] = int'(cycle - port_last[p]);
          end
          port_taken[p]++;
          port_last[p] = cycle;
        end
      end
      if (fc_strobe) begin
        saturation_strobes++;
        if (saturation_taken < saturation_strobes * RECORDS_PER_CROSSING) saturation_short++;
      end
    end
    if (saturating && fc_strobe) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        while (u_matrix.directed[p].size() < SATURATION_DEPTH) begin
          u_matrix.directed[p].push_back(port_record(p, strobe_bcid));
        end
      end
    end
  end

  // Drive every port for a number of crossings at LATENCY 16
  task automatic saturate_ports(int count);
    /* verilator no_inline_task */
    hits_mean = 0;
    drain = 0;
    start_up(LAT_MIN, 1);
    u_fast_cmd.period = 20;
    run_crossings(40);
    foreach (port_taken[p]) begin
      port_taken[p] = 0;
      port_last[p] = 0;
      port_wait_worst[p] = 0;
    end
    foreach (taken_histogram[i]) taken_histogram[i] = 0;

    // Start on a strobe with the ingress empty
    @(posedge clk iff fc_strobe);
    @(negedge clk);
    saturating = 1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (u_matrix.directed[p].size() < SATURATION_DEPTH) begin
        u_matrix.directed[p].push_back(port_record(p, strobe_bcid));
      end
    end
    info($sformatf("every port offering for %0d crossings", count));
    run_crossings(count);
    @(negedge clk);
    saturating = 0;
    info($sformatf(
         "%0d records in %0d cycles (%.3f a cycle, %.1f a crossing), %0d crossings below %0d",
         saturation_taken,
         saturation_cycles,
         real'(saturation_taken) / real'(saturation_cycles),
         real'(saturation_taken) * CROSSING_CYCLES / real'(saturation_cycles),
         saturation_short,
         RECORDS_PER_CROSSING
         ));
    info($sformatf(
         "records taken a cycle: 0 %0d, 1 %0d, 2 %0d, 3 %0d, 4 %0d, 5 %0d, 6 %0d, 7 %0d, 8 %0d",
         taken_histogram[0],
         taken_histogram[1],
         taken_histogram[2],
         taken_histogram[3],
         taken_histogram[4],
         taken_histogram[5],
         taken_histogram[6],
         taken_histogram[7],
         taken_histogram[8]
         ));
    for (int p = 0; p < NUM_PORTS; p++) begin
      info($sformatf(
           "port %0d: %0d records, longest wait %0d cycles", p, port_taken[p], port_wait_worst[p]));
    end
    check(
        saturation_idle_ports == 0, $sformatf(
        "%0d cycles with a port not offering, the stimulus did not saturate", saturation_idle_ports
        ));
  endtask

  // Records taken a crossing with every port offering
  task automatic test_ingress_rate();
    /* verilator no_inline_task */
    saturate_ports(crossings > 0 ? crossings : 200);
    check(saturation_short == 0, $sformatf(
          "%0d crossings ended with fewer than %0d records a crossing taken since the start",
          saturation_short,
          RECORDS_PER_CROSSING
          ));
    check(saturation_taken >= saturation_strobes * RECORDS_PER_CROSSING, $sformatf(
          "%0d records taken in %0d crossings, expected at least %0d",
          saturation_taken,
          saturation_strobes,
          saturation_strobes * RECORDS_PER_CROSSING
          ));
    drain_events();
    check_counters();
  endtask

  // Longest wait of a port with every port offering
  task automatic test_ingress_fair();
    /* verilator no_inline_task */
    longint unsigned fewest;
    longint unsigned most;
    saturate_ports(crossings > 0 ? crossings : 200);
    fewest = port_taken[0];
    most   = port_taken[0];
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(port_taken[p] > 0, $sformatf("port %0d never served", p));
      check(port_wait_worst[p] <= WAIT_BOUND, $sformatf(
            "port %0d waited %0d cycles between handshakes, bound %0d",
            p,
            port_wait_worst[p],
            WAIT_BOUND
            ));
      if (port_taken[p] < fewest) fewest = port_taken[p];
      if (port_taken[p] > most) most = port_taken[p];
    end
    info($sformatf("records a port: %0d to %0d", fewest, most));
    drain_events();
    check_counters();
  endtask
  `include "tb_mixed.svh"
  `include "tb_capacity.svh"
  `include "tb_edges.svh"
  `include "tb_release.svh"
  `include "tb_resets.svh"
  `include "tb_service_reset.svh"
  `include "tb_fine.svh"
  `include "tb_hitmap.svh"

  // Pick the defaults of each test
  function automatic void set_defaults(string name);
    case (name)
      "smoke", "random_init": begin
        hits_mean = 3;
        drain = 4;
      end
      "random": begin
        trig_spacing = 20;
        stall_percent = 20;
        crossings = 3000;
      end
      "bcid_wrap": begin
        hits_mean = 6;
        drain = 32;
        trig_spacing = 8;
      end
      "core_reset", "apb_reset": begin
        hits_mean = 8;
        drain = 16;
        trig_spacing = 10;
      end
      "overlap_stall", "prbs": begin
        hits_mean = 8;
        drain = 8;
      end
      "latency_change": hits_mean = 8;
      "lane_efficiency": begin
        trig_spacing = 20;
        crossings = 3000;
      end
      "lane_efficiency_op": trig_spacing = 20;
      "lane_load": begin
        trig_spacing   = 24;
        service_frames = 0;
      end
      "hit_loss_12": crossings = 20000;
      "hit_loss_20": begin
        hits_mean = 20;
        crossings = 20000;
      end
      "buffer_full": begin
        hits_mean = 40;
        crossings = 1500;
      end
      "core_reset_random": begin
        hits_mean = 8;
        drain = 8;
        trig_spacing = 8;
      end
      "core_reset_sweep": begin
        hits_mean = 0;
        drain = 0;
      end
      "mixed": begin
        trig_spacing = 20;
        stall_percent = 10;
        crossings = 20000;
        empty_hitmap_percent = 2;
      end
      "hit_empty_hitmap": hits_mean = 0;
      "fine_gate_edges": hits_mean = 0;
      "fine_gate_full": hits_mean = 0;
      "fine_gate_boundary": hits_mean = 0;
      "fine_gate_empty": hits_mean = 0;
      "fine_gate_alone": hits_mean = 0;
      "fine_bcr_change": hits_mean = 4;
      "fine_packer": hits_mean = 0;
      "fine_overlap": hits_mean = 0;
      "fine_truncated": hits_mean = 0;
      "fine_core_reset": hits_mean = 4;
      "fine_apb_reset": hits_mean = 4;
      "fine_range": hits_mean = 0;
      "fine_gate_dense": hits_mean = 0;
      "fine_gate_credit": hits_mean = 0;
      "fine_gate_alternate": hits_mean = 0;
      "fine_gate_clear": hits_mean = 0;
      "fine_gate_saturate": hits_mean = 0;
      "fine_draw": begin
        trig_spacing = 24;
        drain = 16;
        crossings = 5000;
      end
      "fine_truncated_readable": hits_mean = 0;
      default: ;
    endcase
  endfunction

  initial begin
    void'($value$plusargs("test=%s", test_name));
    set_defaults(test_name);
    read_plusargs();
    model_h = new();
    scoreboard_h = new(model_h);
    scoreboard_h.monitor_allowed = 0;
    foreach (link_word_placeholder[g, e]) link_word_placeholder[g][e] = '0;
    info($sformatf(
         "seed %0d, hits %.1f, drain %0d, trigger spacing %0d, stall %0d %%",
         seed,
         hits_mean,
         drain,
         trig_spacing,
         stall_percent
         ));
    case (test_name)
      "smoke", "random_init": test_smoke();
      "random": test_random();
      "bcid_wrap": test_bcid_wrap();
      "core_reset": test_core_reset();
      "apb_reset": test_apb_reset();
      "overlap_stall": test_overlap_stall();
      "latency_change": test_latency_change();
      "lost_triggers": test_lost_triggers();
      "prbs": test_prbs();
      "reset_stalled": test_reset_stalled();
      "big_event_stall": test_big_event_stall();
      "link_error": test_link_error();
      "latency_target": test_latency_target();
      "close_edge": test_close_edge();
      "late_rule": test_late_rule();
      "lane_efficiency": test_lane_efficiency();
      "lane_efficiency_op": test_lane_efficiency_op();
      "lane_load": test_lane_efficiency_op(0);
      "latency_target_500": test_latency_target_500();
      "hit_loss_12", "hit_loss_20": test_hit_loss();
      "single_error": test_single_error();
      "counters_clear": test_counters_clear();
      "monitor": test_monitor();
      "cal_trigger": test_cal_trigger();
      "cal_refs": test_cal_refs();
      "ecr_l1id": test_ecr_l1id();
      "scrub": test_scrub();
      "flist_error": test_flist_error();
      "flist_phantom": test_flist_phantom();
      "buffer_full": test_buffer_full();
      "link_error_data": test_link_error_data();
      "group_empty": test_group_empty();
      "ingress_rate": test_ingress_rate();
      "ingress_fair": test_ingress_fair();
      "mixed": test_mixed();
      "buffer_capacity": test_buffer_capacity();
      "l1id_wrap": test_l1id_wrap();
      "lost_saturate": test_lost_saturate();
      "meet_record_pair": test_meet_record_pair();
      "meet_config_bcr": test_meet_config_bcr();
      "meet_bcr_schedule": test_meet_bcr_schedule();
      "meet_bcr_nested": test_meet_bcr_nested();
      "meet_readback_reset": test_meet_readback_reset();
      "cal_outside_window": test_cal_outside_window();
      "monitor_queue_full": test_monitor_queue_full();
      "counter_saturate": test_counter_saturate();
      "core_reset_bcid": test_core_reset_bcid();
      "core_reset_random": test_core_reset_random();
      "core_reset_sweep": test_core_reset_sweep();
      "apb_reset_queue": test_apb_reset_queue();
      "svc_reset_raw": test_svc_reset_raw();
      "svc_reset_offset": test_svc_reset_offset();
      "fine_gate_edges": test_fine_gate_edges();
      "fine_gate_full": test_fine_gate_full();
      "fine_gate_boundary": test_fine_gate_boundary();
      "fine_gate_empty": test_fine_gate_empty();
      "fine_gate_alone": test_fine_gate_alone();
      "fine_bcr_change": test_fine_bcr_change();
      "fine_packer": test_fine_packer();
      "fine_overlap": test_fine_overlap();
      "fine_truncated": test_fine_truncated();
      "fine_core_reset": test_fine_core_reset();
      "fine_apb_reset": test_fine_apb_reset();
      "fine_range": test_fine_range();
      "fine_gate_dense": test_fine_gate_dense();
      "fine_gate_credit": test_fine_gate_credit();
      "fine_gate_alternate": test_fine_gate_alternate();
      "fine_gate_clear": test_fine_gate_clear();
      "fine_gate_saturate": test_fine_gate_saturate();
      "fine_draw": test_fine_draw();
      "fine_truncated_readable": test_fine_truncated_readable();
      "hit_empty_hitmap": test_hit_empty_hitmap();
      default: check(0, $sformatf("unknown test %s", test_name));
    endcase
    end_test();
  end

endmodule
/* verilator lint_on IMPURE */
