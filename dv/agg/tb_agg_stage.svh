// Tests of the input stages

  localparam int FULL_CYCLES = 20;
  localparam int STAGE_TIMEOUT = 3000;
  localparam int TAKE_HISTORY = 16;

  // Transfers at the source ports, newest last
  typedef struct {
    longint unsigned cycle;
    logic [BLOCK_W-1:0] block;
    logic [BLOCK_W-1:0] plain;
    logic raw;
  } transfer_t;

  transfer_t stage_takes[NUM_SOURCES][$];
  logic [NUM_SOURCES-1:0] level_before = '0;
  longint unsigned refused_cycles[NUM_SOURCES] = '{0, 0, 0, 0};
  longint unsigned rises_after_take = 0;
  longint unsigned falls_after_take = 0;

  // Lane blocks logged for a test, and payloads that must never reach a lane
  bit lane_log_on[NUM_LANES] = '{0, 0, 0, 0};
  logic [BLOCK_W-1:0] lane_log[NUM_LANES][$];
  logic [63:0] lane_payload_log[NUM_LANES][$];
  logic [SCRAMBLER_W-1:0] stage_state[NUM_LANES] = '{'1, '1, '1, '1};
  bit forbidden[logic [63:0]];
  longint unsigned forbidden_seen = 0;
  int last_header_source = 0;

  always @(posedge clk) begin
    transfer_t item;
    logic [SCRAMBLER_W-1:0] state;
    logic [63:0] payload;
    logic [BLOCK_W-1:0] plain;

    // Note every transfer and every level change right after one
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (agg_rst_n && src_rst_n[s] && src_raw[s] != level_before[s] &&
          stage_takes[s].size() != 0 && stage_takes[s][$].cycle + 1 == cycle) begin
        if (src_raw[s]) rises_after_take++;
        else falls_after_take++;
      end
      level_before[s] = src_raw[s];
      if (agg_rst_n && src_rst_n[s] && src_valid[s] && !src_ready[s]) refused_cycles[s]++;
      else refused_cycles[s] = 0;
      if (agg_rst_n && src_rst_n[s] && src_valid[s] && src_ready[s]) begin
        item.cycle = cycle;
        item.block = src_block[s];
        item.plain = src_plain[s];
        item.raw = src_raw[s];
        stage_takes[s].push_back(item);
        if (stage_takes[s].size() > TAKE_HISTORY) void'(stage_takes[s].pop_front());
      end
    end

    // Descramble every lane block and look for dropped payloads
    for (int k = 0; k < NUM_LANES; k++) begin
      if (!agg_rst_n) begin
        stage_state[k] = '1;
      end else if (lane_valid[k] && lane_ready[k]) begin
        state = stage_state[k];
        payload = descramble(lane_block[k][BLOCK_W-1:2], state);
        stage_state[k] = state;
        plain = clear_source({payload, lane_block[k][1:0]});
        if (lane_block[k][1:0] == SYNC_CTRL && payload[7:0] == BT_HEADER) begin
          last_header_source = int'(payload[HEADER_SOURCE_LSB+:SOURCE_W]);
        end
        if (forbidden.exists(plain[BLOCK_W-1:2])) begin
          forbidden_seen++;
          check(0, $sformatf("lane %0d carries %016h, a raw block dropped from an input stage",
                             k, plain[BLOCK_W-1:2]));
        end
        if (lane_log_on[k]) begin
          lane_log[k].push_back(lane_block[k]);
          lane_payload_log[k].push_back(payload);
        end
      end
    end
  end

  // Wait until a source has been refused for a while
  task automatic wait_refused(int source, string what);
    longint unsigned start_cycle;
    start_cycle = cycle;
    while (refused_cycles[source] < FULL_CYCLES && cycle - start_cycle < STAGE_TIMEOUT) begin
      @(negedge clk);
    end
    check(refused_cycles[source] >= FULL_CYCLES, $sformatf(
          "%s: source %0d not refused within %0d cycles", what, source, STAGE_TIMEOUT));
  endtask

  // Wait until a source is inside a frame
  task automatic wait_in_frame(int source);
    longint unsigned start_cycle;
    start_cycle = cycle;
    while (!(source_ctl[source].current != null && source_ctl[source].current_index > 1) &&
           cycle - start_cycle < STAGE_TIMEOUT) begin
      @(negedge clk);
    end
  endtask

  // Wait for the edge at which a trailer of a source is taken
  task automatic wait_trailer_taken(int source);
    longint unsigned start_cycle;
    start_cycle = cycle;
    forever begin
      @(posedge clk);
      if (src_valid[source] && src_ready[source] && is_trailer(src_plain[source])) break;
      if (cycle - start_cycle > STAGE_TIMEOUT) begin
        check(0, $sformatf("source %0d: no trailer taken within %0d cycles", source,
                           STAGE_TIMEOUT));
        break;
      end
    end
  endtask

  function automatic bit is_trailer(logic [BLOCK_W-1:0] block);
    return block[1:0] == SYNC_CTRL && block[9:2] == BT_TRAILER;
  endfunction

  // Core reset of one source from the cycle after the next edge, or after
  // the next edge with a transfer of that source, of a trailer if asked
  task automatic source_reset_after_edge(int source, int length, bit after_transfer,
                                         bit trailer = 0);
    longint unsigned start_cycle;
    start_cycle = cycle;
    forever begin
      @(posedge clk);
      if (!after_transfer) break;
      if (src_valid[source] && src_ready[source] && (!trailer || is_trailer(src_plain[source]))) begin
        break;
      end
      if (cycle - start_cycle > STAGE_TIMEOUT) begin
        check(0, $sformatf("source %0d: no transfer within %0d cycles", source, STAGE_TIMEOUT));
        break;
      end
    end
    src_rst_n[source] <= 0;
    fork
      begin
        repeat (length) @(posedge clk);
        src_rst_n[source] <= 1;
      end
    join_none
  endtask

  // Scrambled blocks in the stages at an instance reset in independent mode
  task automatic test_stage_reset_independent();
    /* verilator no_inline_task */
    int source;
    int length;
    bit aim_trailer;
    int trailers;
    int full_rounds;
    logic [BLOCK_W-1:0] held[$];
    logic [BLOCK_W-1:0] first_after;
    longint unsigned start_cycle;
    bit stalled;
    u_rx.stall_percent = 0;
    exact_check = 1;
    source_setup(0, 8, 40, 10);
    start(0, 0, 1);
    wait_cycles(2000);
    trailers = 0;
    full_rounds = 0;
    first_after = {reset_idle_wire(), SYNC_CTRL};
    for (int round = 0; round < 16; round++) begin
      source = round % NUM_SOURCES;
      stalled = round % 2 == 0;
      aim_trailer = round % 4 >= 2;
      length = int'($urandom_range(1, 8));
      wait_in_frame(source);

      // Fill both stages behind a stalled lane, or reset just after a transfer
      if (stalled) begin
        if (aim_trailer) wait_trailer_taken(source);
        u_rx.force_stall[source] = 1;
        wait_refused(source, "independent reset");
      end
      if (stalled) info($sformatf("core reset of source %0d for %0d cycles, lane stalled", source,
                                  length));
      else info($sformatf("core reset of source %0d for %0d cycles after a transfer", source,
                          length));
      source_reset_after_edge(source, length, !stalled, aim_trailer);

      // Blocks taken before the reset and not yet taken by the serializer
      @(negedge clk);
      held = exact_q[source];
      lane_log[source].delete();
      lane_log_on[source] = 1;
      foreach (held[i]) begin
        transfer_t item;
        item = stage_takes[source][stage_takes[source].size() - held.size() + i];
        if (item.plain[1:0] == SYNC_CTRL && item.plain[9:2] == BT_TRAILER) trailers++;
      end
      if (stalled) begin
        full_rounds++;
        check(held.size() == SCRAMBLED_STAGE_BLOCKS + 1, $sformatf(
              "source %0d: %0d blocks held behind the stalled lane at the reset, expected %0d",
              source, held.size(), SCRAMBLED_STAGE_BLOCKS + 1));
      end else begin
        check(held.size() >= 1, $sformatf(
              "source %0d: no block held at a reset in the cycle after a transfer", source));
      end
      wait_cycles(length + int'($urandom_range(0, 20)));
      u_rx.force_stall[source] = 0;

      // The held blocks, in order, then the first idle after the reset
      start_cycle = cycle;
      while (lane_log[source].size() < held.size() + 1 && cycle - start_cycle < STAGE_TIMEOUT) begin
        @(negedge clk);
      end
      lane_log_on[source] = 0;
      check(lane_log[source].size() >= held.size() + 1, $sformatf(
            "source %0d: lane took %0d blocks after the reset, expected at least %0d", source,
            lane_log[source].size(), held.size() + 1));
      foreach (held[i]) begin
        if (i >= lane_log[source].size()) break;
        check(lane_log[source][i] == held[i], $sformatf(
              "source %0d: lane block %0d after the reset is %b/%016h, the stage held %b/%016h",
              source, i, lane_log[source][i][1:0], lane_log[source][i][BLOCK_W-1:2], held[i][1:0],
              held[i][BLOCK_W-1:2]));
      end
      if (lane_log[source].size() > held.size()) begin
        check(lane_log[source][held.size()] == first_after, $sformatf(
              "source %0d: lane block after the %0d held ones is %b/%016h, not the first idle after the reset",
              source, held.size(), lane_log[source][held.size()][1:0],
              lane_log[source][held.size()][BLOCK_W-1:2]));
      end
      wait_cycles(int'($urandom_range(200, 600)));
    end
    drain("independent resets with held blocks");
    info($sformatf("%0d resets with full stages, %0d trailers among the held blocks, %0d blocks held ahead of a notice",
                   full_rounds, trailers, u_rx.held_ahead));
    check(u_rx.held_ahead >= 16, $sformatf("only %0d blocks sent ahead of a reset notice",
                                           u_rx.held_ahead));
    check(u_rx.reset_cuts >= 8, $sformatf("only %0d events cut on their lanes", u_rx.reset_cuts));
    check(trailers >= 4, $sformatf("only %0d trailers among the held blocks", trailers));
    check_counters("agg_stage_reset_independent");
  endtask

  // Raw blocks in a full input stage at an instance reset in bonded mode
  task automatic test_stage_reset_bonded();
    /* verilator no_inline_task */
    int source;
    int lanes;
    int dropped;
    longint unsigned aborts_before;
    longint unsigned aborted_resets;
    logic [31:0] value;
    u_rx.stall_percent = 0;
    source_setup(0, 20, 60, 5);
    start(1, 4);
    reg_write(AGG_REG_COUNTER_CLEAR, 1);
    counters_cleared(cycle);
    traffic(1);
    wait_cycles(1000);
    dropped = 0;
    aborted_resets = 0;
    lanes = 4;
    for (int round = 0; round < 12; round++) begin
      if (round % 4 == 0 && round != 0) begin
        lanes = lanes == 4 ? 1 : lanes * 2;
        set_mode(1, lanes);
        wait_mode(1, lanes);
      end
      wait_cycles(int'($urandom_range(50, 400)));

      // Stall every lane until all four sources are refused
      u_rx.force_stall = '1;
      for (int s = 0; s < NUM_SOURCES; s++) wait_refused(s, "bonded reset");
      // The source of the frame on the lanes, or any source
      source = round % 2 == 0 ? last_header_source : int'($urandom_range(0, NUM_SOURCES - 1));
      for (int i = 0; i < INPUT_STAGE_BLOCKS; i++) begin
        transfer_t item;
        item = stage_takes[source][stage_takes[source].size()-1-i];
        check(item.raw, $sformatf("source %0d: scrambled block in a full stage while bonded",
                                  source));
        forbidden[item.block[BLOCK_W-1:2]] = 1;
        dropped++;
      end
      aborts_before = u_rx.aborts_by_reason[ABORT_SOURCE_RESET];
      pulse_src_reset(source, int'($urandom_range(1, 6)));
      wait_cycles(int'($urandom_range(0, 20)));
      u_rx.force_stall = '0;
      wait_cycles(int'($urandom_range(800, 1500)));
      if (u_rx.aborts_by_reason[ABORT_SOURCE_RESET] != aborts_before) aborted_resets++;
    end
    drain("bonded resets with full stages");
    info($sformatf("%0d raw blocks dropped from full stages, %0d of 12 resets closed a frame with an abort",
                   dropped, aborted_resets));
    check(forbidden_seen == 0, $sformatf("%0d dropped blocks reached a lane", forbidden_seen));
    check(aborted_resets >= 1, "no reset closed a started frame with an abort");
    check(u_rx.aborts_by_reason[ABORT_PROTOCOL] == 0, $sformatf(
          "%0d aborts with reason 1 after the resets", u_rx.aborts_by_reason[ABORT_PROTOCOL]));
    for (int s = 0; s < NUM_SOURCES; s++) begin
      reg_read(AGG_REG_PROTO_ERRORS0 + 12'(4 * s), value);
      check(value == 0, $sformatf("PROTO_ERRORS%0d reads %0d after the resets, expected 0", s,
                                  value));
    end
    check_counters("agg_stage_reset_bonded");
  endtask

  // Ready toward the instance
  task automatic test_stage_ready();
    /* verilator no_inline_task */
    int source;
    int held_count;
    longint unsigned others_before;
    longint unsigned others_after;
    int cases[3];
    u_rx.stall_percent = 0;
    exact_check = 1;
    source_setup(0, 0, 12, 20);
    start(0, 0, 1);
    wait_cycles(1000);

    // A stalled lane holds its block, and the stage one more
    for (int round = 0; round < 8; round++) begin
      source = round % NUM_SOURCES;
      wait_cycles(int'($urandom_range(0, 60)));
      others_before = 0;
      for (int k = 0; k < NUM_LANES; k++) if (k != source) others_before += u_rx.blocks[k];
      u_rx.force_stall[source] = 1;
      wait_refused(source, "stalled lane");
      held_count = exact_q[source].size();
      wait_cycles(200);
      check(exact_q[source].size() == held_count, $sformatf(
            "source %0d: %0d more blocks taken while the stage was full", source,
            exact_q[source].size() - held_count));
      check(held_count == SCRAMBLED_STAGE_BLOCKS + 1, $sformatf(
            "source %0d: %0d blocks taken and not sent behind a stalled lane, expected %0d",
            source, held_count, SCRAMBLED_STAGE_BLOCKS + 1));
      check(refused_cycles[source] >= 200, $sformatf(
            "source %0d: ready rose while the lane was stalled", source));
      others_after = 0;
      for (int k = 0; k < NUM_LANES; k++) if (k != source) others_after += u_rx.blocks[k];
      check(others_after >= others_before + 60, $sformatf(
            "lanes other than %0d took only %0d blocks while it was stalled", source,
            others_after - others_before));
      u_rx.force_stall[source] = 0;
      wait_cycles(100);
      check(exact_q[source].size() <= 2, $sformatf(
            "source %0d: %0d blocks still unsent 100 cycles after the stall", source,
            exact_q[source].size()));
    end

    // A block offered in the first cycle after a core reset of tgr_agg
    // Cases: scrambled sources, raw sources toward bonded mode, raw sources
    // toward independent mode.
    cases = '{0, 0, 0};
    for (int round = 0; round < 6; round++) begin
      bit bonded_before;
      bit bonded_after;
      bonded_before = round % 3 != 0;
      bonded_after = round % 3 == 1;
      if (bonded_before) begin
        set_mode(1, 2);
        wait_mode(1, 2);
      end else begin
        set_mode(0, 0);
        wait_mode(0, 0);
      end
      wait_cycles(int'($urandom_range(100, 400)));
      @(posedge clk);
      agg_rst_n <= 0;
      @(negedge clk);
      set_mode(bonded_after, bonded_after ? 2 : 0);
      repeat (int'($urandom_range(6, 12))) @(posedge clk);
      agg_rst_n <= 1;
      @(posedge clk);
      for (int s = 0; s < NUM_SOURCES; s++) begin
        string kind;
        if (!src_valid[s]) continue;
        kind = "scrambled";
        if (src_raw[s] && bonded_after) kind = "raw toward bonded";
        if (src_raw[s] && !bonded_after) kind = "raw toward independent";
        if (!src_raw[s]) cases[0]++;
        else if (bonded_after) cases[1]++;
        else cases[2]++;
        check(src_ready[s], $sformatf(
              "source %0d: %s block not taken in the first cycle after the core reset of tgr_agg",
              s, kind));
      end
      wait_mode(bonded_after, bonded_after ? 2 : 0);
      wait_cycles(500);
    end
    info($sformatf("first cycle after a core reset: %0d scrambled, %0d raw toward bonded, %0d raw toward independent blocks offered",
                   cases[0], cases[1], cases[2]));
    foreach (cases[i]) check(cases[i] >= 2, $sformatf("case %0d of the first cycle offered only %0d times",
                                                     i, cases[i]));
    set_mode(0, 0);
    wait_mode(0, 0);
    drain("stage ready");
    check_counters("agg_stage_ready", 0);
  endtask

  // Enter and Leave with the last block of a level still in the stage
  task automatic test_stage_mode_change();
    /* verilator no_inline_task */
    int lanes;
    u_rx.stall_percent = 0;
    exact_check = 1;
    source_setup(0, 0, 6, 20);
    for (int s = 0; s < NUM_SOURCES; s++) source_ctl[s].req_delay_max = 0;
    start(0, 0, 1);
    wait_cycles(1000);
    for (int i = 0; i < 16; i++) begin
      bit enter;
      enter = i % 2 == 0;
      lanes = enter ? random_lanes() : 0;

      // Hold the lanes so that each source waits on a block when the request changes
      u_rx.force_stall = '1;
      wait_cycles(int'($urandom_range(20, 40)));
      set_mode(enter, lanes);
      wait_raw_req(enter);
      wait_cycles(int'($urandom_range(0, 3)));
      u_rx.force_stall = '0;
      wait_mode(enter, lanes);
      wait_cycles(int'($urandom_range(200, 800)));
    end
    set_mode(0, 0);
    wait_mode(0, 0);
    drain("mode changes with staged blocks");
    info($sformatf("levels changed in the cycle after a transfer: %0d rises, %0d falls; %0d group starts checked for unsent scrambled blocks",
                   rises_after_take, falls_after_take, exact_group_checks));
    check(rises_after_take >= 8, $sformatf("only %0d rises right after a transfer",
                                           rises_after_take));
    check(falls_after_take >= 8, $sformatf("only %0d falls right after a transfer",
                                           falls_after_take));
    check(exact_group_checks >= 8, $sformatf("only %0d group starts checked",
                                             exact_group_checks));
    check(exact_blocks > 1000, $sformatf("only %0d lane blocks compared", exact_blocks));
    check_counters("agg_stage_mode_change");
  endtask

  // Wait for the edge at which a source hands over a scrambled block
  task automatic wait_scrambled_take(int source, output bit found);
    longint unsigned start_cycle;
    start_cycle = cycle;
    found = 0;
    while (cycle - start_cycle < MODE_TIMEOUT) begin
      @(posedge clk);
      if (src_rst_n[source] && src_valid[source] && src_ready[source] && !src_raw[source]) begin
        found = 1;
        break;
      end
    end
    check(found, $sformatf("source %0d: no scrambled block taken within %0d cycles of the Leave",
                           source, MODE_TIMEOUT));
  endtask

  // Index of the first marker with last set in a lane log, or -1
  function automatic int first_last_marker(int lane);
    foreach (lane_payload_log[lane][i]) begin
      if (is_marker(lane_log[lane][i][1:0], lane_payload_log[lane][i]) &&
          lane_payload_log[lane][i][MARKER_LAST_BIT]) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Index of a block in a lane log, or -1
  function automatic int log_position(int lane, logic [BLOCK_W-1:0] block);
    foreach (lane_log[lane][i]) begin
      if (lane_log[lane][i] == block) return i;
    end
    return -1;
  endfunction

  // Instance reset while its first scrambled block waits out a Leave
  task automatic test_stage_leave_reset();
    /* verilator no_inline_task */
    int source;
    int lanes;
    int length;
    int marker_index;
    int held_index;
    int markers_checked;
    int off_rounds;
    bit off_lane;
    bit stalled;
    bit found;
    logic [BLOCK_W-1:0] held;
    logic [BLOCK_W-1:0] first_after;
    longint unsigned reset_first;
    longint unsigned start_cycle;
    longint unsigned notices_before;
    longint unsigned next_block_before;
    longint unsigned held_before;
    longint unsigned cuts_before;
    int marker_after_reset;
    int rounds_done;
    logic [31:0] value;
    u_rx.stall_percent = 0;
    exact_check = 1;
    source_setup(0, 8, 40, 10);
    start(1, 1);
    reg_write(AGG_REG_COUNTER_CLEAR, 1);
    counters_cleared(cycle);
    traffic(1);
    first_after = {reset_idle_wire(), SYNC_CTRL};
    marker_after_reset = 0;
    rounds_done = 0;
    markers_checked = 0;
    off_rounds = 0;
    for (int round = 0; round < 12; round++) begin
      lanes = round < 4 ? 1 : round < 8 ? 2 : 4;
      off_lane = lanes < NUM_LANES && round % 4 == 3;
      source = off_lane ? int'($urandom_range(lanes, NUM_LANES - 1)) :
          int'($urandom_range(0, lanes - 1));
      if (off_lane) off_rounds++;
      stalled = round % 2 == 1;
      length = int'($urandom_range(1, 8));
      set_mode(1, lanes);
      wait_mode(1, lanes);
      wait_cycles(int'($urandom_range(200, 600)));

      // Leave, and catch the first scrambled block of the source
      notices_before = u_rx.reset_notices;
      next_block_before = u_rx.after_notice[NOTICE_NEXT_BLOCK];
      held_before = u_rx.held_ahead;
      cuts_before = u_rx.reset_cuts;
      lane_log[source].delete();
      lane_payload_log[source].delete();
      set_mode(0, 0);
      wait_scrambled_take(source, found);
      if (!found) continue;
      held = src_block[source];
      lane_log_on[source] = 1;

      // Hold the last marker round back on stalled lanes, or reset at once
      if (stalled) begin
        u_rx.force_stall = '1;
        repeat (int'($urandom_range(1, 20))) @(posedge clk);
      end
      if (off_lane) info($sformatf("N = %0d: core reset of source %0d, its lane off, for %0d cycles",
                                   lanes, source, length));
      else info($sformatf("N = %0d: core reset of source %0d, its lane in the group, for %0d cycles",
                          lanes, source, length));
      if (stalled) info("every lane stalled from the take of the held block");
      src_rst_n[source] <= 0;
      @(posedge clk);
      reset_first = cycle;
      fork
        begin
          repeat (length - 1) @(posedge clk);
          src_rst_n[source] <= 1;
        end
      join_none
      @(negedge clk);
      check(exact_q[source].size() == 1 && exact_q[source][0] == held, $sformatf(
            "source %0d: %0d scrambled blocks unsent in the first cycle of the reset, expected the one in the stage",
            source, exact_q[source].size()));
      check(first_last_marker(source) < 0, $sformatf(
            "lane %0d took the last marker before the reset of source %0d", source, source));
      if (stalled) begin
        wait_cycles(int'($urandom_range(0, length + 10)));
        u_rx.force_stall = '0;
      end

      // Last or handover marker, the held block, then the first idle after the reset
      start_cycle = cycle;
      forever begin
        held_index = log_position(source, held);
        if (held_index >= 0 && lane_log[source].size() >= held_index + 2) break;
        if (cycle - start_cycle > STAGE_TIMEOUT) break;
        @(negedge clk);
      end
      lane_log_on[source] = 0;
      if (last_round_cycle > reset_first) marker_after_reset++;
      if (held_index < 0 || lane_log[source].size() < held_index + 2) begin
        check(0, $sformatf("lane %0d: %0d blocks, and not the held block followed by another, within %0d cycles",
                           source, lane_log[source].size(), STAGE_TIMEOUT));
      end else begin
        marker_index = first_last_marker(source);
        if (off_lane) begin
          check(held_index == 0 || held_index == 1 && marker_index == 0, $sformatf(
                "lane %0d: %0d blocks other than a handover marker ahead of the held block",
                source, held_index));
        end else begin
          check(held_index >= 1 && marker_index == held_index - 1, $sformatf(
                "lane %0d: the held block is not the next block after the last marker", source));
        end
        if (marker_index >= 0 && marker_index < held_index) begin
          check(lane_payload_log[source][marker_index][9:8] == 2'(source), $sformatf(
                "lane %0d: last marker carries lane number %0d", source,
                lane_payload_log[source][marker_index][9:8]));
          markers_checked++;
        end
        check(lane_log[source][held_index+1] == first_after, $sformatf(
              "lane %0d: block after the held one is %b/%016h, not the first idle after the reset",
              source, lane_log[source][held_index+1][1:0],
              lane_log[source][held_index+1][BLOCK_W-1:2]));
      end
      wait_mode(0, 0);

      // The notice on the independent lane, after the held block
      wait_cycles((MAX_SKEW + 2) * BLOCK_CYCLES + 50);
      check(u_rx.reset_notices == notices_before + 1, $sformatf(
            "source %0d: %0d reset notices, expected 1", source,
            u_rx.reset_notices - notices_before));
      check(u_rx.after_notice[NOTICE_NEXT_BLOCK] == next_block_before + 1, $sformatf(
            "lane %0d: the notice was not followed by a block on the independent lane", source));
      check(u_rx.held_ahead > held_before, $sformatf(
            "lane %0d: no block offered after the reset went ahead of its notice", source));
      check(u_rx.reset_cuts == cuts_before, $sformatf(
            "lane %0d: the notice cut an event, though only an idle was held", source));
      rounds_done++;
    end
    drain("instance resets during a Leave");
    info($sformatf("%0d of 12 resets checked, %0d on lanes that were off, %0d with the last marker round offered after the first cycle of the reset, %0d markers ahead of a held block",
                   rounds_done, off_rounds, marker_after_reset, markers_checked));
    check(rounds_done == 12, $sformatf("only %0d of 12 resets checked", rounds_done));
    check(marker_after_reset >= 4, $sformatf(
          "only %0d resets with the last marker round offered after their first cycle",
          marker_after_reset));
    check(u_rx.aborts_by_reason[ABORT_PROTOCOL] == 0, $sformatf(
          "%0d aborts with reason 1", u_rx.aborts_by_reason[ABORT_PROTOCOL]));
    for (int s = 0; s < NUM_SOURCES; s++) begin
      reg_read(AGG_REG_PROTO_ERRORS0 + 12'(4 * s), value);
      check(value == 0, $sformatf("PROTO_ERRORS%0d reads %0d, expected 0", s, value));
    end
    check_counters("agg_stage_leave_reset");
  endtask
