// Transaction-level reference model

package tb_model_pkg;

  import tgr_pkg::*;
  import tb_pkg::*;

  typedef enum int {
    MUST_SERVE,
    MUST_SKIP,
    MAY_SKIP
  } verdict_e;

  // Expected event of one trigger
  class tb_trigger;
    int unsigned index;
    logic [TAG_W-1:0] tag;
    logic [BCID_W-1:0] bcid;
    bit bcid_known;
    logic [L1ID_W-1:0] l1id;
    bit l1id_known;
    int window;
    longint first_seq;
    longint last_seq;
    verdict_e verdict;
    bit may_lose;
    bit received;
    bit closed;
    bit is_cal;
    fine_cfg_t fine;
    longint unsigned strobe_cycle;
    longint unsigned close_cycle;
  endclass

  // Expected readback frame
  typedef struct {
    logic [15:0] addr;
    logic [31:0] value;
    bit value_known;
    bit may_lose;
    bit before_reset;
    longint unsigned clears_at;
  } readback_t;

  // Served event as received, for the reads of broken link words
  typedef struct {
    longint first_seq;
    longint last_seq;
    longint unsigned trailer_cycle;
    bit truncated;
  } served_event_t;

  // Service frames the lane can hold beyond the queue
  localparam int LANE_FRAMES_PACED = 1;
  localparam int LANE_FRAMES_RAW = 2;
  localparam int LANE_FRAMES_UNKNOWN = -1;

  // Tallies since the last counter clear
  typedef struct {
    longint unsigned records_taken;
    longint unsigned late_hits;
    longint unsigned no_entry;
    longint unsigned events;
    longint unsigned skipped;
    longint unsigned trig_lost;
    longint unsigned truncated;
    longint unsigned missing;
    longint unsigned dropped_events;
    longint unsigned dropped_skips;
    longint unsigned corrected_events;
    longint unsigned single_flips;
    longint unsigned double_flips;
    longint unsigned gated_hits;
    longint unsigned gated_short;
    longint unsigned gated_extra;
  } tally_t;

  // Cover points seen by the model
  typedef struct {
    longint unsigned stored_at_close;
    longint unsigned late_after_close;
    longint unsigned late_unsynced;
    longint unsigned late_unresolved;
    longint unsigned older_epoch;
    longint unsigned skip_unsynced;
    longint unsigned skip_closed;
    longint unsigned old_schedule;
    longint unsigned cal_with_trig;
    longint unsigned cal_on_fire;
    longint unsigned ecr_on_fire;
    longint unsigned cal_ignored;
    longint unsigned capacity_skip;
    longint unsigned lost;
    longint unsigned close_bcr_pairs;
    longint unsigned ecr_next_to_trig;
    longint unsigned readbacks_refused;
    longint unsigned frames_cut_at_reset;
    longint unsigned frames_kept_at_reset;
    longint unsigned frames_after_reset;
    longint unsigned raw_pairs_after_reset;
    longint unsigned bcr_in_old_schedule;
    longint unsigned most_refs;
    longint unsigned fine_events;
    longint unsigned gate_events;
    longint unsigned skipped_with_flags;
    longint unsigned gated_seen;
    longint unsigned all_gated_events;
    longint unsigned fine_edge_hits;
    longint unsigned gate_edge_hits;
    longint unsigned gate_past_window;
    longint unsigned fine_changes_in_flight;
  } points_t;

  class tb_model;

    // Programmed registers
    int prog_latency;
    int prog_window;
    int prog_cal_delay;
    int prog_cal_tag;
    logic [31:0] prog_lane_ctrl;
    int prog_mon_period;
    fine_cfg_t prog_fine;

    // Crossing state
    bit synced;
    longint seq;
    int bcid;
    bit bcid_known;
    longint epoch_start[$];
    longint close_ptr;
    int act_latency;
    int act_window;
    fine_cfg_t act_fine;
    int old_age;
    int old_left;
    logic [L1ID_W-1:0] l1id;
    bit l1id_known;
    bit cal_armed;
    longint cal_fire_seq;
    logic [TAG_W-1:0] cal_tag_armed;
    longint unsigned sync_change_cycle;
    longint last_bcr_seq = -1;
    logic [2:0] last_cmd = FC_NOP;

    // Stored records per crossing
    rec_t store[longint][$];

    // Possibly served triggers covering each crossing
    int refs[longint];

    // Triggers whose event has not been received
    tb_trigger pending[$];
    tb_trigger served_history[$];
    int unsigned trigger_count;

    readback_t readbacks[$];
    tally_t tally;
    points_t points;
    longint taken_now[$];
    longint unsigned taken_now_cycle;
    longint unsigned last_close_cycle;
    longint last_close_from;
    longint unsigned stored_total;
    longint unsigned late_total;

    // Entries held by stored records
    // A record holds its entry until its crossing has closed and no possibly
    // served trigger covers it. The specification gives no time for a list
    // to return, so a test turns predict_entries on only while no list
    // returns. A record that then finds every entry held is dropped.
    bit predict_entries;
    longint entries_held;
    longint unsigned entries_released;

    // Link words flipped through the backdoor since the last core reset
    int single_flips;
    int double_flips;

    // Counts from before the last counter clear that may land after it
    longint unsigned late_slack;
    longint unsigned events_slack;
    longint unsigned skipped_slack;
    longint unsigned truncated_slack;
    longint unsigned lost_slack;
    longint unsigned clears;

    // Cycle C, the last cycle in which the counters were cleared
    longint unsigned zero_cycle;

    // Newest crossing of a possibly served trigger, now and at cycle C
    longint served_reach = -1;
    longint clear_reach = -1;

    // Served events received and the crossings of noted broken link words
    // A noted word is the only broken word of its list and not the link of
    // the list's last entry. words_noted says that every uncorrectable word
    // since the last core reset was noted.
    served_event_t served_log[$];
    longint broken_crossings[$];
    bit words_noted;

    // Monitor frames may still be queued after monitoring was turned off
    bit monitor_lingering;

    // Frames from before the last register-file reset
    // Every frame queued in the first cycle of the reset (R) becomes old.
    // lane_frames is set by the testbench to the most old frames that the
    // mode in force lets through, and -1 means any number. An old frame
    // counts against it only when it was taken on the lane after R. With
    // lane_watched set, the testbench reports the lane offers of R + 1 and
    // R + 2 through lane_offer, which settle the count.
    int lane_frames = LANE_FRAMES_PACED;
    bit lane_raw;
    bit lane_watched;
    longint unsigned apb_reset_cycle;
    longint unsigned reset_cycle;
    bit reset_raw;
    int reset_bound;
    int reset_sent;
    bit reset_open;
    bit reset_due;
    logic [7:0] held_kind;
    logic [15:0] held_addr;
    logic [31:0] held_value;
    longint unsigned resets_with_held_frame;
    bit monitor_before_reset;

    function new();
      apb_reset();
      core_reset();
      tally  = '{default: 0};
      points = '{default: 0};
    endfunction

    // Register-file reset
    function void apb_reset();
      prog_latency = LAT_RESET;
      prog_window = WIN_RESET;
      prog_cal_delay = 100;
      prog_cal_tag = 0;
      prog_lane_ctrl = 0;
      prog_mon_period = 1024;
      prog_fine = FINE_RESET;
      clear_counters();
      cut_service_queue();
      monitor_lingering = 0;
      monitor_before_reset = 1;
    endfunction

    // Mark the queued frames as old in the first cycle of a reset
    // Nothing is queued during the reset, so the later cycles of a long
    // pulse change nothing.
    function void cut_service_queue();
      bit later_cycle;
      later_cycle = apb_reset_cycle + 1 == cycle;
      apb_reset_cycle = cycle;
      if (later_cycle) return;
      reset_cycle = cycle;
      reset_raw   = lane_raw;
      reset_bound = lane_frames;
      reset_sent  = 0;
      reset_open  = 1;
      reset_due   = 0;
      foreach (readbacks[i]) begin
        if (!readbacks[i].before_reset) points.frames_kept_at_reset++;
        readbacks[i].before_reset = 1;
      end
    endfunction

    // Settle the old frames from the lane offers after the reset
    // In normal mode the frame offered in R + 1 or R + 2 is the one old frame
    // still sent, and in raw mode none is sent when nothing is offered in
    // R + 1.
    function void lane_offer(bit valid, bit service, logic [7:0] kind, logic [15:0] addr,
                             logic [31:0] value);
      if (!lane_watched || !reset_open) return;
      if (reset_raw) begin
        if (cycle == reset_cycle + 1 && !valid) end_frames_before_reset();
        return;
      end
      if (cycle != reset_cycle + 1 && cycle != reset_cycle + 2) return;
      if (valid && service && !reset_due && reset_sent == 0) begin
        reset_due  = 1;
        held_kind  = kind;
        held_addr  = addr;
        held_value = value;
        resets_with_held_frame++;
      end
      if (cycle == reset_cycle + 2 && !reset_due && reset_sent == 0) end_frames_before_reset();
    endfunction

    // Count an old frame taken after the reset; returns 0 when more arrive than the rule lets through
    function bit take_frame_before_reset();
      if (!reset_open) return 0;
      points.frames_after_reset++;
      reset_sent++;
      reset_due = 0;
      if (reset_bound >= 0 && reset_sent > reset_bound) return 0;
      if (reset_raw && reset_sent == 2) points.raw_pairs_after_reset++;

      // A watched lane has let through every old frame it held
      if (lane_watched && reset_sent == reset_bound) end_frames_before_reset();
      return 1;
    endfunction

    // Whether an old frame is the one the lane offered after the reset
    function bit held_frame_is(logic [7:0] kind, logic [15:0] addr, logic [31:0] value);
      return !reset_due || (held_kind == kind && held_addr == addr && held_value == value);
    endfunction

    // Drop the old frames once none can still arrive
    function void end_frames_before_reset();
      readback_t kept[$];
      reset_open = 0;
      reset_due  = 0;
      foreach (readbacks[i]) begin
        if (!readbacks[i].before_reset) kept.push_back(readbacks[i]);
      end
      points.frames_cut_at_reset += readbacks.size() - kept.size();
      readbacks = kept;
    endfunction

    // Core reset
    function void core_reset();
      if (synced) sync_change_cycle = cycle;
      synced = 0;
      bcid = 0;
      bcid_known = 1;
      l1id = 0;
      l1id_known = 1;
      epoch_start.delete();
      close_ptr = seq + 1;
      act_latency = prog_latency;
      act_window = prog_window;
      act_fine = prog_fine;
      old_age = act_latency + act_window - 1;
      old_left = 0;
      cal_armed = 0;
      single_flips = 0;
      double_flips = 0;
      broken_crossings.delete();
      words_noted = 0;

      // The lane loses the frames it had already taken, two in raw mode
      foreach (readbacks[i]) begin
        if (i > int'(lane_raw)) break;
        readbacks[i].may_lose = 1;
      end
      reset_due = 0;

      // A walk cut by the reset may have counted some of its gated hits
      foreach (pending[i]) begin
        if (pending[i].verdict != MUST_SKIP) tally.gated_extra += gated_in_window(pending[i]);
      end
      store.delete();
      entries_held = 0;
      refs.delete();
      foreach (pending[i]) begin
        tally.dropped_events++;
        if (pending[i].verdict != MUST_SERVE) tally.dropped_skips++;
      end
      pending.delete();
      served_history.delete();
    endfunction

    function void clear_counters();
      tally = '{default: 0};
      tally.single_flips = single_flips;
      tally.double_flips = double_flips;
      clears++;
      zero_cycle  = cycle;
      clear_reach = served_reach;
    endfunction

    // Note broken link words in the lists of one crossing
    function void note_broken_words(longint crossing, int count);
      repeat (count) broken_crossings.push_back(crossing);
      words_noted = 1;
    endfunction

    // Truncated events since cycle C that each need a broken word of their own
    // A truncated event needs a broken word in a crossing of its window that
    // a walk reached. When no trigger struck by cycle C covers that crossing,
    // the first read of the word came after C and was counted. Events whose
    // windows share no crossing need different words, so the largest such set
    // bounds UNCORRECTABLE from below.
    function longint uncorrectable_low();
      served_event_t chosen[$];
      longint reach;
      longint count;
      foreach (served_log[i]) begin
        if (served_log[i].truncated && served_log[i].first_seq > clear_reach) begin
          chosen.push_back(served_log[i]);
        end
      end
      chosen.sort(item) with (item.last_seq);
      reach = -1;
      count = 0;
      foreach (chosen[i]) begin
        if (chosen[i].first_seq > reach) begin
          count++;
          reach = chosen[i].last_seq;
        end
      end
      return count;
    endfunction

    // Range of UNCORRECTABLE from the noted broken words
    // Each word is read at least once when a served event after cycle C
    // reaches it first, and at most once by each served event whose window
    // covers its crossing. Events received up to lag cycles before C can
    // still land a count after it.
    function void uncorrectable_range(longint unsigned lag, output longint low,
                                      output longint high);
      bit reached;
      low  = 0;
      high = 0;
      foreach (broken_crossings[w]) begin
        reached = 0;
        foreach (served_log[i]) begin
          if (served_log[i].first_seq > broken_crossings[w] ||
              served_log[i].last_seq < broken_crossings[w]) continue;
          if (served_log[i].trailer_cycle + lag >= zero_cycle) high++;
          if (served_log[i].trailer_cycle > zero_cycle && broken_crossings[w] > clear_reach) begin
            reached = 1;
          end
        end
        foreach (pending[i]) begin
          if (pending[i].verdict != MUST_SKIP && pending[i].first_seq <= broken_crossings[w] &&
              pending[i].last_seq >= broken_crossings[w]) high++;
        end
        if (reached) low++;
      end
    endfunction

    // Note a link word flipped through the backdoor
    function void link_flip(int bits);
      if (bits == 1) begin
        single_flips++;
        tally.single_flips++;
      end else begin
        double_flips++;
        tally.double_flips++;
      end
    endfunction

    // Readback frames that must still arrive
    function int readbacks_due();
      int count;
      count = 0;
      foreach (readbacks[i]) begin
        if (!readbacks[i].may_lose && !readbacks[i].before_reset) count++;
      end
      return count;
    endfunction

    // Readback frames queued since the last register-file reset
    function int frames_since_reset();
      int count;
      count = 0;
      foreach (readbacks[i]) begin
        if (!readbacks[i].before_reset) count++;
      end
      return count;
    endfunction

    // Stored records of a trigger's window that its gate removes
    function int gated_in_window(tb_trigger trig);
      int count;
      count = 0;
      if (!trig.fine.gate) return 0;
      for (longint c = trig.first_seq; c <= trig.last_seq; c++) begin
        if (store.exists(c)) begin
          foreach (store[c][i]) begin
            if (!gate_passes(trig.fine, int'(c - trig.first_seq), store[c][i].fine)) count++;
          end
        end
      end
      return count;
    endfunction

    // Gated hits that events in flight may already have counted
    function longint unsigned gated_in_flight();
      longint unsigned count;
      count = 0;
      foreach (pending[i]) begin
        if (pending[i].verdict != MUST_SKIP) count += longint'(gated_in_window(pending[i]));
      end
      return count;
    endfunction

    // Find the BCID of a tracked crossing
    function bit crossing_bcid(longint crossing, output int value);
      value = 0;
      foreach (epoch_start[i]) begin
        if (crossing >= epoch_start[i]) begin
          value = int'((crossing - epoch_start[i]) % BCID_SPAN);
          return 1;
        end
      end
      return 0;
    endfunction

    // Convert a stamp to a crossing, -1 when unresolved
    function longint resolve(logic [BCID_W-1:0] stamp);
      longint epoch_end;
      longint length;
      int last_bcid;
      foreach (epoch_start[i]) begin
        epoch_end = (i == 0) ? seq : epoch_start[i-1] - 1;
        length = epoch_end - epoch_start[i] + 1;
        last_bcid = int'((epoch_end - epoch_start[i]) % BCID_SPAN);
        if (length >= BCID_SPAN || int'(stamp) <= last_bcid) begin
          if (i > 0) points.older_epoch++;
          return epoch_end - ((last_bcid - int'(stamp) + BCID_SPAN) % BCID_SPAN);
        end
      end
      return -1;
    endfunction

    // Judge a record taken this cycle
    function void take_record(rec_t rec);
      longint crossing;
      tally.records_taken++;
      crossing = synced ? resolve(rec.stamp) : -1;
      if (!synced) points.late_unsynced++;
      else if (crossing < 0) points.late_unresolved++;
      else if (crossing >= last_close_from && crossing < close_ptr && cycle == last_close_cycle + 1) begin
        points.late_after_close++;
      end
      if (taken_now_cycle != cycle) taken_now.delete();
      taken_now_cycle = cycle;
      taken_now.push_back(crossing);
      if (crossing < 0 || crossing < close_ptr) begin
        tally.late_hits++;
        late_total++;
      end else if (predict_entries && entries_held >= longint'(BUFFER_ENTRIES)) begin
        tally.no_entry++;
      end else begin
        store[crossing].push_back(rec);
        stored_total++;
        entries_held++;
      end
    endfunction

    // Row and credit bounds of the admission rules
    function verdict_e capacity(longint first, longint last);
      int in_flight;
      int rows;
      longint newest;
      in_flight = 0;
      foreach (pending[i]) begin
        if (pending[i].verdict != MUST_SKIP) in_flight++;
      end
      if (in_flight >= TQ_DEPTH) return MAY_SKIP;
      while (served_history.size() > 0 && served_history[0].received) begin
        void'(served_history.pop_front());
      end
      rows   = 0;
      newest = -1;
      foreach (served_history[i]) begin
        for (longint c = served_history[i].first_seq; c <= served_history[i].last_seq; c++) begin
          if (c > newest) begin
            rows++;
            newest = c;
          end
        end
      end
      for (longint c = first; c <= last; c++) begin
        if (c > newest) begin
          rows++;
          newest = c;
        end
      end
      if (rows > HELD_ROWS) return MAY_SKIP;
      return MUST_SERVE;
    endfunction

    // Admit one trigger
    function void trigger(logic [TAG_W-1:0] tag, bit is_cal);
      tb_trigger trig;
      int value;
      int waiting_skips;
      longint oldest;
      trig = new();
      trig.index = trigger_count++;
      trig.tag = tag;
      trig.is_cal = is_cal;
      trig.window = act_window;
      trig.first_seq = seq - act_latency - act_window + 1;
      trig.last_seq = seq - act_latency;
      trig.l1id = l1id;
      trig.l1id_known = l1id_known;
      trig.fine = act_fine;
      trig.strobe_cycle = cycle;
      l1id = l1id + 1'b1;

      // Pick the header BCID
      if (synced && crossing_bcid(trig.last_seq, value)) begin
        trig.bcid = value[BCID_W-1:0];
        trig.bcid_known = 1;
      end else begin
        trig.bcid = BCID_W'((bcid - act_latency + 2 * BCID_SPAN) % BCID_SPAN);
        trig.bcid_known = bcid_known;
      end

      // Decide served or skipped
      oldest = (epoch_start.size() > 0) ? epoch_start[$] : seq + 1;
      if (!synced || trig.first_seq < close_ptr || trig.first_seq < oldest) begin
        trig.verdict = MUST_SKIP;
        if (!synced) points.skip_unsynced++;
        else if (trig.first_seq < close_ptr) points.skip_closed++;
      end else begin
        trig.verdict = capacity(trig.first_seq, trig.last_seq);
      end
      waiting_skips = 0;
      foreach (pending[i]) begin
        if (pending[i].verdict != MUST_SERVE) waiting_skips++;
      end
      if (trig.verdict == MUST_SKIP) begin
        trig.closed = 1;
        trig.close_cycle = cycle;
      end
      trig.may_lose = trig.verdict != MUST_SERVE && waiting_skips >= SKIP_DEPTH;
      pending.push_back(trig);
      if (trig.verdict != MUST_SKIP) begin
        if (trig.last_seq > served_reach) served_reach = trig.last_seq;
        served_history.push_back(trig);
        count_refs(trig);
      end
    endfunction

    // Count the triggers that may hold a crossing
    function void count_refs(tb_trigger trig);
      for (longint c = trig.first_seq; c <= trig.last_seq; c++) begin
        if (refs.exists(c)) refs[c]++;
        else refs[c] = 1;
        if (refs[c] > points.most_refs) begin
          points.most_refs = refs[c];
          if (verbose) begin
            info($sformatf(
                 "crossing %0d covered by %0d possibly served triggers, the last one with LATENCY %0d WINDOW %0d",
                 c,
                 refs[c],
                 act_latency,
                 act_window
                 ));
          end
        end
      end
      while (refs.num() > 0) begin
        longint first;
        void'(refs.first(first));
        if (first >= close_ptr - 2 * LAT_MAX) break;
        refs.delete(first);
      end
    endfunction

    // Close every crossing below a bound
    function void close_below(longint bound);
      if (bound <= close_ptr) return;
      if (taken_now_cycle == cycle) begin
        foreach (taken_now[i]) begin
          if (taken_now[i] >= close_ptr && taken_now[i] < bound) points.stored_at_close++;
        end
      end
      last_close_cycle = cycle;
      last_close_from = close_ptr;
      close_ptr = bound;
      foreach (pending[i]) begin
        if (!pending[i].closed && pending[i].last_seq < close_ptr) begin
          pending[i].closed = 1;
          pending[i].close_cycle = cycle;
        end
      end
    endfunction

    // Drop records no event can use any more
    function void prune();
      longint keep;
      keep = close_ptr;
      foreach (pending[i]) begin
        if (pending[i].verdict != MUST_SKIP && pending[i].first_seq < keep) begin
          keep = pending[i].first_seq;
        end
      end
      while (store.num() > 0) begin
        longint first;
        void'(store.first(first));
        if (first >= keep) break;
        entries_held -= longint'(store[first].size());
        entries_released += longint'(store[first].size());
        store.delete(first);
      end
    endfunction

    // Apply one strobe
    function void strobe(logic [2:0] cmd, logic [TAG_W-1:0] tag);
      int close_age;
      int new_latency;
      int new_window;
      int before_age;
      bit was_armed;
      seq++;

      // Advance the crossing counters
      if (cmd == FC_BCR) begin
        if (last_bcr_seq >= 0 && seq - last_bcr_seq <= 20) points.close_bcr_pairs++;
        last_bcr_seq = seq;
        bcid = 0;
        bcid_known = 1;
        new_latency = prog_latency;
        new_window = prog_window;

        // Keep the smaller close age of the values before this BCR and of a
        // running old schedule, for the longer of the two spans
        if (synced) begin
          before_age = act_latency + act_window - 1;
          if (old_left > 0 && old_age != before_age) points.bcr_in_old_schedule++;
          if (old_left == 0 || before_age < old_age) old_age = before_age;
          if (act_window - 1 > old_left) old_left = act_window - 1;
        end
        act_latency = new_latency;
        act_window  = new_window;
        if (act_fine != prog_fine && pending.size() > 0) points.fine_changes_in_flight++;
        act_fine = prog_fine;
        if (!synced) begin
          synced = 1;
          sync_change_cycle = cycle;
          close_ptr = seq;
          epoch_start.delete();
        end
        epoch_start.push_front(seq);
        if (epoch_start.size() > EPOCHS) void'(epoch_start.pop_back());
      end else begin
        bcid = (bcid + 1) % BCID_SPAN;
      end

      if (cmd == FC_ECR) begin
        l1id = 0;
        l1id_known = 1;
      end

      // Note ECR and TRIG on neighbouring strobes
      if ((cmd == FC_ECR && last_cmd == FC_TRIG) || (cmd == FC_TRIG && last_cmd == FC_ECR)) begin
        points.ecr_next_to_trig++;
      end
      last_cmd  = cmd;

      // Take the triggers of this strobe
      // A CAL on the firing strobe still sees the trigger armed, so sample
      // the armed state before the calibration trigger fires.
      was_armed = cal_armed;
      if (cmd == FC_TRIG) trigger(tag, 0);
      if (cal_armed && seq == cal_fire_seq) begin
        if (cmd == FC_TRIG) points.cal_with_trig++;
        if (cmd == FC_CAL) points.cal_on_fire++;
        if (cmd == FC_ECR) points.ecr_on_fire++;
        cal_armed = 0;
        trigger(cal_tag_armed, 1);
      end
      if (cmd == FC_CAL && was_armed) points.cal_ignored++;
      if (cmd == FC_CAL && !was_armed) begin
        cal_armed = 1;
        cal_fire_seq = seq + prog_cal_delay;
        cal_tag_armed = TAG_W'(prog_cal_tag);
      end

      // Close old crossings
      if (synced) begin
        if (old_left > 0) begin
          close_age = old_age;
          if (close_age != act_latency + act_window - 1) points.old_schedule++;
          old_left--;
        end else begin
          close_age = act_latency + act_window - 1;
        end
        close_below(seq - close_age + 1);
      end
      prune();
    endfunction

    // Registers the model can predict
    function bit readable(logic [31:0] addr);
      case (addr)
        REG_ID, REG_STATUS, REG_LATENCY, REG_WINDOW, REG_CAL_DELAY, REG_CAL_TAG, REG_LANE_CTRL,
        REG_MON_PERIOD, REG_FINE_CTRL, REG_GATE_START, REG_GATE_LENGTH, REG_LOST_HITS,
        REG_LATE_HITS, REG_TRIG_LOST, REG_SKIPPED, REG_EVENTS, REG_CORRECTED, REG_UNCORRECTABLE,
        REG_LEAKED, REG_TRUNCATED, REG_SCRUBBED, REG_GATED_HITS:
        return 1;
        default: return 0;
      endcase
    endfunction

    // Expected read value, with a mask of the bits the model knows
    function bit read_value(logic [11:0] addr, output logic [31:0] value, output logic [31:0] mask);
      value = 0;
      mask  = '1;
      case (addr)
        REG_ID: value = ID_VALUE;
        REG_STATUS: begin
          value = {29'd0, 1'b0, 1'b0, synced};
          mask  = 32'hFFFF_FFF8;
          if (cycle - sync_change_cycle > 8) mask[0] = 1'b1;
          if (!allow_truncation && tally.double_flips == 0) mask[1] = 1'b1;
        end
        REG_LATENCY: value = prog_latency;
        REG_WINDOW: value = prog_window;
        REG_CAL_DELAY: value = prog_cal_delay;
        REG_CAL_TAG: value = prog_cal_tag;
        REG_LANE_CTRL: value = prog_lane_ctrl;
        REG_MON_PERIOD: value = prog_mon_period;
        REG_FINE_CTRL: value = {30'd0, prog_fine.gate, prog_fine.send};
        REG_GATE_START: value = 32'(prog_fine.start);
        REG_GATE_LENGTH: value = 32'(prog_fine.length);
        REG_READBACK, REG_COUNTER_CLEAR: value = 0;
        REG_LOST_HITS, REG_LATE_HITS, REG_TRIG_LOST, REG_SKIPPED, REG_EVENTS, REG_CORRECTED,
        REG_UNCORRECTABLE, REG_LEAKED, REG_TRUNCATED, REG_SCRUBBED, REG_GATED_HITS:
        mask = 0;
        default: return 0;
      endcase
      return 1;
    endfunction

    // Expected error of a read
    function bit read_error(logic [11:0] addr);
      logic [31:0] value;
      logic [31:0] mask;
      return !read_value(addr, value, mask);
    endfunction

    // Apply a write and check the response; returns 1 when the response was expected
    function bit write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe_bits,
                       bit seen_error);
      bit ok;
      bit either;
      readback_t frame;
      logic [31:0] mask;
      ok = strobe_bits == 4'hF;
      either = 0;
      case (addr)
        REG_LATENCY: ok &= data >= LAT_MIN && data <= LAT_MAX;
        REG_WINDOW: ok &= data >= 1 && data <= WIN_MAX;
        REG_CAL_DELAY: ok &= data >= 1 && data <= 511;
        REG_CAL_TAG: ok &= data <= 31;
        REG_LANE_CTRL: ok &= data[31:2] == 0;
        REG_MON_PERIOD: ok &= data >= 32 && data <= 65535;
        REG_FINE_CTRL: ok &= data[31:2] == 0;
        REG_GATE_START: ok &= data <= GATE_START_MAX;
        REG_GATE_LENGTH: ok &= data >= GATE_LENGTH_MIN && data <= GATE_LENGTH_MAX;
        REG_COUNTER_CLEAR: ok &= data == 1;
        REG_READBACK: begin
          ok &= data[31:12] == 0 && readable(data);

          // A full queue can only be told apart from the lane side
          either = ok && (frames_since_reset() >= 4 || prog_lane_ctrl[1] || monitor_lingering);
        end
        default: ok = 0;
      endcase
      if (!ok) return seen_error;
      if (seen_error && addr == REG_READBACK && frames_since_reset() >= 4) begin
        points.readbacks_refused++;
      end
      if (seen_error) return either;

      // Commit the write
      case (addr)
        REG_LATENCY: prog_latency = data;
        REG_WINDOW: prog_window = data;
        REG_CAL_DELAY: prog_cal_delay = data;
        REG_CAL_TAG: prog_cal_tag = data;
        REG_LANE_CTRL: begin
          prog_lane_ctrl = data;
          if (data[1]) monitor_before_reset = 0;
        end
        REG_MON_PERIOD: prog_mon_period = data;
        REG_FINE_CTRL: begin
          prog_fine.send = data[0];
          prog_fine.gate = data[1];
        end
        REG_GATE_START: prog_fine.start = TIME_W'(data);
        REG_GATE_LENGTH: prog_fine.length = GATE_W'(data);
        REG_COUNTER_CLEAR: clear_counters();
        REG_READBACK: begin
          frame.addr = data[15:0];
          frame.value_known = read_value(data[11:0], frame.value, mask) && mask == '1;
          frame.may_lose = 0;
          frame.before_reset = 0;
          frame.clears_at = clears;
          readbacks.push_back(frame);
          if (verbose)
            info($sformatf(
                 "READBACK of 0x%03h queued, %0d frames expected", frame.addr, readbacks.size()));
        end
        default: ;
      endcase
      return 1;
    endfunction

    // Event data the lane should be sending
    function bit data_waiting();
      foreach (pending[i]) begin
        if (pending[i].closed && cycle - pending[i].close_cycle >= WAIT_AFTER_CLOSE) return 1;
      end
      return 0;
    endfunction

    function bit events_due();
      foreach (pending[i]) begin
        if (pending[i].closed) return 1;
      end
      return 0;
    endfunction

  endclass

endpackage
