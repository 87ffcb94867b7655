// Raw head of an input stage at an instance reset

  typedef enum int {
    HEAD_HEADER,
    HEAD_DATA,
    HEAD_TRAILER,
    HEAD_SERVICE,
    HEAD_KINDS
  } head_kind_e;

  typedef enum int {
    AIM_OFF,
    AIM_WAIT,
    AIM_COUNT,
    AIM_HOLD,
    AIM_RESET,
    AIM_DONE
  } aim_state_e;

  localparam int HEAD_QUOTA = 3;
  localparam int HEAD_ROUNDS = 16;
  localparam int HEAD_TRIALS_PER_ROUND = 8;
  localparam int HOLDER_BLOCKS = 400;
  localparam int AIM_TIMEOUT = 1500;
  localparam int UNSENT_DEPTH = 8;

  // Trial set up by the test and run at the rising edges
  aim_state_e aim_state = AIM_OFF;
  int aim_source = 0;
  head_kind_e aim_kind = HEAD_HEADER;
  bit aim_stall = 0;
  bit aim_held = 0;
  int aim_length = 1;
  int aim_hold = 1;
  int aim_after = 1;
  longint unsigned aim_take = 0;
  longint unsigned aim_release = 0;
  longint unsigned aim_reset = 0;
  longint unsigned aim_end = 0;
  logic [BLOCK_W-1:0] aim_head;
  int aim_dropped = 0;
  bit aim_fired = 0;
  bit aim_hit = 0;
  bit aim_head_taken = 0;
  longint unsigned aim_head_take = 0;
  bit aim_watch = 0;
  bit aim_next_seen = 0;
  logic [BLOCK_W-1:0] aim_next;

  // Lane view of the trials, kept apart from the other monitors
  logic [SCRAMBLER_W-1:0] head_state[NUM_LANES] = '{'1, '1, '1, '1};
  bit head_prev_valid[NUM_LANES] = '{0, 0, 0, 0};
  bit head_prev_ready[NUM_LANES] = '{0, 0, 0, 0};
  logic [NUM_SOURCES-1:0] head_rst_prev = '1;
  longint unsigned head_rst_first[NUM_SOURCES] = '{0, 0, 0, 0};

  // Raw blocks taken from each instance and not yet offered on its lane
  logic [BLOCK_W-1:0] unsent[NUM_SOURCES][$];

  function automatic head_kind_e head_kind(logic [BLOCK_W-1:0] block);
    if (block[1:0] == SYNC_DATA) return HEAD_DATA;
    if (block[1:0] != SYNC_CTRL) return HEAD_KINDS;
    case (block[9:2])
      BT_HEADER: return HEAD_HEADER;
      BT_TRAILER: return HEAD_TRAILER;
      BT_SERVICE: return HEAD_SERVICE;
      default: return HEAD_KINDS;
    endcase
  endfunction

  function automatic string kind_text(head_kind_e kind);
    case (kind)
      HEAD_HEADER: return "header";
      HEAD_DATA: return "data block";
      HEAD_TRAILER: return "trailer";
      HEAD_SERVICE: return "service block";
      default: return "other block";
    endcase
  endfunction

  always @(posedge clk) begin
    logic [SCRAMBLER_W-1:0] state;
    logic [63:0] payload;
    bit offer[NUM_LANES];
    bit take[NUM_LANES];
    logic [BLOCK_W-1:0] plain[NUM_LANES];
    logic [BLOCK_W-1:0] plain_dropped;
    int source;
    int position;

    if (!agg_rst_n) begin
      for (int k = 0; k < NUM_LANES; k++) begin
        head_state[k] = '1;
        head_prev_valid[k] = 0;
        head_prev_ready[k] = 0;
        unsent[k].delete();
      end
    end else begin

      // Offers and takes on the lanes
      for (int k = 0; k < NUM_LANES; k++) begin
        offer[k] = lane_valid[k] && !(head_prev_valid[k] && !head_prev_ready[k]);
        take[k] = lane_valid[k] && lane_ready[k];
        state = head_state[k];
        payload = descramble(lane_block[k][BLOCK_W-1:2], state);
        plain[k] = {payload, lane_block[k][1:0]};
        if (take[k]) head_state[k] = state;
        if (offer[k]) begin
          position = -1;
          foreach (unsent[k][i]) begin
            if (unsent[k][i] == plain[k]) begin
              position = i;
              break;
            end
          end
          repeat (position + 1) void'(unsent[k].pop_front());
        end
        head_prev_valid[k] = lane_valid[k];
        head_prev_ready[k] = lane_ready[k];
      end

      // Raw blocks taken, and those that an instance reset drops
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (head_rst_first[s] != 0 && cycle == head_rst_first[s] + 1) unsent[s].delete();
        if (src_rst_n[s] && src_valid[s] && src_ready[s] && src_raw[s]) begin
          unsent[s].push_back(src_plain[s]);
          if (unsent[s].size() > UNSENT_DEPTH) void'(unsent[s].pop_front());
        end
        if (!src_rst_n[s] && head_rst_prev[s]) begin
          head_rst_first[s] = cycle;
          while (unsent[s].size() > 1) void'(unsent[s].pop_back());
        end
        head_rst_prev[s] = src_rst_n[s];
      end

      // Trial
      source = aim_source;
      case (aim_state)
        AIM_WAIT: begin
          if (!src_raw[source] || !raw_to_lane || !src_rst_n[source]) begin
            aim_state = AIM_DONE;
          end else if (take[source]) begin
            aim_take  = cycle;
            aim_state = AIM_COUNT;
          end
        end

        // Drive the reset at the edge before the head leaves, five cycles after the take
        AIM_COUNT: begin
          if (cycle == aim_take + BLOCK_CYCLES - 2) begin
            if (aim_stall && !aim_held) begin
              if (unsent[source].size() >= 2 && head_kind(unsent[source][1]) == aim_kind) begin
                u_rx.force_stall[source] = 1;
                aim_release = 0;
                aim_state = AIM_HOLD;
              end else begin
                aim_state = AIM_WAIT;
              end
            end else if (unsent[source].size() >= 1 && head_kind(unsent[source][0]) == aim_kind) begin
              aim_head = unsent[source][0];
              aim_dropped = unsent[source].size() - 1;
              stage_drop[source].delete();
              for (int i = 1; i < unsent[source].size(); i++) begin
                plain_dropped = clear_source(unsent[source][i]);
                stage_drop[source].push_back(unsent[source][i]);
                forbidden[plain_dropped[BLOCK_W-1:2]] = 1;
              end
              stage_aimed[source] = 1;
              src_rst_n[source] <= 0;
              aim_reset = cycle + 1;
              aim_end = aim_reset + longint'(aim_length);
              if (aim_stall) begin
                u_rx.force_stall[source] = 1;
                if (aim_reset + longint'(aim_after) + 1 > aim_end) begin
                  aim_end = aim_reset + longint'(aim_after) + 1;
                end
              end
              aim_fired = 1;
              aim_hit = 0;
              aim_head_taken = 0;
              aim_watch = 1;
              aim_next_seen = 0;
              aim_state = AIM_RESET;
            end else begin
              aim_state = aim_held ? AIM_DONE : AIM_WAIT;
            end
          end
        end

        // Hold the block ahead of the wanted head on the lane, then let it go
        AIM_HOLD: begin
          if (offer[source]) aim_release = cycle + longint'(aim_hold);
          if (aim_release != 0 && cycle == aim_release) begin
            u_rx.force_stall[source] = 0;
            aim_held = 1;
          end
          if (aim_held && take[source]) begin
            aim_take  = cycle;
            aim_state = AIM_COUNT;
          end
        end

        // The head leaves in the first cycle of the reset and is offered next
        AIM_RESET: begin
          if (cycle == aim_reset + 1) begin
            aim_hit = offer[source] && plain[source] == aim_head;
          end
          if (cycle == aim_reset + longint'(aim_length) - 1) src_rst_n[source] <= 1;
          if (aim_stall && cycle == aim_reset + longint'(aim_after)) begin
            u_rx.force_stall[source] = 0;
          end
          if (aim_hit && take[source] && !aim_head_taken) begin
            aim_head_taken = 1;
            aim_head_take  = cycle;
          end
          if (cycle >= aim_end) aim_state = AIM_DONE;
        end
        default: ;
      endcase

      // First block offered after the head
      if (aim_watch && offer[source] && cycle > aim_reset + 1) begin
        aim_watch = 0;
        aim_next_seen = 1;
        aim_next = plain[source];
      end
    end
  end

  // Queue one long event, so that its rest holds the recovery in its raw phase
  task automatic hold_recovery(int source);
    logic [BLOCK_W-1:0] blocks[$];
    longint unsigned start_cycle;
    blocks.push_back(make_header());
    for (int i = 0; i < HOLDER_BLOCKS; i++) blocks.push_back(data_block(random_payload()));
    blocks.push_back(make_trailer());
    source_ctl[source].items.delete();
    source_ctl[source].add_blocks(blocks);
    start_cycle = cycle;
    while (!(source_ctl[source].current != null &&
             source_ctl[source].current.blocks.size() == HOLDER_BLOCKS + 2 &&
             source_ctl[source].current_index > 2) && cycle - start_cycle < STAGE_TIMEOUT) begin
      @(negedge clk);
    end
    check(cycle - start_cycle < STAGE_TIMEOUT, $sformatf(
          "source %0d: long event not started within %0d cycles", source, STAGE_TIMEOUT));
  endtask

  // Results of the trials
  int head_hits[HEAD_KINDS][2];
  int head_trials = 0;
  int head_misses = 0;
  int cuts_due = 0;
  int head_skipped = 0;
  int taken_in_reset[HEAD_KINDS] = '{0, 0, 0, 0};
  int taken_after_reset[HEAD_KINDS] = '{0, 0, 0, 0};
  int next_raw = 0;
  int next_handover = 0;

  // One instance reset aimed at the departure of a raw head of the given kind
  task automatic raw_head_trial(int source, head_kind_e kind, bit stalled, output bit done);
    longint unsigned start_cycle;
    longint unsigned notices_before;
    longint unsigned cuts_before;
    longint unsigned held_before;
    longint unsigned after_block_before;
    longint unsigned after_last_before;
    bit cut_due;
    bit taken_early;
    string lane_case;
    done = 0;
    aim_fired = 0;
    aim_source = source;
    aim_kind = kind;
    aim_stall = stalled;
    aim_held = 0;
    aim_hold = int'($urandom_range(1, 30));

    // Let a held head go in alternate trials inside the reset and after it
    if (stalled && head_hits[kind][1] % 2 == 0) begin
      aim_length = int'($urandom_range(3, 8));
      aim_after  = int'($urandom_range(1, aim_length - 2));
    end else begin
      aim_length = int'($urandom_range(1, 8));
      aim_after  = int'($urandom_range(aim_length, aim_length + 12));
    end
    notices_before = u_rx.reset_notices;
    cuts_before = u_rx.reset_cuts;
    held_before = u_rx.held_ahead;
    after_block_before = u_rx.after_notice[NOTICE_NEXT_BLOCK];
    after_last_before = u_rx.after_notice[NOTICE_NEXT_LAST_MARKER];
    lane_case = stalled ? $sformatf("lane stalled before it and for %0d cycles after its offer",
                                    aim_after) : "lane free-running";
    aim_state = AIM_WAIT;

    // Wait for a slot with the wanted head
    start_cycle = cycle;
    while (aim_state != AIM_DONE && cycle - start_cycle < AIM_TIMEOUT) @(negedge clk);
    if (aim_state != AIM_DONE) begin
      if (aim_state == AIM_RESET) begin
        check(0, $sformatf("source %0d: trial still running after %0d cycles", source, AIM_TIMEOUT));
      end
      aim_state = AIM_DONE;
      u_rx.force_stall[source] = 0;
    end
    aim_state = AIM_OFF;
    if (!aim_fired) begin
      head_skipped++;
      return;
    end
    head_trials++;
    info($sformatf("source %0d: core reset from cycle %0d for %0d cycles as its raw %s %016h leaves the input stage, %0d raw blocks behind it, %s",
                   source, aim_reset, aim_length, kind_text(kind), aim_head[BLOCK_W-1:2],
                   aim_dropped, lane_case));

    // The head offered in the cycle after the first cycle of the reset
    check(aim_hit, $sformatf(
          "source %0d: raw %s %016h not offered on its lane in the cycle after the first cycle of the reset",
          source, kind_text(kind), aim_head[BLOCK_W-1:2]));
    if (!aim_hit) head_misses++;
    else head_hits[kind][stalled]++;
    if (kind == HEAD_HEADER || kind == HEAD_DATA) cuts_due++;
    if (aim_hit && stalled) begin
      check(aim_head_taken, $sformatf("source %0d: held raw head never taken", source));
      taken_early = aim_head_take < aim_reset + longint'(aim_length);
      if (taken_early) taken_in_reset[kind]++;
      else taken_after_reset[kind]++;
    end

    // What follows the head on the lane
    start_cycle = cycle;
    while (!aim_next_seen && cycle - start_cycle < STAGE_TIMEOUT) @(negedge clk);
    aim_watch = 0;
    check(aim_next_seen, $sformatf("lane %0d: no block after the raw head within %0d cycles",
                                   source, STAGE_TIMEOUT));
    if (aim_next_seen) begin
      if (is_marker(aim_next[1:0], aim_next[BLOCK_W-1:2]) && aim_next[2+MARKER_LAST_BIT]) begin
        next_handover++;
      end else begin
        check(head_kind(aim_next) == HEAD_HEADER || head_kind(aim_next) == HEAD_SERVICE, $sformatf(
              "lane %0d: %b/%016h follows the reset notice, not a header, a service block or a handover marker",
              source, aim_next[1:0], aim_next[BLOCK_W-1:2]));
        next_raw++;
      end
    end

    // One notice, after the head, cutting only an event that the head left open
    wait_cycles((MAX_SKEW + 2) * BLOCK_CYCLES + 50);
    cut_due = kind == HEAD_HEADER || kind == HEAD_DATA;
    check(u_rx.reset_notices == notices_before + 1, $sformatf(
          "source %0d: %0d reset notices, expected 1", source, u_rx.reset_notices - notices_before));
    check(u_rx.held_ahead == held_before + (aim_hit ? 1 : 0), $sformatf(
          "lane %0d: %0d blocks offered after the first cycle of the reset went ahead of its notice, expected %0d",
          source, u_rx.held_ahead - held_before, aim_hit ? 1 : 0));
    check(u_rx.reset_cuts == cuts_before + (cut_due ? 1 : 0), $sformatf(
          "lane %0d: the notice after a raw %s cut %0d events, expected %0d", source,
          kind_text(kind), u_rx.reset_cuts - cuts_before, cut_due ? 1 : 0));
    check(u_rx.after_notice[NOTICE_NEXT_BLOCK] + u_rx.after_notice[NOTICE_NEXT_LAST_MARKER] ==
          after_block_before + after_last_before + 1, $sformatf(
          "lane %0d: the notice was not followed by a block or a handover marker", source));
    done = 1;
  endtask

  // Next case to run: the kind and lane case with the fewest hits
  function automatic void next_case(output head_kind_e kind, output bit stalled);
    int fewest;
    fewest = 1 << 30;
    kind = HEAD_HEADER;
    stalled = 0;
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < int'(HEAD_KINDS); k++) begin
        if (head_hits[k][s] < fewest) begin
          fewest = head_hits[k][s];
          kind = head_kind_e'(k);
          stalled = s == 1;
        end
      end
    end
  endfunction

  function automatic bit quota_met();
    foreach (head_hits[k, s]) if (head_hits[k][s] < HEAD_QUOTA) return 0;
    return 1;
  endfunction

  // Instance resets aimed at the raw head of the input stage in the recovery
  task automatic test_stage_raw_head();
    /* verilator no_inline_task */
    int holder;
    int source;
    int trials;
    int rounds;
    bit done;
    bit stalled;
    head_kind_e kind;
    longint unsigned start_cycle;
    foreach (head_hits[k, s]) head_hits[k][s] = 0;
    u_rx.stall_percent = 0;
    stage_model = 1;
    source_setup(0, 0, 6, 40);
    start(0, 0, 1);
    wait_cycles(1000);
    rounds = 0;
    for (int round = 0; round < HEAD_ROUNDS && !quota_met(); round++) begin
      rounds++;
      holder = round % NUM_SOURCES;

      // Recovery toward independent mode, held raw by the event of the holder
      hold_recovery(holder);
      info($sformatf("round %0d: source %0d sends a long event into the core reset of tgr_agg",
                     round, holder));
      pulse_agg_reset(2);
      start_cycle = cycle;
      while (!(src_raw[holder] == 0 && (src_raw | NUM_SOURCES'(1 << holder)) == '1) &&
             cycle - start_cycle < STAGE_TIMEOUT) begin
        @(negedge clk);
      end
      check(cycle - start_cycle < STAGE_TIMEOUT, $sformatf(
            "round %0d: raw levels %b, expected all but source %0d raw", round, src_raw, holder));

      // Trials on the other sources while the holder is still scrambled
      source = holder;
      trials = 0;
      while (trials < HEAD_TRIALS_PER_ROUND && src_raw[holder] == 0 && !quota_met()) begin
        source = (source + 1) % NUM_SOURCES;
        if (source == holder) source = (source + 1) % NUM_SOURCES;
        next_case(kind, stalled);
        raw_head_trial(source, kind, stalled, done);
        if (done) trials++;
        wait_cycles(int'($urandom_range(0, 30)));
      end
      wait_mode(0, 0);
      wait_cycles(int'($urandom_range(200, 400)));
    end
    drain("raw heads at instance resets");

    info($sformatf("%0d trials in %0d rounds, %0d hits, %0d misses, %0d slots given up",
                   head_trials, rounds, head_trials - head_misses, head_misses, head_skipped));
    for (int k = 0; k < int'(HEAD_KINDS); k++) begin
      info($sformatf("raw %s as the head: %0d hits on a free-running lane, %0d on a stalled lane (taken %0d times during the reset, %0d after it)",
                     kind_text(head_kind_e'(k)), head_hits[k][0], head_hits[k][1],
                     taken_in_reset[k], taken_after_reset[k]));
      check(taken_in_reset[k] >= 1 && taken_after_reset[k] >= 1, $sformatf(
            "held raw %s taken %0d times during the reset and %0d times after it, expected both",
            kind_text(head_kind_e'(k)), taken_in_reset[k], taken_after_reset[k]));
    end
    info($sformatf("after the notice: %0d raw blocks, %0d handover markers", next_raw,
                   next_handover));
    foreach (head_hits[k, s]) begin
      check(head_hits[k][s] >= HEAD_QUOTA, $sformatf(
            "raw %s on a %s lane hit %0d times, expected at least %0d", kind_text(head_kind_e'(k)),
            s == 1 ? "stalled" : "free-running", head_hits[k][s], HEAD_QUOTA));
    end
    info($sformatf("%0d cut events matched block for block", exact_cuts));
    check(exact_cuts == cuts_due, $sformatf(
          "%0d cut events matched block for block, expected one for each of the %0d raw headers and data blocks aimed at",
          exact_cuts, cuts_due));
    check(head_misses == 0, $sformatf("%0d trials missed the raw head", head_misses));
    check(forbidden_seen == 0, $sformatf("%0d dropped raw blocks reached a lane", forbidden_seen));
    check_counters("agg_stage_raw_head", 0);
  endtask
