// Bucket unit testbench

module tb_bucket;
  import tgr_pkg::*;

  localparam int CYCLES = 20000;
  localparam int PHASE_CYCLES = 500;
  localparam int SETTLE = 8;
  localparam int WINDOW = 4;
  localparam int HALF = GROUP_ENTRIES / 2;
  localparam int PF = 0;
  localparam int WK = 1;
  localparam int FAULT_GROUP = 1;
  localparam int CODE_W = LINK_W;
  localparam int SCRIPT_TAIL = 6;
  localparam int CLASH_PERCENT = 30;
  localparam int CLASH_MIN = 100;

  logic clk;
  logic rst_n;
  int cycle;
  int passed;
  int failed;
  int errors;
  int seed;

  // DUT ports
  logic [NUM_GROUPS-1:0] op_valid;
  bucket_op_t [NUM_GROUPS-1:0] op;
  logic [NUM_GROUPS-1:0] dec_valid;
  decide_t [NUM_GROUPS-1:0] dec;
  logic [NUM_GROUPS-1:0] pf_valid;
  logic [NUM_GROUPS-1:0][ENTRY_W-1:0] pf_entry;
  logic [NUM_GROUPS-1:0] pf_follow;
  logic [NUM_GROUPS-1:0] pf_grant;
  logic [NUM_GROUPS-1:0] pf_expect;
  logic [NUM_GROUPS-1:0] wk_valid;
  logic [NUM_GROUPS-1:0][ENTRY_W-1:0] wk_entry;
  logic [NUM_GROUPS-1:0] wk_grant;
  logic [NUM_GROUPS-1:0][ENTRY_W-1:0] lnk_next;
  logic [NUM_GROUPS-1:0] lnk_single;
  logic [NUM_GROUPS-1:0] lnk_double;
  logic [NUM_GROUPS-1:0] sw_valid;
  logic [NUM_GROUPS-1:0][ENTRY_W-1:0] sw_entry;
  logic [NUM_GROUPS-1:0][ENTRY_W-1:0] sw_next;
  logic [NUM_GROUPS-1:0] sw_ready;
  logic [NUM_GROUPS-1:0] corrected;
  logic [NUM_GROUPS-1:0] uncorrectable;

  // Directory and link model
  bit dir_live[NUM_GROUPS][RING_SLOTS];
  list_t dir_list[NUM_GROUPS][RING_SLOTS];
  int tail_uses[NUM_GROUPS][GROUP_ENTRIES];
  logic [ENTRY_W-1:0] link_value[NUM_GROUPS][GROUP_ENTRIES];
  bit link_known[NUM_GROUPS][GROUP_ENTRIES];
  int link_time[NUM_GROUPS][GROUP_ENTRIES];
  int known_entries[NUM_GROUPS][$];
  decide_t dec_expect[NUM_GROUPS][$];

  // Stimulus state
  int seq_lo[NUM_GROUPS];
  int seq_hi[NUM_GROUPS];
  int last_seq[NUM_GROUPS];
  int op_percent;
  bit read_active[NUM_GROUPS][2];
  int read_wait[NUM_GROUPS][2];
  int pf_target[NUM_GROUPS];
  bit follow_late[NUM_GROUPS];
  int follows_taken;
  int late_follows_taken;
  int late_follows_after_walk;
  int follows_retried;
  int follows_dropped;

  // Link reads granted this cycle, last cycle and two cycles ago
  typedef struct {
    bit valid;
    bit prefetch;
    bit performed;
    int entry;
    logic [ENTRY_W-1:0] next;
  } link_read_t;
  link_read_t read_now [NUM_GROUPS];
  link_read_t read_last[NUM_GROUPS];
  link_read_t read_due [NUM_GROUPS];

  // Link writes taken last cycle, this cycle and next cycle
  typedef struct {
    bit valid;
    bit splice;
    int entry;
    logic [ENTRY_W-1:0] next;
  } link_write_t;
  link_write_t write_last[NUM_GROUPS];
  link_write_t append_due[NUM_GROUPS];
  link_write_t append_new[NUM_GROUPS];

  // Reads that meet a write of their word
  int same_splice;
  int same_append;
  int after_splice;
  int after_append;
  int before_splice;
  int before_append;

  // Directed reads of the fault group, one request a cycle
  typedef struct {
    bit prefetch;
    bit walk;
    bit follow;
    bit awaited;
    int entry;
  } script_step_t;
  script_step_t script[$];
  bit script_granted[$];
  bit script_requested[$];
  logic [ENTRY_W-1:0] script_next[$];
  logic script_single[$];
  logic script_double[$];
  logic script_corrected_pulse[$];
  logic script_uncorrectable_pulse[$];
  int script_corrected;
  int script_uncorrectable;
  int reads_checked;
  int decides_checked;
  int splices_taken;
  int links_appended;

  tgr_bucket dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_op_valid     (op_valid),
      .i_op           (op),
      .o_dec_valid    (dec_valid),
      .o_dec          (dec),
      .i_pf_valid     (pf_valid),
      .i_pf_entry     (pf_entry),
      .i_pf_follow    (pf_follow),
      .o_pf_grant     (pf_grant),
      .i_wk_valid     (wk_valid),
      .i_wk_entry     (wk_entry),
      .o_wk_grant     (wk_grant),
      .o_lnk_next     (lnk_next),
      .o_lnk_single   (lnk_single),
      .o_lnk_double   (lnk_double),
      .i_pf_expect    (pf_expect),
      .i_sw_valid     (sw_valid),
      .i_sw_entry     (sw_entry),
      .i_sw_next      (sw_next),
      .o_sw_ready     (sw_ready),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Record one test result
  task automatic finish_test(input string name);
    if (errors == 0) begin
      passed++;
      $display("tb_bucket: %s passed", name);
    end else begin
      failed++;
      $display("FAIL tb_bucket: %s failed with %0d errors", name, errors);
    end
    errors = 0;
  endtask

  // Report a mismatch
  task automatic report(input string message);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %s at cycle %0d", message, cycle);
    end
  endtask

  // Draw a percentage event
  function automatic bit chance(input int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Check whether a read of an entry is requested or was granted last cycle
  function automatic bit read_busy(input int g, input int entry);
    return (read_active[g][PF] && (pf_target[g] == entry)) ||
        (read_active[g][WK] && (int'(wk_entry[g]) == entry)) ||
        (read_last[g].valid && (read_last[g].entry == entry));
  endfunction

  // Write a link in the model
  task automatic model_link(input int g, input int entry, input logic [ENTRY_W-1:0] next);
    if (!link_known[g][entry]) begin
      known_entries[g].push_back(entry);
    end
    link_known[g][entry] = 1'b1;
    link_value[g][entry] = next;
    link_time[g][entry]  = cycle;
  endtask

  // Apply an append to the model
  task automatic model_append(input int g, input int slot, input int entry);
    if (!dir_live[g][slot]) begin
      dir_live[g][slot] = 1'b1;
      dir_list[g][slot].head = ENTRY_W'(entry);
      dir_list[g][slot].count = COUNT_W'(1);
    end else begin
      // Take the link write in the update stage, a cycle after the op
      append_new[g].valid  = 1'b1;
      append_new[g].splice = 1'b0;
      append_new[g].entry  = int'(dir_list[g][slot].tail);
      append_new[g].next   = ENTRY_W'(entry);
      tail_uses[g][dir_list[g][slot].tail]--;
      dir_list[g][slot].count = dir_list[g][slot].count + 1'b1;
      links_appended++;
    end
    dir_list[g][slot].tail = ENTRY_W'(entry);
    tail_uses[g][entry]++;
  endtask

  // Apply a decide to the model
  task automatic model_decide(input int g, input int slot);
    decide_t result;
    result.seq = SEQ_W'(slot);
    if (dir_live[g][slot]) begin
      result.list = dir_list[g][slot];
      tail_uses[g][dir_list[g][slot].tail]--;
    end else begin
      result.list = '0;
    end
    dir_live[g][slot] = 1'b0;
    dec_expect[g].push_back(result);
  endtask

  // Clear the model after a core reset
  task automatic model_reset();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int s = 0; s < RING_SLOTS; s++) begin
        dir_live[g][s] = 1'b0;
      end
      for (int e = 0; e < GROUP_ENTRIES; e++) begin
        tail_uses[g][e] = 0;
      end
      dec_expect[g].delete();
      seq_lo[g] = 0;
      seq_hi[g] = 1;
      last_seq[g] = 0;
      read_active[g][PF] = 1'b0;
      read_active[g][WK] = 1'b0;
      read_wait[g][PF] = 0;
      read_wait[g][WK] = 0;
      read_now[g] = '{default: 0};
      read_last[g] = '{default: 0};
      read_due[g] = '{default: 0};
      write_last[g] = '{default: 0};
      append_due[g] = '{default: 0};
      append_new[g] = '{default: 0};
      pf_follow[g] = 1'b0;
      follow_late[g] = 1'b0;
      pf_expect[g] = 1'b0;
    end
  endtask

  // Find a settled entry for a read
  function automatic int pick_read_entry(input int g);
    int entry;
    if (known_entries[g].size() == 0) begin
      return -1;
    end
    for (int attempt = 0; attempt < 4; attempt++) begin
      entry = known_entries[g][$urandom_range(known_entries[g].size()-1)];
      if ((cycle - link_time[g][entry] >= SETTLE) && (tail_uses[g][entry] == 0) && !read_busy(
              g, entry
          )) begin
        return entry;
      end
    end
    return -1;
  endfunction

  // Drive one group's op for this cycle
  task automatic drive_op(input int g);
    int slot;
    int entry;
    op_valid[g] = 1'b0;
    op[g] = '0;
    if ((seq_hi[g] - seq_lo[g] < WINDOW) && chance(10)) begin
      seq_hi[g]++;
    end
    if (!chance(op_percent)) begin
      return;
    end
    if (chance(12)) begin
      slot = seq_lo[g] % RING_SLOTS;
      op_valid[g] = 1'b1;
      op[g].is_decide = 1'b1;
      op[g].seq = SEQ_W'(slot);
      model_decide(g, slot);
      seq_lo[g]++;
      if (seq_hi[g] == seq_lo[g]) begin
        seq_hi[g]++;
      end
      return;
    end
    if (chance(70) && (last_seq[g] >= seq_lo[g]) && (last_seq[g] < seq_hi[g])) begin
      slot = last_seq[g];
    end else begin
      slot = seq_lo[g] + $urandom_range(seq_hi[g] - seq_lo[g] - 1);
    end
    entry = $urandom_range(HALF - 1);
    if (read_busy(g, entry)) begin
      return;
    end
    last_seq[g] = slot;
    slot = slot % RING_SLOTS;
    op_valid[g] = 1'b1;
    op[g].is_decide = 1'b0;
    op[g].seq = SEQ_W'(slot);
    op[g].entry = ENTRY_W'(entry);
    model_append(g, slot, entry);
  endtask

  // Drive one group's splice write
  task automatic drive_splice(input int g);
    int entry;
    if (sw_valid[g] || !chance(20)) begin
      return;
    end
    entry = HALF + $urandom_range(HALF - 1);
    if (read_busy(g, entry)) begin
      return;
    end
    sw_valid[g] = 1'b1;
    sw_entry[g] = ENTRY_W'(entry);
    sw_next[g]  = ENTRY_W'($urandom_range(GROUP_ENTRIES - 1));
  endtask

  // Check that a followed pointer names a settled word nobody writes
  function automatic bit follow_ok(input int g, input int entry);
    return link_known[g][entry] && (cycle - link_time[g][entry] >= SETTLE) &&
        (tail_uses[g][entry] == 0) && !(sw_valid[g] && (int'(sw_entry[g]) == entry));
  endfunction

  // Request a follow of the given read's pointer
  task automatic start_follow(input int g, input link_read_t source, input bit late);
    read_active[g][PF] = 1'b1;
    read_wait[g][PF] = 0;
    pf_follow[g] = 1'b1;
    follow_late[g] = late;
    pf_target[g] = int'(source.next);
    pf_entry[g] = ENTRY_W'($urandom);
  endtask

  // Aim a read at a word written last cycle, this cycle or next cycle
  // A word never written is skipped, because a read in the cycle of its
  // first write returns the unwritten word.
  task automatic drive_clash_read(input int g);
    int candidates[$];
    int entry;
    if (!chance(CLASH_PERCENT)) begin
      return;
    end
    if (write_last[g].valid) begin
      candidates.push_back(write_last[g].entry);
    end
    if (append_due[g].valid) begin
      candidates.push_back(append_due[g].entry);
    end
    if (append_new[g].valid) begin
      candidates.push_back(append_new[g].entry);
    end
    if (sw_valid[g]) begin
      candidates.push_back(int'(sw_entry[g]));
    end
    if (candidates.size() == 0) begin
      return;
    end
    entry = candidates[$urandom_range(candidates.size()-1)];
    if (!link_known[g][entry]) begin
      return;
    end
    if (!read_active[g][PF] && (read_active[g][WK] || chance(50))) begin
      read_active[g][PF] = 1'b1;
      read_wait[g][PF] = 0;
      pf_follow[g] = 1'b0;
      follow_late[g] = 1'b0;
      pf_target[g] = entry;
      pf_entry[g] = ENTRY_W'(entry);
    end else if (!read_active[g][WK]) begin
      read_active[g][WK] = 1'b1;
      read_wait[g][WK] = 0;
      wk_entry[g] = ENTRY_W'(entry);
    end
  endtask

  // Aim a splice write at a word read this cycle or last cycle
  // The ready comes from a flop, so it already tells whether the write is
  // taken in this cycle.
  task automatic drive_clash_splice(input int g);
    int candidates[$];
    int entry;
    if (sw_valid[g] || !sw_ready[g] || !chance(CLASH_PERCENT)) begin
      return;
    end
    if (read_active[g][PF]) begin
      candidates.push_back(pf_target[g]);
    end
    if (read_active[g][WK]) begin
      candidates.push_back(int'(wk_entry[g]));
    end
    if (read_last[g].valid) begin
      candidates.push_back(read_last[g].entry);
    end
    if (candidates.size() == 0) begin
      return;
    end
    entry = candidates[$urandom_range(candidates.size()-1)];
    if (!link_known[g][entry]) begin
      return;
    end
    sw_valid[g] = 1'b1;
    sw_entry[g] = ENTRY_W'(entry);
    sw_next[g]  = ENTRY_W'($urandom_range(GROUP_ENTRIES - 1));
  endtask

  // Drive one group's link reads
  task automatic drive_reads(input int g);
    int entry;
    // Follow the latest prefetch read, of last cycle or of the cycle before
    if (!read_active[g][PF] && chance(50)) begin
      if (read_last[g].valid && read_last[g].prefetch) begin
        if (follow_ok(g, int'(read_last[g].next))) begin
          start_follow(g, read_last[g], 1'b0);
        end
      end else if (read_due[g].valid && read_due[g].prefetch && follow_ok(
              g, int'(read_due[g].next)
          )) begin
        start_follow(g, read_due[g], 1'b1);
      end
    end

    drive_clash_read(g);

    if (!read_active[g][PF] && chance(30)) begin
      entry = pick_read_entry(g);
      if (entry >= 0) begin
        read_active[g][PF] = 1'b1;
        read_wait[g][PF] = 0;
        pf_follow[g] = 1'b0;
        pf_target[g] = entry;
        pf_entry[g] = ENTRY_W'(entry);
      end
    end
    if (!read_active[g][WK] && chance(30)) begin
      entry = pick_read_entry(g);
      if (entry >= 0) begin
        read_active[g][WK] = 1'b1;
        read_wait[g][WK] = 0;
        wk_entry[g] = ENTRY_W'(entry);
      end
    end
    pf_valid[g] = read_active[g][PF];
    wk_valid[g] = read_active[g][WK];
  endtask

  // Move the link reads on by one cycle
  task automatic advance_reads(input int g);
    read_due[g]  = read_last[g];
    read_last[g] = read_now[g];
    read_now[g]  = '{default: 0};
  endtask

  // Check the registered outputs of the last cycle
  task automatic check_outputs(input int g, input bit expect_clean);
    decide_t expected;
    advance_reads(g);
    if (read_due[g].valid && read_due[g].performed) begin
      reads_checked++;
      if (lnk_next[g] !== read_due[g].next || lnk_single[g] !== 1'b0 || lnk_double[g] !== 1'b0)
      begin
        report($sformatf(
               "group %0d link read of %0d: got %0d s%0b d%0b, expected %0d",
               g,
               read_due[g].entry,
               lnk_next[g],
               lnk_single[g],
               lnk_double[g],
               read_due[g].next
               ));
      end
    end else if (lnk_single[g] !== 1'b0 || lnk_double[g] !== 1'b0) begin
      report(
          $sformatf(
          "group %0d error flags s%0b d%0b without a read answered", g, lnk_single[g], lnk_double[g]
          ));
    end
    if (expect_clean && (corrected[g] || uncorrectable[g])) begin
      report($sformatf("group %0d error pulse with no fault", g));
    end
    if (dec_valid[g]) begin
      decides_checked++;
      if (dec_expect[g].size() == 0) begin
        report($sformatf("group %0d unexpected decide result seq %0d", g, dec[g].seq));
      end else begin
        expected = dec_expect[g].pop_front();
        if ((dec[g].seq !== expected.seq) || (dec[g].list.count !== expected.list.count) ||
            ((expected.list.count != 0) && ((dec[g].list.head !== expected.list.head) ||
                                            (dec[g].list.tail !== expected.list.tail)))) begin
          report($sformatf(
                 "group %0d decide: got seq %0d {%0d, %0d, %0d}, expected seq %0d {%0d, %0d, %0d}",
                 g,
                 dec[g].seq,
                 dec[g].list.head,
                 dec[g].list.tail,
                 dec[g].list.count,
                 expected.seq,
                 expected.list.head,
                 expected.list.tail,
                 expected.list.count
                 ));
        end
      end
    end
  endtask

  // Take this cycle's grants and splice
  task automatic sample_grants(input int g);
    if (pf_grant[g] && wk_grant[g]) begin
      report($sformatf("group %0d two grants", g));
    end
    if ((pf_grant[g] && !pf_valid[g]) || (wk_grant[g] && !wk_valid[g])) begin
      report($sformatf("group %0d grant without request", g));
    end
    if (pf_valid[g] && !pf_grant[g] && !wk_grant[g]) begin
      report($sformatf("group %0d request left idle", g));
    end
    if (pf_grant[g]) begin
      read_now[g].valid = 1'b1;
      read_now[g].prefetch = 1'b1;
      read_now[g].performed = 1'b1;
      read_now[g].entry = pf_target[g];
      read_now[g].next = link_value[g][pf_target[g]];
      read_active[g][PF] = 1'b0;
      count_clash(g, pf_target[g]);
      if (pf_follow[g]) begin
        follows_taken++;
      end
      if (pf_follow[g] && follow_late[g]) begin
        late_follows_taken++;
        if (read_last[g].valid && !read_last[g].prefetch) begin
          late_follows_after_walk++;
        end
      end
    end else if (pf_valid[g] && pf_follow[g] && !follow_late[g]) begin
      // Retry as a late follow, since the followed read is two cycles back then
      follow_late[g] = 1'b1;
      read_wait[g][PF]++;
      follows_retried++;
    end else if (pf_valid[g] && pf_follow[g]) begin
      read_active[g][PF] = 1'b0;
      follows_dropped++;
    end else if (pf_valid[g]) begin
      read_wait[g][PF]++;
    end
    if (wk_grant[g]) begin
      read_now[g].valid = 1'b1;
      read_now[g].prefetch = 1'b0;
      read_now[g].performed = 1'b1;
      read_now[g].entry = int'(wk_entry[g]);
      read_now[g].next = link_value[g][wk_entry[g]];
      read_active[g][WK] = 1'b0;
      count_clash(g, int'(wk_entry[g]));
    end else if (wk_valid[g]) begin
      read_wait[g][WK]++;
    end
    if ((read_wait[g][PF] > 1) || (read_wait[g][WK] > 1)) begin
      report($sformatf("group %0d read waited past one cycle", g));
    end
    take_writes(g);
  endtask

  // Count a granted read that meets a write of its word
  task automatic count_clash(input int g, input int entry);
    if (append_due[g].valid && (append_due[g].entry == entry)) begin
      same_append++;
    end
    if (sw_valid[g] && sw_ready[g] && (int'(sw_entry[g]) == entry)) begin
      same_splice++;
    end
    if (write_last[g].valid && (write_last[g].entry == entry)) begin
      if (write_last[g].splice) begin
        after_splice++;
      end else begin
        after_append++;
      end
    end
  endtask

  // Apply this cycle's link write after the reads, which get the old word
  task automatic take_writes(input int g);
    link_write_t write_now;
    write_now = append_due[g];
    if (sw_valid[g] && sw_ready[g]) begin
      if (append_due[g].valid) begin
        report($sformatf("group %0d splice write taken beside an append link write", g));
        model_link(g, append_due[g].entry, append_due[g].next);
      end
      write_now.valid  = 1'b1;
      write_now.splice = 1'b1;
      write_now.entry  = int'(sw_entry[g]);
      write_now.next   = sw_next[g];
      splices_taken++;
    end
    if (write_now.valid) begin
      if (read_last[g].valid && (read_last[g].entry == write_now.entry)) begin
        if (write_now.splice) begin
          before_splice++;
        end else begin
          before_append++;
        end
      end
      model_link(g, write_now.entry, write_now.next);
    end
    write_last[g] = write_now;
    append_due[g] = append_new[g];
    append_new[g] = '{default: 0};
  endtask

  // Release a taken splice and a follow before the next drive
  task automatic retire_splice(input int g);
    if (sw_valid[g] && sw_ready[g]) begin
      sw_valid[g] = 1'b0;
    end
    if (!read_active[g][PF]) begin
      pf_follow[g]   = 1'b0;
      follow_late[g] = 1'b0;
    end
  endtask

  // Run one cycle of random traffic
  task automatic random_cycle(input bit traffic);
    @(negedge clk);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      check_outputs(g, 1'b1);
      pf_expect[g] = read_due[g].valid && read_due[g].prefetch && read_due[g].performed;
      if (traffic) begin
        drive_op(g);
        drive_reads(g);
        drive_clash_splice(g);
        drive_splice(g);
      end else begin
        op_valid[g] = 1'b0;
      end
    end
    #1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      sample_grants(g);
    end
    @(posedge clk);
    #1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      retire_splice(g);
    end
  endtask

  // Clear all inputs
  task automatic idle_inputs();
    op_valid  = '0;
    op        = '0;
    pf_valid  = '0;
    pf_entry  = '0;
    pf_follow = '0;
    pf_expect = '0;
    wk_valid  = '0;
    wk_entry  = '0;
    sw_valid  = '0;
    sw_entry  = '0;
    sw_next   = '0;
  endtask

  // Add one cycle to the fault group's script
  task automatic script_add(input bit prefetch, input bit walk, input bit follow, input int entry,
                            input bit awaited);
    script_step_t step;
    step.prefetch = prefetch;
    step.walk = walk;
    step.follow = follow;
    step.entry = entry;
    step.awaited = awaited;
    script.push_back(step);
  endtask

  // Run the script on the fault group and record its outputs each cycle
  task automatic script_run();
    int cycles;
    cycles = script.size() + SCRIPT_TAIL;
    script_granted.delete();
    script_requested.delete();
    script_next.delete();
    script_single.delete();
    script_double.delete();
    script_corrected_pulse.delete();
    script_uncorrectable_pulse.delete();
    script_corrected = 0;
    script_uncorrectable = 0;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      pf_valid[FAULT_GROUP]  = 1'b0;
      pf_follow[FAULT_GROUP] = 1'b0;
      pf_entry[FAULT_GROUP]  = ENTRY_W'($urandom);
      wk_valid[FAULT_GROUP]  = 1'b0;
      pf_expect[FAULT_GROUP] = 1'b0;
      if (c < script.size()) begin
        pf_valid[FAULT_GROUP]  = script[c].prefetch;
        pf_follow[FAULT_GROUP] = script[c].follow;
        if (!script[c].follow) begin
          pf_entry[FAULT_GROUP] = ENTRY_W'(script[c].entry);
        end
        wk_valid[FAULT_GROUP]  = script[c].walk;
        wk_entry[FAULT_GROUP]  = ENTRY_W'(script[c].entry);
        pf_expect[FAULT_GROUP] = script[c].awaited;
      end
      script_next.push_back(lnk_next[FAULT_GROUP]);
      script_single.push_back(lnk_single[FAULT_GROUP]);
      script_double.push_back(lnk_double[FAULT_GROUP]);
      script_corrected_pulse.push_back(corrected[FAULT_GROUP]);
      script_uncorrectable_pulse.push_back(uncorrectable[FAULT_GROUP]);
      script_corrected += int'(corrected[FAULT_GROUP] === 1'b1);
      script_uncorrectable += int'(uncorrectable[FAULT_GROUP] === 1'b1);
      if ((corrected[FAULT_GROUP] === 1'bx) || (uncorrectable[FAULT_GROUP] === 1'bx)) begin
        report("unknown error pulse");
      end
      #1;
      script_granted.push_back(pf_grant[FAULT_GROUP] || wk_grant[FAULT_GROUP]);
      script_requested.push_back(pf_valid[FAULT_GROUP] || wk_valid[FAULT_GROUP]);
    end
    pf_valid[FAULT_GROUP]  = 1'b0;
    pf_follow[FAULT_GROUP] = 1'b0;
    wk_valid[FAULT_GROUP]  = 1'b0;
    pf_expect[FAULT_GROUP] = 1'b0;
    script.delete();
  endtask

  // Check the flags of every cycle against the cycles that answer a read
  task automatic check_script_flags(input int single_cycle, input int double_cycle);
    foreach (script_single[c]) begin
      if ((script_single[c] !== (c == single_cycle)) || (script_double[c] !== (c == double_cycle)))
      begin
        report($sformatf("script cycle %0d: flags s%0b d%0b", c, script_single[c], script_double[c]
               ));
      end
    end
  endtask

  // Check that each count pulses exactly in the cycle after the response it counts
  task automatic check_script_counts(input int corrected_cycle, input int uncorrectable_cycle);
    foreach (script_corrected_pulse[c]) begin
      if ((script_corrected_pulse[c] !== (c == corrected_cycle)) ||
          (script_uncorrectable_pulse[c] !== (c == uncorrectable_cycle))) begin
        report($sformatf(
               "script cycle %0d: counts c%0b u%0b",
               c,
               script_corrected_pulse[c],
               script_uncorrectable_pulse[c]
               ));
      end
    end
  endtask

  // Read one link of the fault group alone
  task automatic read_fault_link(input int entry, output logic [ENTRY_W-1:0] next,
                                 output logic single, output logic double,
                                 output int counted_single, output int counted_double);
    script_add(1'b1, 1'b0, 1'b0, entry, 1'b0);
    script_add(1'b0, 1'b0, 1'b0, 0, 1'b0);
    script_add(1'b0, 1'b0, 1'b0, 0, 1'b1);
    script_run();
    if (!script_granted[0]) begin
      report("fault read not granted");
    end
    next = script_next[2];
    single = script_single[2];
    double = script_double[2];
    counted_single = script_corrected;
    counted_double = script_uncorrectable;
    check_script_flags(single ? 2 : -1, double ? 2 : -1);
    check_script_counts(single ? 3 : -1, double ? 3 : -1);
  endtask

  // Find a settled entry of the fault group
  function automatic int pick_fault_entry(input int avoid, input int avoid_too);
    foreach (known_entries[FAULT_GROUP][i]) begin
      if ((known_entries[FAULT_GROUP][i] != avoid) && (known_entries[FAULT_GROUP][i] != avoid_too) &&
          (tail_uses[FAULT_GROUP][known_entries[FAULT_GROUP][i]] == 0)) begin
        return known_entries[FAULT_GROUP][i];
      end
    end
    return -1;
  endfunction

  // Find an entry in a queue
  function automatic int find_entry(ref int items[$], input int entry);
    foreach (items[i]) begin
      if (items[i] == entry) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Find a settled entry of the fault group outside a set of entries
  function automatic int pick_entry_outside(ref int avoid[$]);
    int candidate;
    foreach (known_entries[FAULT_GROUP][i]) begin
      candidate = known_entries[FAULT_GROUP][i];
      if ((tail_uses[FAULT_GROUP][candidate] == 0) && (find_entry(avoid, candidate) < 0)) begin
        return candidate;
      end
    end
    return -1;
  endfunction

  // Check that exactly the requests of the script were granted
  task automatic check_script_grants(input string name);
    foreach (script_granted[c]) begin
      if (script_granted[c] !== script_requested[c]) begin
        report($sformatf(
               "%s: script cycle %0d granted %0b, requested %0b",
               name,
               c,
               script_granted[c],
               script_requested[c]
               ));
      end
    end
  endtask

  // Check one response of the script
  task automatic check_script_next(input int c, input logic [ENTRY_W-1:0] expected,
                                   input string name);
    if (script_next[c] !== expected) begin
      report(
          $sformatf(
          "%s: response in script cycle %0d is %0d, expected %0d", name, c, script_next[c], expected
          ));
    end
  endtask

  // Flip one bit of a stored link word of the fault group
  task automatic flip_link_bit(input int entry, input int position);
    dut.g_group[FAULT_GROUP].u_group.u_link_ram.g_flops.mem_r[entry][position] =
        ~dut.g_group[FAULT_GROUP].u_group.u_link_ram.g_flops.mem_r[entry][position];
  endtask

  // Write one link of the fault group through the splice port
  task automatic write_fault_link(input int entry, input logic [ENTRY_W-1:0] next);
    @(negedge clk);
    sw_valid[FAULT_GROUP] = 1'b1;
    sw_entry[FAULT_GROUP] = ENTRY_W'(entry);
    sw_next[FAULT_GROUP]  = next;
    #1;
    if (!sw_ready[FAULT_GROUP]) begin
      report("splice write refused on an idle pipeline");
    end
    model_link(FAULT_GROUP, entry, next);
    @(negedge clk);
    sw_valid[FAULT_GROUP] = 1'b0;
  endtask

  // Main sequence
  initial begin
    logic [ENTRY_W-1:0] next;
    logic single;
    logic double;
    int counted_single;
    int counted_double;
    logic [ENTRY_W-1:0] expected;
    int entry;
    int other;
    int source;
    int old_slot;
    int bit_a;
    int bit_b;
    int avoid[$];
    int chain[4];

    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("tb_bucket: seed %0d, %0d cycles", seed, CYCLES);
    end else begin
      $display("tb_bucket: simulator seed, %0d cycles", CYCLES);
    end

    passed = 0;
    failed = 0;
    errors = 0;
    cycle = 0;
    same_splice = 0;
    same_append = 0;
    after_splice = 0;
    after_append = 0;
    before_splice = 0;
    before_append = 0;
    op_percent = 80;
    idle_inputs();
    model_reset();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int e = 0; e < GROUP_ENTRIES; e++) begin
        link_known[g][e] = 1'b0;
        link_time[g][e]  = 0;
      end
    end

    // Reset
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Random op, splice and read streams
    $display("tb_bucket: random streams");
    for (int c = 0; c < CYCLES; c++) begin
      if (c % PHASE_CYCLES == 0) begin
        op_percent = chance(50) ? 100 : 50;
      end
      random_cycle(1'b1);
      if (c % 5000 == 4999) begin
        $display("tb_bucket: %0d cycles, %0d decides, %0d reads checked", c + 1, decides_checked,
                 reads_checked);
      end
    end
    idle_inputs();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      read_active[g][PF] = 1'b0;
      read_active[g][WK] = 1'b0;
    end
    repeat (SETTLE) random_cycle(1'b0);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (dec_expect[g].size() != 0) begin
        report($sformatf("group %0d %0d decide results missing", g, dec_expect[g].size()));
      end
    end
    $display("tb_bucket: %0d decides, %0d reads, %0d appended links, %0d splice writes",
             decides_checked, reads_checked, links_appended, splices_taken);
    $display("tb_bucket: %0d follows taken, %0d of them late, %0d late after a walk read",
             follows_taken, late_follows_taken, late_follows_after_walk);
    $display("tb_bucket: %0d follows retried late, %0d follows not granted", follows_retried,
             follows_dropped);
    $display("tb_bucket: reads granted with a write of their word: %0d splice, %0d append",
             same_splice, same_append);
    $display("tb_bucket: reads granted a cycle after a write of their word: %0d splice, %0d append",
             after_splice, after_append);
    $display(
        "tb_bucket: reads granted a cycle before a write of their word: %0d splice, %0d append",
        before_splice, before_append);
    if ((decides_checked < 1000) || (reads_checked < 1000) || (splices_taken < 100) ||
        (follows_taken < 100) || (late_follows_after_walk < 100) ||
        (late_follows_taken - late_follows_after_walk < 100)) begin
      report("random streams too thin");
    end
    if ((same_splice < CLASH_MIN) || (same_append < CLASH_MIN) || (after_splice < CLASH_MIN) ||
        (after_append < CLASH_MIN) || (before_splice < CLASH_MIN) || (before_append < CLASH_MIN))
    begin
      report("too few reads meet a write of their word");
    end
    finish_test("random streams");

    // Fault injection, single flip
    $display("tb_bucket: single bit flip");
    entry = pick_fault_entry(-1, -1);
    expected = '0;
    if (entry < 0) begin
      report("no settled entry for the fault");
    end else begin
      expected = link_value[FAULT_GROUP][entry];
      bit_a = $urandom_range(CODE_W - 1);
      flip_link_bit(entry, bit_a);
      read_fault_link(entry, next, single, double, counted_single, counted_double);
      if ((next !== expected) || (single !== 1'b1) || (double !== 1'b0)) begin
        report($sformatf(
               "single flip of bit %0d: got %0d s%0b d%0b, expected %0d s1 d0",
               bit_a,
               next,
               single,
               double,
               expected
               ));
      end
      if ((counted_single != 1) || (counted_double != 0)) begin
        report(
            $sformatf(
            "single flip counted %0d corrected, %0d uncorrectable", counted_single, counted_double
            ));
      end
    end
    finish_test("single bit flip");

    // Count a prefetch response only while it is awaited, a walk response always
    $display("tb_bucket: error counts of awaited and walk responses");
    if (entry >= 0) begin
      script_add(1'b1, 1'b0, 1'b0, entry, 1'b0);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b0);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b0);
      script_run();
      check_script_flags(2, -1);
      check_script_counts(-1, -1);
      if ((script_next[2] !== expected) || (script_corrected != 0) ||
          (script_uncorrectable != 0)) begin
        report($sformatf(
               "prefetch response not awaited: got %0d, counted %0d corrected",
               script_next[2],
               script_corrected
               ));
      end
      script_add(1'b0, 1'b1, 1'b0, entry, 1'b0);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b0);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b0);
      script_run();
      check_script_flags(2, -1);
      check_script_counts(3, -1);
      if ((script_next[2] !== expected) || (script_corrected != 1) ||
          (script_uncorrectable != 0)) begin
        report($sformatf(
               "walk response: got %0d, counted %0d corrected", script_next[2], script_corrected));
      end
    end
    finish_test("error counts");

    // Fault injection, double flip
    $display("tb_bucket: double bit flip");
    other = pick_fault_entry(entry, -1);
    if (other < 0) begin
      report("no second settled entry for the fault");
    end else begin
      bit_a = $urandom_range(CODE_W - 1);
      bit_b = (bit_a + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
      flip_link_bit(other, bit_a);
      flip_link_bit(other, bit_b);
      read_fault_link(other, next, single, double, counted_single, counted_double);
      if ((single !== 1'b0) || (double !== 1'b1)) begin
        report($sformatf(
               "double flip of bits %0d and %0d: got s%0b d%0b, expected s0 d1",
               bit_a,
               bit_b,
               single,
               double
               ));
      end
      if ((counted_single != 0) || (counted_double != 1)) begin
        report(
            $sformatf(
            "double flip counted %0d corrected, %0d uncorrectable", counted_single, counted_double
            ));
      end
    end
    finish_test("double bit flip");

    // Follow an uncorrectable word that points at the corrected word
    // Check bits 1 and 2 are flipped, so the pointer bits still name the
    // corrected word and a follow that is wrongly performed raises its flag.
    $display("tb_bucket: follow of an uncorrectable response");
    source = pick_fault_entry(entry, other);
    if ((source < 0) || (entry < 0)) begin
      report("no settled entries for the follow");
    end else begin
      write_fault_link(source, ENTRY_W'(entry));
      repeat (SETTLE) @(negedge clk);
      flip_link_bit(source, 1);
      flip_link_bit(source, 2);
      script_add(1'b1, 1'b0, 1'b0, source, 1'b0);
      script_add(1'b1, 1'b0, 1'b1, 0, 1'b0);
      script_add(1'b1, 1'b0, 1'b1, 0, 1'b1);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b0);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b0);
      script_run();
      if (!script_granted[0] || !script_granted[1] || !script_granted[2]) begin
        report($sformatf(
               "follow grants %0b%0b%0b, expected 111",
               script_granted[0],
               script_granted[1],
               script_granted[2]
               ));
      end
      check_script_flags(-1, 2);
      check_script_counts(-1, 3);
      if ((script_corrected != 0) || (script_uncorrectable != 1)) begin
        report($sformatf(
               "follow of an uncorrectable word counted %0d corrected, %0d uncorrectable",
               script_corrected,
               script_uncorrectable
               ));
      end

      // Read both words again
      read_fault_link(entry, next, single, double, counted_single, counted_double);
      if ((next !== expected) || (single !== 1'b1) || (counted_single != 1) ||
          (counted_double != 0)) begin
        report($sformatf(
               "corrected word after the follow: got %0d s%0b, counted %0d",
               next,
               single,
               counted_single
               ));
      end
      read_fault_link(source, next, single, double, counted_single, counted_double);
      if ((double !== 1'b1) || (counted_single != 0) || (counted_double != 1)) begin
        report($sformatf(
               "uncorrectable word after the follow: got d%0b, counted %0d", double, counted_double
               ));
      end
    end
    finish_test("follow of an uncorrectable response");

    // Splice write repairs the word
    $display("tb_bucket: rewrite after fault");
    if (other >= 0) begin
      expected = ENTRY_W'($urandom_range(GROUP_ENTRIES - 1));
      write_fault_link(other, expected);
      read_fault_link(other, next, single, double, counted_single, counted_double);
      if ((next !== expected) || single || double || (counted_single != 0) ||
          (counted_double != 0)) begin
        report(
            $sformatf(
            "rewritten link: got %0d s%0b d%0b, expected %0d clean", next, single, double, expected
            ));
      end
    end
    finish_test("rewrite after fault");

    // Late follow after a walk read, then an early follow of the late one
    // The chain is written fresh, so every word on it is clean.
    $display("tb_bucket: late follow after a walk read");
    avoid = '{entry, other, source};
    for (int i = 0; i < 3; i++) begin
      chain[i] = pick_entry_outside(avoid);
      avoid.push_back(chain[i]);
    end
    chain[3] = $urandom_range(GROUP_ENTRIES - 1);
    if ((chain[0] < 0) || (chain[1] < 0) || (chain[2] < 0) || (other < 0)) begin
      report("no settled entries for the late follow");
    end else begin
      for (int i = 0; i < 3; i++) begin
        write_fault_link(chain[i], ENTRY_W'(chain[i+1]));
      end
      repeat (SETTLE) @(negedge clk);
      script_add(1'b1, 1'b0, 1'b0, chain[0], 1'b0);
      script_add(1'b0, 1'b1, 1'b0, other, 1'b0);
      script_add(1'b1, 1'b0, 1'b1, 0, 1'b1);
      script_add(1'b1, 1'b0, 1'b1, 0, 1'b0);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b1);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b1);
      script_run();
      check_script_grants("late follow after a walk read");
      check_script_flags(-1, -1);
      check_script_counts(-1, -1);
      check_script_next(2, ENTRY_W'(chain[1]), "prefetch read");
      check_script_next(3, link_value[FAULT_GROUP][other], "walk read");
      check_script_next(4, ENTRY_W'(chain[2]), "late follow");
      check_script_next(5, ENTRY_W'(chain[3]), "early follow of the late follow");
    end
    finish_test("late follow after a walk read");

    // Late follow after an idle cycle
    $display("tb_bucket: late follow after an idle cycle");
    if (chain[0] >= 0) begin
      script_add(1'b1, 1'b0, 1'b0, chain[0], 1'b0);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b0);
      script_add(1'b1, 1'b0, 1'b1, 0, 1'b1);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b0);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b1);
      script_run();
      check_script_grants("late follow after an idle cycle");
      check_script_flags(-1, -1);
      check_script_counts(-1, -1);
      check_script_next(2, ENTRY_W'(chain[1]), "prefetch read");
      check_script_next(4, ENTRY_W'(chain[2]), "late follow");
    end
    finish_test("late follow after an idle cycle");

    // Late follow of an uncorrectable response
    // The bad word still names the corrected word, so a follow that is
    // wrongly performed raises the corrected flag two cycles later.
    $display("tb_bucket: late follow of an uncorrectable response");
    if ((source >= 0) && (entry >= 0) && (other >= 0)) begin
      script_add(1'b1, 1'b0, 1'b0, source, 1'b0);
      script_add(1'b0, 1'b1, 1'b0, other, 1'b0);
      script_add(1'b1, 1'b0, 1'b1, 0, 1'b1);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b0);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b0);
      script_run();
      check_script_grants("late follow of an uncorrectable response");
      check_script_flags(-1, 2);
      check_script_counts(-1, 3);
      check_script_next(3, link_value[FAULT_GROUP][other], "walk read");
      if ((script_corrected != 0) || (script_uncorrectable != 1)) begin
        report($sformatf(
               "late follow of an uncorrectable word counted %0d corrected, %0d uncorrectable",
               script_corrected,
               script_uncorrectable
               ));
      end
    end
    finish_test("late follow of an uncorrectable response");

    // Late follow of a follow that was not performed
    $display("tb_bucket: late follow of a read not performed");
    if ((source >= 0) && (entry >= 0) && (other >= 0)) begin
      script_add(1'b1, 1'b0, 1'b0, source, 1'b0);
      script_add(1'b1, 1'b0, 1'b1, 0, 1'b0);
      script_add(1'b0, 1'b1, 1'b0, other, 1'b1);
      script_add(1'b1, 1'b0, 1'b1, 0, 1'b0);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b0);
      script_add(1'b0, 1'b0, 1'b0, 0, 1'b0);
      script_run();
      check_script_grants("late follow of a read not performed");
      check_script_flags(-1, 2);
      check_script_counts(-1, 3);
      check_script_next(4, link_value[FAULT_GROUP][other], "walk read");
      if ((script_corrected != 0) || (script_uncorrectable != 1)) begin
        report($sformatf(
               "late follow of a read not performed counted %0d corrected, %0d uncorrectable",
               script_corrected,
               script_uncorrectable
               ));
      end
    end
    finish_test("late follow of a read not performed");

    // Reset empties every slot
    $display("tb_bucket: reset clears the directory");
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < 6; c++) begin
        @(negedge clk);
        op_valid[g] = 1'b1;
        op[g].is_decide = 1'b0;
        op[g].seq = SEQ_W'(100 + g);
        op[g].entry = ENTRY_W'(c);
      end
      @(negedge clk);
      op_valid[g] = 1'b0;
    end
    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      old_slot = 100 + g;
      @(negedge clk);
      check_outputs(g, 1'b0);
      op_valid[g] = 1'b1;
      op[g].is_decide = 1'b1;
      op[g].seq = SEQ_W'(old_slot);
      model_decide(g, old_slot);
      @(negedge clk);
      op_valid[g] = 1'b0;
      repeat (3) begin
        @(negedge clk);
        check_outputs(g, 1'b0);
      end
      if (dec_expect[g].size() != 0) begin
        report($sformatf("group %0d decide after reset missing", g));
      end
    end
    finish_test("reset clears the directory");

    // Append and close one crossing 1 to 4 cycles apart
    // This is the stale-slot case found by the group pipeline model.
    $display("tb_bucket: append then close of one crossing");
    for (int gap = 1; gap <= 4; gap++) begin
      @(negedge clk);
      check_outputs(0, 1'b1);
      op_valid[0] = 1'b1;
      op[0].is_decide = 1'b0;
      op[0].seq = SEQ_W'(200 + gap);
      op[0].entry = ENTRY_W'(40 + gap);
      model_append(0, 200 + gap, 40 + gap);
      for (int idle = 1; idle < gap; idle++) begin
        @(negedge clk);
        check_outputs(0, 1'b1);
        op_valid[0] = 1'b0;
      end
      @(negedge clk);
      check_outputs(0, 1'b1);
      op_valid[0] = 1'b1;
      op[0].is_decide = 1'b1;
      op[0].seq = SEQ_W'(200 + gap);
      model_decide(0, 200 + gap);
      @(negedge clk);
      check_outputs(0, 1'b1);
      op_valid[0] = 1'b0;
      repeat (4) begin
        @(negedge clk);
        check_outputs(0, 1'b1);
      end
      if (dec_expect[0].size() != 0) begin
        report($sformatf("decide %0d cycles after its append missing", gap));
      end
    end
    finish_test("append then close of one crossing");

    $display("tb_bucket: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
