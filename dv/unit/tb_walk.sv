// Walk and event builder testbench

module tb_walk;
  import tgr_pkg::*;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int TB_ENTRIES = GROUP_ENTRIES;
  localparam int RATE_GROUP = 0;
  localparam int RATE_LENGTH = 500;
  localparam int RATE_SETTLE = 50;
  localparam int RATE_WINDOW = 400;
  localparam int STEP_CYCLES = 4;
  localparam int CROSSING_TIME = 1 << FINE_W;
  localparam int GATE_KINDS = 8;

  // Expected event
  class event_c;
    int id;
    event_desc_t desc;
    bit served;
    int first_row;
    int window;
    int exp_hits;
    bit exp_truncated;
    bit exp_corrected;
    int exp_gated;
    gate_t gate;
    int unsigned exp_set[logic [63:0]];
    int unsigned kept_set[logic [63:0]];
    int unsigned walk_set[logic [63:0]];
  endclass

  // Expected truncation message
  class trunc_c;
    int row;
    int group;
    int tail;
    int count;
    int leaked;
  endclass

  logic clk;
  logic rst_n;

  // Walk ports
  logic wd_valid;
  walk_desc_t wd;
  logic wd_ready;
  logic hr_valid;
  logic [HELD_W-1:0] hr_row;
  logic hr_grant;
  held_t hr_data[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] wk_valid;
  logic [ENTRY_W-1:0] wk_entry[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] wk_grant;
  logic [ENTRY_W-1:0] lnk_next[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] lnk_single;
  logic [NUM_GROUPS-1:0] lnk_double;
  logic [NUM_GROUPS-1:0] rd_valid;
  logic [ENTRY_W-1:0] rd_entry[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] rd_grant;
  hit_t rd_data[NUM_GROUPS];
  logic wmsg_valid;
  walk_msg_t wmsg;
  logic wmsg_ready;
  logic start_valid;
  logic hit_valid;
  walk_hit_t hit;
  logic end_valid;
  logic [WALK_W-1:0] end_slot;
  logic end_truncated;
  logic end_corrected;
  logic [GATED_COUNT_W-1:0] gated_count;
  logic [NUM_WALKS-1:0] credit;
  logic release_valid;
  logic [WALK_W-1:0] release_slot;

  // Event builder ports
  logic ev_valid;
  event_desc_t ev;
  logic ev_ready;
  logic served_done;
  logic item_valid;
  evb_item_t item;
  logic item_ready;
  logic event_sent;
  logic truncated_pulse;

  // Random grant and ready bits
  logic hr_rand_r;
  logic wmsg_rand_r;
  logic item_rand_r;
  logic [NUM_GROUPS-1:0] wk_rand_r;
  logic [NUM_GROUPS-1:0] rd_rand_r;
  logic stall;

  // Memory models
  int link_next_m[NUM_GROUPS][TB_ENTRIES];
  int link_err_m[NUM_GROUPS][TB_ENTRIES];
  int owner_m[NUM_GROUPS][TB_ENTRIES];
  hit_t hit_m[NUM_GROUPS][TB_ENTRIES];
  hit_t rd_stage[NUM_GROUPS];
  logic lnk_stage_valid[NUM_GROUPS];
  logic [ENTRY_W-1:0] lnk_stage_next[NUM_GROUPS];
  logic lnk_stage_single[NUM_GROUPS];
  logic lnk_stage_double[NUM_GROUPS];
  hit_t rd_late[NUM_GROUPS];
  int alloc_ptr[NUM_GROUPS];
  held_t held_m[HELD_ROWS][NUM_GROUPS];
  int row_cross[HELD_ROWS];
  int row_ref[HELD_ROWS];

  // Queues
  event_c expect_q[$];
  event_c wd_q[$];
  event_c desc_q[$];
  event_c hr_ev_q[$];
  int hr_off_q[$];
  trunc_c trunc_q[$];
  event_c slot_ev[NUM_WALKS];
  int dispatch_slot;

  // Settings
  int num_events;
  int max_len;
  int double_pct;
  int single_pct;
  int skip_pct;
  int stall_cycles;
  int gate_pct;
  string test_name;
  bit rate_mode;

  // Progress
  int passed;
  int failed;
  int cycle;
  int last_progress;
  int created;
  int completed;
  int cur_cross;
  int last_made;
  int burst_left;
  int stall_left;
  int served_count;
  int truncated_count;
  int corrected_count;
  int skipped_count;
  int trunc_msgs;
  int done_pulses;
  int release_pulses;
  int sent_pulses;
  int truncated_pulses;
  event_c cur_ev;
  int recv_hits;

  // Gate progress
  int gate_kind_count[GATE_KINDS];
  int gate_on_count;
  int walk_hits;
  int walk_gated;
  int gated_pulses;
  int stalled_gated;
  int model_gated_last;
  int gated_count_seen[NUM_GROUPS+1];
  bit output_full_before;
  int expected_gated;
  int empty_gated_events;
  int edge_before;
  int edge_start;
  int edge_last;
  int edge_stop;

  // Link read rate
  bit rate_open;
  int rate_cycles;
  int rate_reads;
  int last_read_cycle;
  int min_read_gap;

  tgr_walk u_walk (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_wd_valid     (wd_valid),
      .i_wd           (wd),
      .o_wd_ready     (wd_ready),
      .o_hr_valid     (hr_valid),
      .o_hr_row       (hr_row),
      .i_hr_grant     (hr_grant),
      .i_hr_data      (hr_data),
      .o_wk_valid     (wk_valid),
      .o_wk_entry     (wk_entry),
      .i_wk_grant     (wk_grant),
      .i_lnk_next     (lnk_next),
      .i_lnk_single   (lnk_single),
      .i_lnk_double   (lnk_double),
      .o_rd_valid     (rd_valid),
      .o_rd_entry     (rd_entry),
      .i_rd_grant     (rd_grant),
      .i_rd_data      (rd_data),
      .o_wmsg_valid   (wmsg_valid),
      .o_wmsg         (wmsg),
      .i_wmsg_ready   (wmsg_ready),
      .o_start_valid  (start_valid),
      .o_hit_valid    (hit_valid),
      .o_hit          (hit),
      .o_end_valid    (end_valid),
      .o_end_slot     (end_slot),
      .o_end_truncated(end_truncated),
      .o_end_corrected(end_corrected),
      .o_gated_count  (gated_count),
      .i_credit       (credit),
      .i_release_valid(release_valid),
      .i_release_slot (release_slot)
  );

  tgr_evb u_evb (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_ev_valid     (ev_valid),
      .i_ev           (ev),
      .o_ev_ready     (ev_ready),
      .o_served_done  (served_done),
      .i_start_valid  (start_valid),
      .i_hit_valid    (hit_valid),
      .i_hit          (hit),
      .i_end_valid    (end_valid),
      .i_end_slot     (end_slot),
      .i_end_truncated(end_truncated),
      .i_end_corrected(end_corrected),
      .o_credit       (credit),
      .o_release_valid(release_valid),
      .o_release_slot (release_slot),
      .o_item_valid   (item_valid),
      .o_item         (item),
      .i_item_ready   (item_ready),
      .o_event_sent   (event_sent),
      .o_truncated    (truncated_pulse)
  );

  // Grant in the same cycle as the request
  assign hr_grant = hr_valid && hr_rand_r;
  assign wk_grant = wk_valid & wk_rand_r;
  assign rd_grant = rd_valid & rd_rand_r;
  assign wmsg_ready = wmsg_rand_r;
  assign item_ready = item_rand_r && !stall;
  assign stall = (stall_left != 0);

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Record a check result
  // Stop at FAIL_LIMIT failures, because a design that repeats one hit keeps
  // the watchdog satisfied and would otherwise run without end.
  localparam int FAIL_LIMIT = 100;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: cycle %0d: %s", cycle, what);
      if (failed >= FAIL_LIMIT) begin
        $display("tb_walk: stopped after %0d failures", failed);
        $display("tb_walk: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom % 32'(high - low + 1));
  endfunction

  // Draw a fine time, often at the ends of its range
  function automatic logic [FINE_W-1:0] draw_fine();
    int edges[6] = '{
        0,
        1,
        CROSSING_TIME / 2 - 1,
        CROSSING_TIME / 2,
        CROSSING_TIME - 2,
        CROSSING_TIME - 1
    };
    if (random_range(0, 99) < 25) begin
      return FINE_W'(edges[random_range(0, 5)]);
    end
    return FINE_W'($urandom);
  endfunction

  // Apply the gate rule to one hit
  function automatic bit gate_passes(gate_t gate, int offset, int fine);
    int hit_time;
    hit_time = offset * CROSSING_TIME + fine;
    return !gate.on || (hit_time >= int'(gate.start) && hit_time < int'(gate.stop));
  endfunction

  // Build the list of one group of a new crossing
  function automatic void make_list(int crossing, int g, int len, ref int entries[$]);
    int row;
    row = crossing % HELD_ROWS;
    entries = {};
    for (int i = 0; i < len; i++) begin
      int e;
      int owner_row;
      e = alloc_ptr[g];
      alloc_ptr[g] = (alloc_ptr[g] + 1) % TB_ENTRIES;
      owner_row = owner_m[g][e] % HELD_ROWS;
      if (owner_m[g][e] >= 0 && row_cross[owner_row] == owner_m[g][e] && row_ref[owner_row] != 0) begin
        $display("FAIL: testbench entry pool wrapped onto a live list");
        failed++;
      end
      owner_m[g][e] = crossing;
      hit_m[g][e].addr = {2'(g), 11'(e)};
      hit_m[g][e].hitmap = 8'($urandom);
      hit_m[g][e].tot = 32'($urandom);
      hit_m[g][e].fine = draw_fine();
      link_err_m[g][e] = 0;
      link_next_m[g][e] = -1;
      entries.push_back(e);
    end
    for (int i = 0; i + 1 < len; i++) begin
      link_next_m[g][entries[i]] = entries[i+1];
    end
    held_m[row][g].truncated  = 1'b0;
    held_m[row][g].list.head  = (len > 0) ? ENTRY_W'(entries[0]) : ENTRY_W'($urandom);
    held_m[row][g].list.tail  = (len > 0) ? ENTRY_W'(entries[len-1]) : ENTRY_W'($urandom);
    held_m[row][g].list.count = COUNT_W'(len);
  endfunction

  // Build the lists of one new crossing
  function automatic void make_crossing(int crossing);
    int len;
    int entries[$];
    row_cross[crossing%HELD_ROWS] = crossing;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      len = random_range(0, max_len);
      make_list(crossing, g, len, entries);
      if (len >= 2 && random_range(0, 99) < single_pct) begin
        link_err_m[g][entries[random_range(0, len-2)]] = 1;
      end
      if (len >= 2 && random_range(0, 99) < double_pct) begin
        link_err_m[g][entries[random_range(0, len-2)]] = 2;
      end
    end
  endfunction

  // List the hit times of the window of a served event
  function automatic void window_times(event_c e, ref int times[$]);
    times = {};
    for (int k = 0; k < e.window; k++) begin
      int row;
      row = (e.first_row + k) % HELD_ROWS;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        int entry;
        entry = int'(held_m[row][g].list.head);
        for (int i = 0; i < int'(held_m[row][g].list.count) && entry >= 0; i++) begin
          times.push_back(k * CROSSING_TIME + int'(hit_m[g][entry].fine));
          entry = link_next_m[g][entry];
        end
      end
    end
  endfunction

  // Draw the gate and the header flags of an event
  // Kinds: 0 the whole range, 1 512 from 768, 2 across a crossing boundary,
  // 3 past the window, 4 keeping nothing, 5 an end on a hit time, 6 length
  // 1 or 1,024, 7 anything.
  function automatic void draw_gate(event_c e);
    int span;
    int start;
    int length;
    int kind;
    int times  [$];
    span = e.window * CROSSING_TIME;
    start = random_range(0, GATE_START_MAX);
    length = random_range(GATE_LENGTH_MIN, GATE_LENGTH_MAX);
    e.gate.on = (random_range(0, 99) < gate_pct);
    if (e.gate.on) begin
      kind = random_range(0, GATE_KINDS - 1);
      if (e.served) begin
        window_times(e, times);
      end
      unique case (kind)
        0: begin
          start  = 0;
          length = GATE_LENGTH_MAX;
        end
        1: begin
          start  = 768;
          length = 512;
        end
        2: begin
          int boundary;
          boundary = CROSSING_TIME * random_range(1, (e.window > 1) ? e.window - 1 : 1);
          start = boundary - random_range(1, CROSSING_TIME / 2);
          length = random_range(boundary - start + 1, boundary - start + CROSSING_TIME);
        end
        3: begin
          start  = random_range((span > 384) ? span - 384 : 0, (span > 1023) ? 1023 : span - 1);
          length = random_range(span - start + 1, GATE_LENGTH_MAX);
        end
        4: begin
          if (span <= GATE_START_MAX) begin
            start = random_range(span, GATE_START_MAX);
          end else begin
            start = random_range(0, GATE_START_MAX);
            for (int tries = 0; tries < 100 && (start inside {times}); tries++) begin
              start = random_range(0, GATE_START_MAX);
            end
            length = 1;
          end
        end
        5: begin
          if (times.size() != 0) begin
            int t;
            int edge_kind;
            t = times[random_range(0, times.size()-1)];
            edge_kind = random_range(0, 3);
            unique case (edge_kind)
              0: start = t;
              1: start = (t < GATE_START_MAX) ? t + 1 : t;
              2: begin
                start  = (t > 0) ? random_range((t > 400) ? t - 400 : 0, t - 1) : 0;
                length = (t > start) ? t - start : 1;
              end
              default: begin
                start  = random_range((t > 400) ? t - 400 : 0, t);
                length = t + 1 - start;
              end
            endcase
          end
        end
        6: begin
          length = (random_range(0, 1) == 0) ? GATE_LENGTH_MIN : GATE_LENGTH_MAX;
          if (random_range(0, 3) == 0) begin
            start = GATE_START_MAX;
          end
        end
        default: begin
        end
      endcase
      gate_kind_count[kind]++;
      gate_on_count++;
    end
    e.gate.start = TIME_W'(start);
    e.gate.stop  = GATE_W'(start + length);
    e.desc.gate  = e.gate.on;
    e.desc.send  = 1'($urandom);
  endfunction

  // Create the next trigger, served or skipped
  function automatic void make_event();
    event_c e;
    int gap;
    int window;
    bit skip;
    bit burst;
    e = new;
    e.id = created;
    burst = (burst_left != 0);
    gap = burst ? 1 : random_range(0, 3);
    window = burst ? WIN_MAX : random_range(1, WIN_MAX);
    cur_cross += gap;
    skip = !burst && (random_range(0, 99) < skip_pct);
    if (!skip) begin
      for (int c = cur_cross - window + 1; c <= cur_cross; c++) begin
        if (c > last_made && row_ref[c%HELD_ROWS] != 0) begin
          skip = 1'b1;
        end
      end
    end
    e.served = !skip;
    e.window = window;
    e.first_row = (cur_cross - window + 1) % HELD_ROWS;
    e.desc.skipped = skip;
    e.desc.tag = TAG_W'($urandom);
    e.desc.bcid = BCID_W'($urandom);
    e.desc.l1id = L1ID_W'(created);
    e.desc.window = WIN_W'(window);
    e.desc.lost = LOST_W'($urandom);
    if (!skip) begin
      for (int c = last_made + 1; c <= cur_cross; c++) begin
        make_crossing(c);
      end
      if (cur_cross > last_made) begin
        last_made = cur_cross;
      end
      for (int k = 0; k < window; k++) begin
        row_ref[(e.first_row+k)%HELD_ROWS]++;
        hr_ev_q.push_back(e);
        hr_off_q.push_back(k);
      end
      wd_q.push_back(e);
      served_count++;
    end else begin
      skipped_count++;
    end
    draw_gate(e);
    desc_q.push_back(e);
    expect_q.push_back(e);
    if (burst_left != 0) begin
      burst_left--;
    end
    created++;
  endfunction

  // Create a served walk with one long list per crossing in the rate group
  function automatic void make_rate_event(int window);
    event_c e;
    int entries[$];
    e = new;
    e.id = created;
    cur_cross += window;
    for (int c = cur_cross - window + 1; c <= cur_cross; c++) begin
      row_cross[c%HELD_ROWS] = c;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        make_list(c, g, (g == RATE_GROUP) ? RATE_LENGTH : 0, entries);
      end
    end
    last_made = cur_cross;
    e.served = 1'b1;
    e.window = window;
    e.first_row = (cur_cross - window + 1) % HELD_ROWS;
    e.desc.skipped = 1'b0;
    e.desc.tag = TAG_W'($urandom);
    e.desc.bcid = BCID_W'($urandom);
    e.desc.l1id = L1ID_W'(created);
    e.desc.window = WIN_W'(window);
    e.desc.lost = LOST_W'($urandom);
    e.desc.send = 1'b0;
    e.desc.gate = 1'b0;
    e.gate.on = 1'b0;
    e.gate.start = '0;
    e.gate.stop = GATE_W'(GATE_LENGTH_RESET);
    for (int k = 0; k < window; k++) begin
      row_ref[(e.first_row+k)%HELD_ROWS]++;
      hr_ev_q.push_back(e);
      hr_off_q.push_back(k);
    end
    wd_q.push_back(e);
    served_count++;
    desc_q.push_back(e);
    expect_q.push_back(e);
    created++;
  endfunction

  // Work out what a chain over one held list returns
  function automatic void expect_chain(event_c e, int k, int row, int g, held_t h);
    int entry;
    int n;
    entry = int'(h.list.head);
    n = int'(h.list.count);
    if (h.truncated) begin
      e.exp_truncated = 1'b1;
    end
    for (int i = 0; i < n; i++) begin
      logic [63:0] key;
      key = {1'b0, 2'(k), hit_m[g][entry]};
      if (e.walk_set.exists(key)) begin
        e.walk_set[key]++;
      end else begin
        e.walk_set[key] = 1;
      end
      if (gate_passes(e.gate, k, int'(hit_m[g][entry].fine))) begin
        if (e.exp_set.exists(key)) begin
          e.exp_set[key]++;
          e.kept_set[key]++;
        end else begin
          e.exp_set[key]  = 1;
          e.kept_set[key] = 1;
        end
        e.exp_hits++;
      end else begin
        e.exp_gated++;
      end
      if (i == n - 1) begin
        break;
      end
      if (link_err_m[g][entry] == 2) begin
        trunc_c t;
        t = new;
        t.row = row;
        t.group = g;
        t.tail = entry;
        t.count = i + 1;
        t.leaked = n - (i + 1);
        trunc_q.push_back(t);
        e.exp_truncated = 1'b1;
        break;
      end
      if (link_err_m[g][entry] == 1) begin
        e.exp_corrected = 1'b1;
      end
      entry = link_next_m[g][entry];
    end
  endfunction

  // Serve a held-row read
  task automatic serve_held_row();
    event_c e;
    int k;
    int row;
    if (hr_ev_q.size() == 0) begin
      check(0, "held-row read with no walk expecting one");
      return;
    end
    e   = hr_ev_q.pop_front();
    k   = hr_off_q.pop_front();
    row = (e.first_row + k) % HELD_ROWS;
    check(int'(hr_row) == row, $sformatf("held row %0d read, %0d expected", hr_row, row));
    for (int g = 0; g < NUM_GROUPS; g++) begin
      hr_data[g] <= held_m[row][g];
      expect_chain(e, k, row, g, held_m[row][g]);
    end
  endtask

  // Take a walk message as the expire would
  task automatic take_message();
    int row;
    int g;
    bit found;
    row = int'(wmsg.row);
    g   = int'(wmsg.group);
    if (wmsg.is_trunc) begin
      trunc_msgs++;
      found = 1'b0;
      for (int i = 0; i < trunc_q.size(); i++) begin
        if (!found && trunc_q[i].row == row && trunc_q[i].group == g
            && trunc_q[i].tail == int'(wmsg.tail) && trunc_q[i].count == int'(wmsg.count)
            && trunc_q[i].leaked == int'(wmsg.leaked)) begin
          trunc_q.delete(i);
          found = 1'b1;
        end
      end
      check(found, $sformatf(
            "unexpected truncation row %0d group %0d tail %0d count %0d leaked %0d",
            row,
            g,
            wmsg.tail,
            wmsg.count,
            wmsg.leaked
            ));
      check(row_ref[row] != 0, $sformatf("truncation for row %0d after its last walk", row));
      if (!held_m[row][g].truncated) begin
        held_m[row][g].truncated  = 1'b1;
        held_m[row][g].list.tail  = wmsg.tail;
        held_m[row][g].list.count = wmsg.count;
      end
    end else begin
      check(row_ref[row] != 0, $sformatf("row done for row %0d with no walk on it", row));
      if (row_ref[row] != 0) begin
        row_ref[row]--;
      end
      if (row_ref[row] == 0) begin
        bit pending;
        pending = 1'b0;
        foreach (trunc_q[i]) begin
          if (trunc_q[i].row == row) begin
            pending = 1'b1;
          end
        end
        check(!pending, $sformatf("row %0d done before its truncation", row));
      end
    end
  endtask

  // Check one engine head that leaves its queue, sent or dropped
  // The probe reads the pops of the walk only to know when a head leaves;
  // the gate is applied by the model. Returns 1 if the model gates the head.
  function automatic bit check_engine_pop(walk_hit_t head);
    event_c e;
    logic [63:0] key;
    bit keep;
    int hit_time;
    e = slot_ev[int'(head.slot)];
    if (e == null) begin
      check(0, $sformatf("engine hit for slot %0d with no walk", head.slot));
      return 1'b0;
    end
    walk_hits++;
    key = {1'b0, head.offset, head.hit};
    if (e.walk_set.exists(key) && e.walk_set[key] != 0) begin
      e.walk_set[key]--;
    end else begin
      check(0, $sformatf(
            "event %0d walk hit offset %0d addr %0h fine %0d not expected",
            e.id,
            head.offset,
            head.hit.addr,
            head.hit.fine
            ));
    end
    hit_time = int'(head.offset) * CROSSING_TIME + int'(head.hit.fine);
    keep = gate_passes(e.gate, int'(head.offset), int'(head.hit.fine));
    if (!keep) begin
      walk_gated++;
    end
    if (e.gate.on) begin
      if (hit_time + 1 == int'(e.gate.start)) edge_before++;
      if (hit_time == int'(e.gate.start)) edge_start++;
      if (hit_time + 1 == int'(e.gate.stop)) edge_last++;
      if (hit_time == int'(e.gate.stop)) edge_stop++;
    end
    return !keep;
  endfunction

  // Check one hit that the walk sends against its event and gate
  task automatic check_walk_hit();
    event_c e;
    logic [63:0] key;
    int hit_time;
    e = slot_ev[int'(hit.slot)];
    if (e == null) begin
      check(0, $sformatf("walk hit for slot %0d with no walk", hit.slot));
      return;
    end
    key = {1'b0, hit.offset, hit.hit};
    hit_time = int'(hit.offset) * CROSSING_TIME + int'(hit.hit.fine);
    check(gate_passes(e.gate, int'(hit.offset), int'(hit.hit.fine)), $sformatf(
          "event %0d sends a gated hit at time %0d, gate on %0b from %0d to %0d",
          e.id,
          hit_time,
          e.gate.on,
          e.gate.start,
          e.gate.stop
          ));
    if (e.kept_set.exists(key) && e.kept_set[key] != 0) begin
      e.kept_set[key]--;
    end else begin
      check(0, $sformatf(
            "event %0d sent hit offset %0d addr %0h fine %0d not expected",
            e.id,
            hit.offset,
            hit.hit.addr,
            hit.hit.fine
            ));
    end
  endtask

  // Check one event item
  task automatic take_item();
    last_progress = cycle;
    unique case (item.kind)
      ITEM_HEADER: begin
        check(cur_ev == null, "header inside an event");
        if (expect_q.size() == 0) begin
          check(0, "header with no event expected");
        end else begin
          cur_ev = expect_q.pop_front();
          recv_hits = 0;
          check(item.header == cur_ev.desc, $sformatf("header of event %0d", cur_ev.id));
        end
      end
      ITEM_HIT: begin
        logic [63:0] key;
        key = {1'b0, item.offset, item.hit};
        if (cur_ev == null) begin
          check(0, "hit outside an event");
        end else begin
          recv_hits++;
          if (cur_ev.exp_set.exists(key) && cur_ev.exp_set[key] != 0) begin
            cur_ev.exp_set[key]--;
          end else begin
            check(0, $sformatf(
                  "event %0d unexpected hit offset %0d addr %0h fine %0d",
                  cur_ev.id,
                  item.offset,
                  item.hit.addr,
                  item.hit.fine
                  ));
          end
        end
      end
      ITEM_TRAILER: begin
        if (cur_ev == null) begin
          check(0, "trailer outside an event");
        end else begin
          int missing;
          missing = 0;
          foreach (cur_ev.exp_set[key]) begin
            missing += int'(cur_ev.exp_set[key]);
          end
          check(missing == 0, $sformatf("event %0d missing %0d hits", cur_ev.id, missing));
          missing = 0;
          foreach (cur_ev.walk_set[key]) begin
            missing += int'(cur_ev.walk_set[key]);
          end
          check(missing == 0, $sformatf("event %0d walk missing %0d hits", cur_ev.id, missing));
          missing = 0;
          foreach (cur_ev.kept_set[key]) begin
            missing += int'(cur_ev.kept_set[key]);
          end
          check(missing == 0, $sformatf("event %0d walk did not send %0d hits", cur_ev.id, missing
                ));
          expected_gated += cur_ev.exp_gated;
          check(gated_pulses >= expected_gated, $sformatf(
                "event %0d trailer taken with %0d gated hits counted, %0d expected so far",
                cur_ev.id,
                gated_pulses,
                expected_gated
                ));
          if (cur_ev.exp_hits == 0 && cur_ev.exp_gated != 0) begin
            empty_gated_events++;
          end
          check(recv_hits == cur_ev.exp_hits, $sformatf(
                "event %0d got %0d hits, %0d expected", cur_ev.id, recv_hits, cur_ev.exp_hits));
          check(int'(item.trailer.hits) == recv_hits, $sformatf(
                "event %0d trailer count %0d", cur_ev.id, item.trailer.hits));
          check(item.trailer.truncated == cur_ev.exp_truncated, $sformatf(
                "event %0d truncated flag %0d", cur_ev.id, item.trailer.truncated));
          check(item.trailer.corrected == cur_ev.exp_corrected, $sformatf(
                "event %0d corrected flag %0d", cur_ev.id, item.trailer.corrected));
          check(item.trailer.tag == cur_ev.desc.tag, $sformatf("event %0d trailer tag", cur_ev.id));
          if (cur_ev.exp_truncated) begin
            truncated_count++;
          end
          if (cur_ev.exp_corrected) begin
            corrected_count++;
          end
          completed++;
          if (completed % 50 == 0) begin
            $display("tb_walk: %0d events checked at cycle %0d", completed, cycle);
          end
          cur_ev = null;
        end
      end
      default: begin
        check(0, "unknown item kind");
      end
    endcase
  endtask

  // Run the models on every clock
  always @(posedge clk) begin
    cycle++;
    hr_rand_r   <= rate_mode || (random_range(0, 99) < 70);
    wmsg_rand_r <= rate_mode || (random_range(0, 99) < 60);
    item_rand_r <= rate_mode || (random_range(0, 99) < 75);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      wk_rand_r[g] <= rate_mode || (random_range(0, 99) < 70);
      rd_rand_r[g] <= rate_mode || (random_range(0, 99) < 80);
    end

    if (rst_n) begin
      // Answer link reads after two cycles and data reads after three
      // A cycle without a response carries a random pointer and no error flag.
      for (int g = 0; g < NUM_GROUPS; g++) begin
        lnk_stage_valid[g] <= wk_valid[g] && wk_grant[g];
        if (wk_valid[g] && wk_grant[g]) begin
          int e;
          e = int'(wk_entry[g]);
          check(link_next_m[g][e] >= 0, $sformatf("group %0d link of tail entry %0d read", g, e));
          lnk_stage_next[g]   <= ENTRY_W'(link_next_m[g][e] < 0 ? 0 : link_next_m[g][e]);
          lnk_stage_single[g] <= (link_err_m[g][e] == 1);
          lnk_stage_double[g] <= (link_err_m[g][e] == 2);
        end else begin
          lnk_stage_next[g]   <= ENTRY_W'($urandom);
          lnk_stage_single[g] <= 1'b0;
          lnk_stage_double[g] <= 1'b0;
        end
        lnk_next[g]   <= lnk_stage_valid[g] ? lnk_stage_next[g] : ENTRY_W'($urandom);
        lnk_single[g] <= lnk_stage_valid[g] && lnk_stage_single[g];
        lnk_double[g] <= lnk_stage_valid[g] && lnk_stage_double[g];
        if (rd_valid[g] && rd_grant[g]) begin
          rd_stage[g] <= hit_m[g][int'(rd_entry[g])];
        end else begin
          rd_stage[g] <= hit_t'(HIT_W'({$urandom, $urandom}));
        end
        rd_late[g] <= rd_stage[g];
        rd_data[g] <= rd_late[g];
      end

      // Count link reads of the rate group
      if (rate_open) begin
        rate_cycles++;
      end
      if (wk_valid[RATE_GROUP] && wk_grant[RATE_GROUP]) begin
        if (rate_open) begin
          rate_reads++;
        end
        if (last_read_cycle >= 0 && cycle - last_read_cycle < min_read_gap) begin
          min_read_gap = cycle - last_read_cycle;
        end
        last_read_cycle = cycle;
      end

      // Held rows, then messages
      if (hr_valid && hr_grant) begin
        serve_held_row();
      end else begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          hr_data[g] <= held_t'($bits(held_t)'({$urandom, $urandom}));
        end
      end
      if (wmsg_valid && wmsg_ready) begin
        take_message();
      end

      // Engine pops, walk hits, then event items
      // The gated count follows its pops by one cycle.
      begin
        int model_gated;
        model_gated = 0;
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (u_walk.hit_pop[g]) begin
            model_gated += int'(check_engine_pop(u_walk.hit_head[g]));
          end
        end
        check(int'(gated_count) == model_gated_last, $sformatf(
              "gated count %0d, %0d heads gated by the model a cycle before",
              gated_count,
              model_gated_last
              ));
        model_gated_last = model_gated;
      end
      if (hit_valid) begin
        check_walk_hit();
      end
      // Count gated drops made while the output buffer of the builder was full
      // The probe reads the buffer state of the cycle before this edge.
      if (gated_count != 0) begin
        gated_pulses += int'(gated_count);
        if (output_full_before) begin
          stalled_gated += int'(gated_count);
        end
      end
      if (int'(gated_count) <= NUM_GROUPS) begin
        gated_count_seen[gated_count]++;
      end
      output_full_before = !u_evb.out_ready;
      if (item_valid && item_ready) begin
        take_item();
      end

      // Counter and release pulses
      if (served_done) done_pulses++;
      if (release_valid) begin
        release_pulses++;
        slot_ev[int'(release_slot)] = null;
      end
      if (event_sent) sent_pulses++;
      if (truncated_pulse) truncated_pulses++;

      // Dispatches in order
      if (wd_valid && wd_ready) begin
        check(slot_ev[dispatch_slot] == null, $sformatf("walk into busy slot %0d", dispatch_slot));
        slot_ev[dispatch_slot] = wd_q.pop_front();
        dispatch_slot = (dispatch_slot + 1) % NUM_WALKS;
      end
      if (!wd_valid || wd_ready) begin
        if (wd_q.size() != 0 && (rate_mode || random_range(0, 99) < 50)) begin
          wd_valid <= 1'b1;
          wd.first_row <= HELD_W'(wd_q[0].first_row);
          wd.window <= WIN_W'(wd_q[0].window);
          wd.gate <= wd_q[0].gate;
        end else begin
          wd_valid <= 1'b0;
        end
      end

      // Descriptors in order
      if (ev_valid && ev_ready) begin
        void'(desc_q.pop_front());
      end
      if (!ev_valid || ev_ready) begin
        if (desc_q.size() != 0 && (rate_mode || random_range(0, 99) < 60)) begin
          ev_valid <= 1'b1;
          ev <= desc_q[0].desc;
        end else begin
          ev_valid <= 1'b0;
        end
      end

      // Triggers, with a burst of overlapping windows under a stalled sink
      if (stall_left != 0) begin
        stall_left--;
        last_progress = cycle;
      end
      if (created < num_events && (created - completed) < 12 && random_range(0, 99) < 10) begin
        if (created == num_events / 3 || created == (2 * num_events) / 3) begin
          burst_left = 8;
          stall_left = stall_cycles;
          $display("tb_walk: burst of overlapping walks with the sink stalled at event %0d",
                   created);
        end
        make_event();
      end
    end
  end

  // Stop on a hang
  always @(posedge clk) begin
    if (rst_n && !stall && (cycle - last_progress) > WATCHDOG_CYCLES) begin
      check(0, $sformatf(
            "no progress for %0d cycles, %0d of %0d events done",
            WATCHDOG_CYCLES,
            completed,
            num_events
            ));
      finish_test();
    end
  end

  // Measure the link reads of one walk in the rate group
  task automatic measure_rate(input int window, output int reads, output int cycles);
    last_read_cycle = -1;
    min_read_gap = WATCHDOG_CYCLES;
    make_rate_event(window);
    wait (last_read_cycle >= 0);
    repeat (RATE_SETTLE) @(posedge clk);
    rate_cycles = 0;
    rate_reads  = 0;
    rate_open   = 1'b1;
    repeat (RATE_WINDOW) @(posedge clk);
    rate_open = 1'b0;
    reads = rate_reads;
    cycles = rate_cycles;
    wait (completed == created);
    repeat (20) @(posedge clk);
  endtask

  // Run one chain, then four chains, in the rate group
  task automatic run_rate();
    int reads;
    int cycles;
    $display("tb_walk: one chain of %0d entries in group %0d", RATE_LENGTH, RATE_GROUP);
    measure_rate(1, reads, cycles);
    $display("tb_walk: one chain: %0d link reads in %0d cycles, %0.3f a cycle", reads, cycles,
             real'(reads) / real'(cycles));
    check(cycles >= RATE_WINDOW - 1, $sformatf("one chain measured over %0d cycles", cycles));
    check(reads * STEP_CYCLES <= cycles + STEP_CYCLES - 1, $sformatf(
          "one chain read %0d links in %0d cycles, faster than one every %0d",
          reads,
          cycles,
          STEP_CYCLES
          ));
    check(min_read_gap >= STEP_CYCLES, $sformatf(
          "one chain read two links %0d cycles apart", min_read_gap));

    $display("tb_walk: %0d chains of %0d entries in group %0d", WIN_MAX, RATE_LENGTH, RATE_GROUP);
    measure_rate(WIN_MAX, reads, cycles);
    $display("tb_walk: %0d chains: %0d link reads in %0d cycles, %0.3f a cycle", WIN_MAX, reads,
             cycles, real'(reads) / real'(cycles));
    check(cycles >= RATE_WINDOW - 1, $sformatf(
          "%0d chains measured over %0d cycles", WIN_MAX, cycles));
    check(reads >= cycles, $sformatf(
          "%0d chains read %0d links in %0d cycles, below one a cycle", WIN_MAX, reads, cycles));
  endtask

  task automatic finish_test();
    int live_rows;
    live_rows = 0;
    for (int r = 0; r < HELD_ROWS; r++) begin
      if (row_ref[r] != 0) begin
        live_rows++;
      end
    end
    check(live_rows == 0, $sformatf("%0d held rows still referenced", live_rows));
    check(trunc_q.size() == 0, $sformatf("%0d truncation messages never sent", trunc_q.size()));
    check(expect_q.size() == 0, $sformatf("%0d events never emitted", expect_q.size()));
    check(done_pulses == served_count, $sformatf(
          "served done %0d, %0d expected", done_pulses, served_count));
    check(release_pulses == served_count, $sformatf("releases %0d", release_pulses));
    check(sent_pulses == created, $sformatf("event pulses %0d", sent_pulses));
    check(truncated_pulses == truncated_count, $sformatf(
          "truncated pulses %0d, %0d expected", truncated_pulses, truncated_count));
    check(!wmsg_valid, "walk messages left over");
    check(gated_pulses == expected_gated, $sformatf(
          "gated count sums to %0d, %0d gated hits expected", gated_pulses, expected_gated));
    check(walk_gated == expected_gated, $sformatf(
          "model gated %0d engine heads, %0d expected", walk_gated, expected_gated));
    if (gate_pct > 0 && num_events >= 100) begin
      for (int k = 0; k < GATE_KINDS; k++) begin
        check(gate_kind_count[k] > 0, $sformatf("no gate of kind %0d was drawn", k));
      end
      check(walk_gated > 0 && walk_gated < walk_hits, "gate never split the hits");
      check(empty_gated_events > 0, "no event had every hit gated");
      check(edge_before > 0 && edge_start > 0 && edge_last > 0 && edge_stop > 0, $sformatf(
            "gate ends not reached: %0d before, %0d at start, %0d last, %0d at stop",
            edge_before,
            edge_start,
            edge_last,
            edge_stop
            ));
      if (stall_cycles > 0) begin
        check(stalled_gated > 0, "no gated hit was dropped with the output buffer full");
      end
      check(gated_count_seen[NUM_GROUPS] > 0, $sformatf(
            "never %0d gated hits dropped in one cycle", NUM_GROUPS));
    end
    $display("tb_walk: cycles with 0 to %0d gated hits dropped: %0d %0d %0d %0d %0d", NUM_GROUPS,
             gated_count_seen[0], gated_count_seen[1], gated_count_seen[2], gated_count_seen[3],
             gated_count_seen[4]);
    $display("tb_walk: %0d events with the gate on, kinds %0d %0d %0d %0d %0d %0d %0d %0d",
             gate_on_count, gate_kind_count[0], gate_kind_count[1], gate_kind_count[2],
             gate_kind_count[3], gate_kind_count[4], gate_kind_count[5], gate_kind_count[6],
             gate_kind_count[7]);
    $display(
        "tb_walk: %0d walk hits, %0d gated (%0d with the output buffer full), %0d events with every hit gated",
        walk_hits, walk_gated, stalled_gated, empty_gated_events);
    $display("tb_walk: gate ends hit: %0d before start, %0d at start, %0d last, %0d at stop",
             edge_before, edge_start, edge_last, edge_stop);
    if (double_pct > 0 && max_len >= 2) begin
      check(truncated_count > 0, "no truncated event was produced");
    end
    if (single_pct > 0 && max_len >= 2) begin
      check(corrected_count > 0, "no corrected event was produced");
    end
    $display(
        "tb_walk: %0d events (%0d served, %0d skipped, %0d truncated, %0d corrected), %0d truncation messages",
        created, served_count, skipped_count, truncated_count, corrected_count, trunc_msgs);
    $display("tb_walk: %0d passed, %0d failed", passed, failed);
    $finish;
  endtask

  // Reset, run, finish
  initial begin
    if (!$value$plusargs("events=%d", num_events)) num_events = 300;
    if (!$value$plusargs("max_len=%d", max_len)) max_len = 8;
    if (!$value$plusargs("double_pct=%d", double_pct)) double_pct = 3;
    if (!$value$plusargs("single_pct=%d", single_pct)) single_pct = 5;
    if (!$value$plusargs("skip_pct=%d", skip_pct)) skip_pct = 20;
    if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 4000;
    if (!$value$plusargs("gate_pct=%d", gate_pct)) gate_pct = 75;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rate_mode = (test_name == "rate");
    if (rate_mode) begin
      num_events = 0;
      double_pct = 0;
      single_pct = 0;
      $display("tb_walk: link read rate with every read granted and every item taken");
    end else begin
      $display("tb_walk: %0d events, lists up to %0d, %0d%% double and %0d%% single link errors",
               num_events, max_len, double_pct, single_pct);
      $display("tb_walk: gate on in %0d%% of events", gate_pct);
    end

    passed = 0;
    failed = 0;
    cycle = 0;
    last_progress = 0;
    created = 0;
    completed = 0;
    cur_cross = 10;
    last_made = 5;
    burst_left = 0;
    stall_left = 0;
    cur_ev = null;
    rate_open = 1'b0;
    rate_cycles = 0;
    rate_reads = 0;
    last_read_cycle = -1;
    min_read_gap = WATCHDOG_CYCLES;
    dispatch_slot = 0;
    for (int s = 0; s < NUM_WALKS; s++) begin
      slot_ev[s] = null;
    end
    for (int k = 0; k < GATE_KINDS; k++) begin
      gate_kind_count[k] = 0;
    end
    gate_on_count = 0;
    walk_hits = 0;
    walk_gated = 0;
    gated_pulses = 0;
    stalled_gated = 0;
    output_full_before = 1'b0;
    model_gated_last = 0;
    for (int k = 0; k <= NUM_GROUPS; k++) begin
      gated_count_seen[k] = 0;
    end
    expected_gated = 0;
    empty_gated_events = 0;
    edge_before = 0;
    edge_start = 0;
    edge_last = 0;
    edge_stop = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      alloc_ptr[g] = 0;
      for (int e = 0; e < TB_ENTRIES; e++) begin
        link_next_m[g][e] = -1;
        link_err_m[g][e] = 0;
        owner_m[g][e] = -1;
      end
    end
    for (int r = 0; r < HELD_ROWS; r++) begin
      row_ref[r]   = 0;
      row_cross[r] = -1;
    end

    rst_n = 1'b0;
    wd_valid = 1'b0;
    wd = '0;
    ev_valid = 1'b0;
    ev = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      hr_data[g] = '0;
      lnk_next[g] = '0;
      rd_data[g] = '0;
      rd_stage[g] = '0;
      rd_late[g] = '0;
      lnk_stage_valid[g] = 1'b0;
      lnk_stage_next[g] = '0;
      lnk_stage_single[g] = 1'b0;
      lnk_stage_double[g] = 1'b0;
    end
    lnk_single = '0;
    lnk_double = '0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_walk: reset released");

    if (rate_mode) begin
      run_rate();
    end else begin
      wait (completed == num_events);
      repeat (200) @(posedge clk);
    end
    finish_test();
  end

endmodule
