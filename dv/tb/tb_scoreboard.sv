// Event scoreboard

package tb_scoreboard_pkg;

  import tgr_pkg::*;
  import tb_pkg::*;
  import tb_model_pkg::*;

  class tb_scoreboard;

    tb_model model;
    int header_latency_worst;
    longint unsigned served_events;
    longint unsigned hits_received;
    longint unsigned monitor_frames;
    longint unsigned readback_frames;
    bit monitor_allowed;

    // Readable registers seen in readback frames since the last full set
    localparam int READABLE_COUNT = 22;
    bit read_back[logic [15:0]];
    longint unsigned all_read_back;

    // Logs kept for directed tests
    typedef struct {
      logic [15:0] addr;
      logic [31:0] value;
      longint unsigned cycle;
    } service_seen_t;

    bit keep_events;
    tb_lane_event event_log[$];
    service_seen_t monitor_log[$];
    service_seen_t readback_log[$];
    longint unsigned corrected_events;
    longint unsigned truncated_events;

    // Monitor frame state since the last counter clear
    longint unsigned seen_clears;
    int stale_frames;
    logic [31:0] monitor_last[logic [15:0]];
    longint unsigned bounded_frames;
    longint unsigned missing_total;

    // Events of the last few hundred cycles
    typedef struct {
      longint unsigned cycle;
      bit skipped;
      bit truncated;
      int lost;
    } recent_t;

    recent_t recent[$];

    function new(tb_model model);
      this.model = model;
      header_latency_worst = 0;
    endfunction

    // Looser outcomes while flipped link words may be read
    function bit loss_allowed();
      return allow_entry_loss || model.double_flips > 0;
    endfunction

    function bit truncation_allowed();
      return allow_truncation || model.double_flips > 0;
    endfunction

    function bit corrected_allowed();
      return allow_corrected || model.single_flips > 0;
    endfunction

    function bit same_trigger(tb_trigger trig, tb_lane_event event_seen);
      if (trig.tag != event_seen.tag) return 0;
      if (trig.l1id_known && trig.l1id != event_seen.l1id) return 0;
      return 1;
    endfunction

    // Compare the hits of a served event as sets per offset; returns the hits gated
    function int compare_hits(tb_trigger trig, tb_lane_event event_seen);
      int expected[hit_key_t];
      int extra;
      int missing;
      int gated;
      int offset;
      int time_value;
      hit_key_t key;
      rec_t rec;

      // Keep the records that the event's gate lets through
      gated = 0;
      for (longint c = trig.first_seq; c <= trig.last_seq; c++) begin
        if (model.store.exists(c)) begin
          foreach (model.store[c][i]) begin
            rec = model.store[c][i];
            offset = int'(c - trig.first_seq);
            if (!gate_passes(trig.fine, offset, rec.fine)) begin
              gated++;
              continue;
            end
            time_value = hit_time(offset, rec.fine);
            if (trig.fine.gate && (time_value == int'(trig.fine.start) ||
                                   time_value == int'(trig.fine.start + trig.fine.length) - 1)) begin
              model.points.gate_edge_hits++;
            end
            if (trig.fine.send && (rec.fine == 0 || rec.fine == FINE_W'(FINE_MAX))) begin
              model.points.fine_edge_hits++;
            end
            key = make_key(offset, rec, trig.fine.send);
            if (expected.exists(key)) expected[key]++;
            else expected[key] = 1;
          end
        end
      end
      check(trig.last_seq < model.close_ptr, $sformatf(
            "event L1ID %0d left before its window closed", event_seen.l1id));

      // Take away every hit seen
      extra = 0;
      foreach (event_seen.hits[i]) begin
        key = event_seen.hits[i];
        if (expected.exists(key) && expected[key] > 0) begin
          expected[key]--;
        end else begin
          if (extra < 4) begin
            info($sformatf("unexpected hit in event L1ID %0d: %s", event_seen.l1id, key_text(key)));
          end
          extra++;
        end
      end
      missing = 0;
      foreach (expected[k]) begin
        if (expected[k] > 0 && missing < 4 && !loss_allowed() && !event_seen.truncated) begin
          info($sformatf("missing hit in event L1ID %0d: %s", event_seen.l1id, key_text(k)));
        end
        missing += expected[k];
      end
      check(extra == 0, $sformatf("event L1ID %0d has %0d unexpected hits", event_seen.l1id, extra
            ));
      if (event_seen.truncated) begin
        check(truncation_allowed(), $sformatf("event L1ID %0d truncated", event_seen.l1id));
      end else if (loss_allowed()) begin
        model.tally.missing += missing;
        missing_total += missing;
      end else begin
        check(missing == 0, $sformatf(
              "event L1ID %0d misses %0d of its hits", event_seen.l1id, missing));
      end
      return gated;
    endfunction

    // Match one event from the lane against the trigger stream
    function void on_event(tb_lane_event event_seen);
      int found;
      int lost;
      int latency;
      int gated;
      tb_trigger trig;
      if (model.pending.size() == 0) begin
        check(0, $sformatf(
              "event tag %0d L1ID %0d with no trigger pending", event_seen.tag, event_seen.l1id));
        return;
      end

      // Find the trigger and count the ones lost before it
      // Tag and L1ID can repeat among triggers that may be lost, since an ECR
      // restarts the L1ID, so of several matches take the one that the
      // header's lost count names
      found = -1;
      foreach (model.pending[i]) begin
        if (same_trigger(model.pending[i], event_seen)) begin
          if (found < 0 || (event_seen.lost < 255 && i == event_seen.lost)) found = i;
        end
        if (!model.pending[i].may_lose) break;
      end
      if (found < 0) found = 0;
      lost = 0;
      for (int i = 0; i < found; i++) begin
        trig = model.pending.pop_front();
        trig.received = 1;
        check(trig.may_lose && allow_capacity_skip, $sformatf(
              "trigger %0d (tag %0d L1ID %0d) has no event", trig.index, trig.tag, trig.l1id));
        lost++;
        model.tally.trig_lost++;
        model.points.lost++;
      end
      trig = model.pending.pop_front();
      trig.received = 1;

      if (verbose) begin
        info($sformatf(
             "event tag %0d L1ID %0d BCID %0d window %0d skipped %0d lost %0d hits %0d, trigger %0d verdict %s",
             event_seen.tag,
             event_seen.l1id,
             event_seen.bcid,
             event_seen.window,
             event_seen.skipped,
             event_seen.lost,
             event_seen.hit_count,
             trig.index,
             trig.verdict.name()
             ));
      end

      // Header fields
      check(event_seen.tag == trig.tag, $sformatf(
            "trigger %0d tag %0d, header tag %0d", trig.index, trig.tag, event_seen.tag));
      if (trig.l1id_known) begin
        check(event_seen.l1id == trig.l1id, $sformatf(
              "trigger %0d L1ID %0d, header L1ID %0d", trig.index, trig.l1id, event_seen.l1id));
      end
      if (trig.bcid_known) begin
        check(event_seen.bcid == trig.bcid, $sformatf(
              "trigger %0d BCID %0d, header BCID %0d", trig.index, trig.bcid, event_seen.bcid));
      end
      check(event_seen.window == trig.window, $sformatf(
            "trigger %0d window %0d, header window %0d", trig.index, trig.window, event_seen.window
            ));
      check(event_seen.lost == (lost > 255 ? 255 : lost), $sformatf(
            "trigger %0d header lost count %0d, expected %0d", trig.index, event_seen.lost, lost));
      check(event_seen.send == trig.fine.send && event_seen.gate == trig.fine.gate, $sformatf(
            "trigger %0d header SEND %0d GATE %0d, expected SEND %0d GATE %0d",
            trig.index,
            event_seen.send,
            event_seen.gate,
            trig.fine.send,
            trig.fine.gate
            ));
      check(event_seen.trailer_tag == event_seen.tag, $sformatf(
            "trigger %0d trailer tag %0d", trig.index, event_seen.trailer_tag));
      check(event_seen.corrected == 0 || corrected_allowed(), $sformatf(
            "trigger %0d trailer shows a corrected error", trig.index));

      // Served or skipped
      case (trig.verdict)
        MUST_SERVE: begin
          check(!event_seen.skipped, $sformatf(
                "trigger %0d (tag %0d L1ID %0d) skipped, expected served",
                trig.index,
                trig.tag,
                trig.l1id
                ));
        end
        MUST_SKIP: begin
          check(event_seen.skipped, $sformatf(
                "trigger %0d (tag %0d L1ID %0d) served, expected skipped",
                trig.index,
                trig.tag,
                trig.l1id
                ));
        end
        default: begin
          if (event_seen.skipped) model.points.capacity_skip++;
          check(!event_seen.skipped || allow_capacity_skip, $sformatf(
                "trigger %0d skipped for capacity in a test without stalls", trig.index));
        end
      endcase

      // Hits
      // Gated hits of an event that was truncated, that may miss records or
      // whose strobe came before the last counter clear or register-file
      // reset may be counted only in part. The model does not know the
      // readable part of a truncated list or the records dropped for entries.
      gated = 0;
      if (event_seen.skipped) begin
        check(event_seen.hit_count == 0 && !event_seen.truncated, $sformatf(
              "skipped event L1ID %0d carries %0d hits", event_seen.l1id, event_seen.hit_count));
        model.tally.skipped++;
        if (trig.fine.send || trig.fine.gate) model.points.skipped_with_flags++;
      end else begin
        gated = compare_hits(trig, event_seen);
        served_events++;
        hits_received += event_seen.hits.size();
        model.tally.gated_hits += gated;
        if (event_seen.truncated || loss_allowed() || trig.strobe_cycle < model.zero_cycle) begin
          model.tally.gated_short += gated;
        end
        if (trig.fine.send) model.points.fine_events++;
        if (trig.fine.gate) model.points.gate_events++;
        if (trig.fine.gate && int'(trig.fine.start) + int'(trig.fine.length) > 256 * trig.window) begin
          model.points.gate_past_window++;
        end
        model.points.gated_seen += gated;
        if (gated > 0 && event_seen.hit_count == 0) model.points.all_gated_events++;
        model.served_log.push_back('{trig.first_seq, trig.last_seq, cycle, event_seen.truncated});
      end
      if (event_seen.truncated) model.tally.truncated++;
      if (event_seen.corrected) model.tally.corrected_events++;
      model.tally.events++;
      if (event_seen.truncated) truncated_events++;
      if (event_seen.corrected) corrected_events++;
      if (keep_events) event_log.push_back(event_seen);
      recent.push_back('{cycle, event_seen.skipped, event_seen.truncated, lost});
      while (recent[0].cycle + 256 < cycle) void'(recent.pop_front());

      // Header latency
      latency = int'(event_seen.header_cycle - trig.strobe_cycle);
      if (!event_seen.skipped && latency > header_latency_worst) header_latency_worst = latency;
      model.prune();
    endfunction

    function bit same_frame(readback_t frame, logic [15:0] addr, logic [31:0] value);
      return frame.addr == addr && (!frame.value_known || frame.value == value);
    endfunction

    function bit may_be_missing(readback_t frame);
      return frame.may_lose || frame.before_reset;
    endfunction

    // Check an old frame that arrived after a register-file reset
    // One that the lane took by the first cycle of the reset does not count.
    function void old_frame(logic [7:0] kind, logic [15:0] addr, logic [31:0] value,
                            longint unsigned taken_cycle);
      string what;
      what = kind == SVC_READBACK ? "readback" : "monitor";
      if (verbose) begin
        info($sformatf(
             "%s frame of 0x%03h from before the reset, taken in cycle %0d, reset in cycle %0d",
             what,
             addr,
             taken_cycle,
             model.reset_cycle
             ));
      end
      if (taken_cycle <= model.reset_cycle) return;
      check(model.held_frame_is(kind, addr, value), $sformatf(
            "%s frame of 0x%03h value 0x%08h after the register-file reset, the lane offered the %s frame of 0x%03h value 0x%08h",
            what,
            addr,
            value,
            model.held_kind == SVC_READBACK ? "readback" : "monitor",
            model.held_addr,
            model.held_value
            ));
      check(model.take_frame_before_reset(), $sformatf(
            "%s frame of 0x%03h from before the register-file reset, more than the %0d the lane can hold",
            what,
            addr,
            model.reset_bound
            ));
    endfunction

    // Service frames
    // taken_cycle is the cycle in which the frame was taken on the lane, when
    // that is earlier than its delivery.
    function void on_service(logic [7:0] kind, logic [15:0] addr, logic [31:0] value,
                             longint taken_cycle = -1);
      readback_t frame;
      int found;
      bit cut;
      longint unsigned taken;
      taken = taken_cycle < 0 ? cycle : longint'(taken_cycle);
      if (verbose)
        info($sformatf("service frame kind %0d of 0x%03h value 0x%08h", kind, addr, value));
      if (kind == SVC_READBACK) begin
        readback_frames++;
        readback_log.push_back('{addr: addr, value: value, cycle: cycle});
        if (model.readable(32'(addr))) read_back[addr] = 1;
        if (read_back.num() == READABLE_COUNT) begin
          all_read_back++;
          read_back.delete();
        end
        if (model.readbacks.size() == 0) begin
          check(0, $sformatf("readback frame of 0x%03h with none queued", addr));
          return;
        end

        // Pass over frames that a reset may have lost
        // Such frames always lead the queue. Once an old frame that no core
        // reset can have lost is passed over, the lane never took it, so no
        // later old frame can arrive either. When the frame could be either a
        // frame that may be missing or the first one due, the due one is made
        // optional too, so that either order of events passes.
        found = -1;
        cut   = 0;
        foreach (model.readbacks[i]) begin
          if (model.readbacks[i].before_reset && cut) continue;
          if (same_frame(model.readbacks[i], addr, value)) begin
            found = i;
            break;
          end
          if (!may_be_missing(model.readbacks[i])) break;
          if (model.readbacks[i].before_reset && !model.readbacks[i].may_lose) cut = 1;
        end
        if (found < 0) begin
          while (model.readbacks.size() > 1) begin
            if (!may_be_missing(model.readbacks[0])) break;
            void'(model.readbacks.pop_front());
          end
        end else begin
          repeat (found) begin
            frame = model.readbacks.pop_front();
            if (frame.before_reset) model.points.frames_cut_at_reset++;
          end
          if (may_be_missing(model.readbacks[0])) begin
            for (int i = 1; i < model.readbacks.size(); i++) begin
              if (!may_be_missing(model.readbacks[i])) begin
                if (same_frame(model.readbacks[i], addr, value)) model.readbacks[i].may_lose = 1;
                break;
              end
            end
          end
        end
        frame = model.readbacks.pop_front();

        // Count an old frame against the lane, and end the old ones at a new frame
        if (found >= 0 && frame.before_reset) begin
          old_frame(kind, addr, value, taken);
        end else if (found >= 0) begin
          check(!model.reset_due, $sformatf(
                "readback frame of 0x%03h queued after the register-file reset arrived ahead of the frame of 0x%03h that the lane held",
                addr,
                model.held_addr
                ));
          if (model.reset_open) model.end_frames_before_reset();
        end
        check(frame.addr == addr, $sformatf(
              "readback frame address 0x%03h, expected 0x%03h", addr, frame.addr));
        if (frame.value_known) begin
          check(frame.value == value, $sformatf(
                "readback of 0x%03h value 0x%08h, expected 0x%08h", addr, value, frame.value));
        end else if (frame.clears_at == model.clears) begin
          check_bound("readback", addr, value);
        end
      end else if (kind == SVC_MONITOR) begin
        monitor_frames++;
        monitor_log.push_back('{addr: addr, value: value, cycle: cycle});
        check(monitor_allowed, "monitor frame while monitoring is off");
        if (model.monitor_before_reset) begin
          check(model.reset_open || taken <= model.reset_cycle, $sformatf(
                "monitor frame of 0x%03h from before the register-file reset after the old frames had ended",
                addr
                ));
          if (model.reset_open) old_frame(kind, addr, value, taken);
        end
        check(addr >= REG_LOST_HITS && addr <= REG_SCRUBBED && addr[1:0] == 0, $sformatf(
              "monitor frame of address 0x%03h", addr));

        // Frames queued before a clear may still carry the old counts
        if (seen_clears != model.clears) begin
          seen_clears  = model.clears;
          stale_frames = 5;
          monitor_last.delete();
        end
        if (stale_frames > 0) begin
          stale_frames--;
        end else begin
          if (monitor_last.exists(addr)) begin
            check(
                value >= monitor_last[addr], $sformatf(
                "monitor frame of 0x%03h went down from %0d to %0d", addr, monitor_last[addr], value
                ));
          end
          monitor_last[addr] = value;
          check_bound("monitor", addr, value);
        end
      end else begin
        check(0, $sformatf("service frame of kind %0d", kind));
      end
    endfunction

    // Take as slack the events received since a cycle, when the model zeroes its tallies
    function void note_zeroing(longint unsigned since);
      model.events_slack = 0;
      model.skipped_slack = 0;
      model.truncated_slack = 0;
      model.lost_slack = 0;
      foreach (recent[i]) begin
        if (recent[i].cycle >= since) begin
          model.events_slack++;
          if (recent[i].skipped) model.skipped_slack++;
          if (recent[i].truncated) model.truncated_slack++;
          model.lost_slack += recent[i].lost;
        end
      end
    endfunction

    // Largest value a counter can hold now, given the model's tallies
    function bit counter_high(logic [15:0] addr, output longint high);
      longint in_flight;
      longint may_skip;
      longint may_lose;
      tally_t tally;
      tally = model.tally;
      in_flight = model.pending.size();
      may_skip = 0;
      may_lose = 0;
      foreach (model.pending[i]) begin
        if (model.pending[i].verdict != MUST_SERVE) may_skip++;
        if (model.pending[i].may_lose) may_lose++;
      end
      high = 0;
      case (12'(addr))
        REG_LOST_HITS: begin
          high = tally.late_hits + tally.no_entry + model.late_slack;
          if (allow_entry_loss || tally.double_flips > 0)
            high = tally.records_taken + model.late_slack;
        end
        REG_LATE_HITS: high = tally.late_hits + model.late_slack;
        REG_TRIG_LOST: high = tally.trig_lost + may_lose + tally.dropped_skips + model.lost_slack;
        REG_SKIPPED: high = tally.skipped + may_skip + tally.dropped_skips + model.skipped_slack;
        REG_EVENTS: high = tally.events + in_flight + tally.dropped_events + model.events_slack;
        REG_CORRECTED: if (allow_corrected || tally.single_flips > 0) return 0;
        REG_UNCORRECTABLE, REG_LEAKED: if (allow_truncation || tally.double_flips > 0) return 0;
        REG_TRUNCATED: begin
          if (allow_truncation || tally.double_flips > 0) begin
            high = tally.truncated + in_flight + tally.dropped_events + model.truncated_slack;
          end
        end
        REG_GATED_HITS: high = gated_high();
        default: return 0;
      endcase
      return 1;
    endfunction

    // Range of GATED_HITS by the table of gated hits of events in flight
    // An event received after cycle C with its strobe in C or later counts
    // its gated hits exactly. One received with its strobe before C, one
    // still in flight and one cut by a core reset after C count 0 to all of
    // them, and one received by C counts none, because its trailer was
    // offered by then.
    function longint gated_low();
      return longint'(model.tally.gated_hits) - longint'(model.tally.gated_short);
    endfunction

    function longint gated_high();
      return longint'(model.tally.gated_hits + model.tally.gated_extra + model.gated_in_flight());
    endfunction

    function void check_bound(string source, logic [15:0] addr, logic [31:0] value);
      longint high;
      if (!counter_high(addr, high)) return;
      bounded_frames++;
      check(longint'(value) <= high, $sformatf(
            "%s of 0x%03h holds %0d, at most %0d expected", source, addr, value, high));
    endfunction

    // Account for triggers still waiting at the end
    function void finish();
      tb_trigger trig;
      while (model.pending.size() > 0) begin
        trig = model.pending.pop_front();
        if (trig.may_lose && allow_capacity_skip) begin
          model.tally.trig_lost++;
        end else begin
          check(0, $sformatf(
                "trigger %0d (tag %0d L1ID %0d) never produced an event",
                trig.index,
                trig.tag,
                trig.l1id
                ));
        end
      end
      check(model.readbacks_due() == 0, $sformatf(
            "%0d readback frames never arrived", model.readbacks_due()));
      check(!model.reset_due, $sformatf(
            "the frame of 0x%03h that the lane offered after the register-file reset never arrived",
            model.held_addr
            ));
    endfunction

  endclass

  // Shared handles
  tb_model model_h;
  tb_scoreboard scoreboard_h;

endpackage
