// Allocator unit testbench

module tb_alloc;
  import tgr_pkg::*;

  localparam int G = NUM_GROUPS;
  localparam int ENTRIES = GROUP_ENTRIES;
  localparam int MAX_LIST = 8;
  localparam int HANG_CYCLES = 64;
  localparam int RANDOM_CYCLES = 3 * ENTRIES + 3000;
  localparam int MAX_POISON = 3;
  localparam int STREAM_LIST = 2048;
  localparam int STREAM_FILL = 40;
  localparam int STREAM_CYCLES = 1500;
  localparam int STREAM_RETURN_CYCLES = 1000;
  localparam int CONTENTION_CYCLES = 400;
  localparam int WORD_W = 64;
  localparam int FINE_VALUES = 1 << FINE_W;
  localparam int FINE_TOP = FINE_VALUES - 1;

  // Entry states kept by the testbench
  localparam int ST_FRESH = 0;
  localparam int ST_OUT = 1;
  localparam int ST_RETURNING = 2;
  localparam int ST_LIST = 3;
  localparam int ST_POOL = 4;
  localparam int ST_LEAKED = 5;

  logic clk;
  logic rst_n;
  int passed;
  int failed;
  int errors;
  int cycle;

  // Design ports
  logic stream_valid[G];
  stream_item_t stream_item[G];
  logic stream_ready[G];
  logic [COUNT_W-1:0] free_count[G];
  logic op_valid[G];
  bucket_op_t op[G];
  logic pf_valid[G];
  logic [ENTRY_W-1:0] pf_entry[G];
  logic pf_follow[G];
  logic pf_grant[G];
  logic [ENTRY_W-1:0] lnk_next[G];
  logic lnk_double[G];
  logic pf_expect[G];
  logic sw_valid[G];
  logic [ENTRY_W-1:0] sw_entry[G];
  logic [ENTRY_W-1:0] sw_next[G];
  logic sw_ready[G];
  logic spl_valid[G];
  list_t spl_list[G];
  logic spl_ready[G];
  logic rd_valid[G];
  logic [ENTRY_W-1:0] rd_entry[G];
  logic rd_grant[G];
  hit_t rd_data[G];
  logic drop[G];
  logic [COUNT_W-1:0] leak[G];
  logic flist_error;

  tgr_alloc u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_stream_valid(stream_valid),
      .i_stream_item (stream_item),
      .o_stream_ready(stream_ready),
      .o_free_count  (free_count),
      .o_op_valid    (op_valid),
      .o_op          (op),
      .o_pf_valid    (pf_valid),
      .o_pf_entry    (pf_entry),
      .o_pf_follow   (pf_follow),
      .i_pf_grant    (pf_grant),
      .i_lnk_next    (lnk_next),
      .i_lnk_double  (lnk_double),
      .o_pf_expect   (pf_expect),
      .o_sw_valid    (sw_valid),
      .o_sw_entry    (sw_entry),
      .o_sw_next     (sw_next),
      .i_sw_ready    (sw_ready),
      .i_spl_valid   (spl_valid),
      .i_spl_list    (spl_list),
      .o_spl_ready   (spl_ready),
      .i_rd_valid    (rd_valid),
      .i_rd_entry    (rd_entry),
      .o_rd_grant    (rd_grant),
      .o_rd_data     (rd_data),
      .o_drop        (drop),
      .o_leak        (leak),
      .o_flist_error (flist_error)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Bank write port of every group
  logic probe_write[G];
  logic [ENTRY_W-1:0] probe_entry[G];
  logic [WORD_W-1:0] probe_word[G];

  for (genvar g = 0; g < G; g++) begin : g_probe
    assign probe_write[g] = u_dut.g_group[g].u_group.write_valid_r;
    assign probe_entry[g] = u_dut.g_group[g].u_group.write_entry_r;
    assign probe_word[g]  = u_dut.g_group[g].u_group.bank_wdata;
  end

  // Stimulus knobs
  int record_pct;
  int close_pct;
  int read_pct;
  int grant_pct;
  int sw_ready_pct;
  int poison_pct;
  bit returns_on;
  bit retarget_on;
  int keep_target[G];
  int walk_pct;
  bit walk_first[G];

  // Record behind the offered stream item
  rec_t offer_rec[G];

  // Reference state per group
  int state[G][ENTRIES];
  rec_t stored[G][ENTRIES];
  int link_next[G][ENTRIES];
  bit link_written[G][ENTRIES];
  int flist[G][$];
  int pool_count[G];
  int out_list[G][$];
  int fresh_next[G];
  int leaked_total[G];
  int taken_total[G];
  int spliced_total[G];
  int poisons[G];
  bit poison_wait[G];
  int poison_age[G];

  // Expected operations, one per taken stream item
  bit exp_close[G][$];
  int exp_seq[G][$];
  rec_t exp_rec[G][$];
  bit exp_rd_valid[G][$];
  int exp_rd_bank[G][$];
  bit exp_rd_grant[G][$];

  // Splice requests built by the testbench
  int ret_head[G][$];
  int ret_tail[G][$];
  int ret_count[G][$];
  int ret_entries[G][$];

  // Prefetch read granted last cycle
  bit issued_valid[G];
  bit issued_performed[G];
  bit issued_poison[G];
  int issued_next[G];

  // Prefetch read answered this cycle
  bit answer_valid[G];
  bit answer_performed[G];
  bit answer_poison[G];
  int answer_next[G];
  int in_flight[G];

  // Walk read data in flight
  bit rd_due[G];
  rec_t rd_expected[G];
  bit rd_wait[G];
  rec_t rd_wait_expected[G];
  bit rd_mid[G];
  rec_t rd_mid_expected[G];
  int rd_target[G];

  bit stream_done[G];

  // Phase observations
  int hang_age[G];
  int drops[G];
  int allocs[G];
  int ops_seen[G];
  int fresh_ops[G];
  int pool_ops[G];
  int reads_denied[G];
  int reads_granted[G];
  int cuts[G];
  int squashed[G];
  int late_squashed[G];
  bit rate_on;
  int rate_waits[G];
  bit watch_valid[G];
  int watch_entry[G];
  bit watch_seen[G];
  bit sweep_on;
  int sweep_hits[G][ENTRIES];
  int sweep_allocs[G];
  bit stream_on;
  int stream_low[G];
  int stream_records[G];
  int follows[G];
  int late_follows[G];
  bit measure_on;
  int measure_cycles[G];
  int measure_allocs[G];
  int most_in_flight[G];
  int words_fine_low;
  int words_fine_high;
  int reads_fine_low;
  int reads_fine_high;

  // Record one test result
  task automatic finish_test(input string name);
    if (errors == 0) begin
      passed++;
      $display("tb_alloc: %s passed", name);
    end else begin
      failed++;
      $display("FAIL tb_alloc: %s failed with %0d errors", name, errors);
    end
    errors = 0;
  endtask

  // Report a mismatch
  task automatic report(input int g, input string message);
    errors++;
    if (errors <= 12) begin
      $display("FAIL tb_alloc: group %0d cycle %0d: %s", g, cycle, message);
    end
  endtask

  function automatic int bank_of(input int entry);
    return entry % NUM_BANKS;
  endfunction

  // Draw a record, with the two ends of the fine-time range more often
  function automatic rec_t random_record();
    logic [95:0] bits;
    rec_t record;
    int pick;
    bits   = {$urandom, $urandom, $urandom};
    record = rec_t'(bits[REC_W-1:0]);
    pick   = int'($urandom % 8);
    unique case (pick)
      0: record.fine = '0;
      1: record.fine = FINE_W'(FINE_TOP);
      default: record.fine = FINE_W'($urandom % FINE_VALUES);
    endcase
    return record;
  endfunction

  // Build the stream hit of a record, without its stamp
  function automatic hit_t hit_of(input rec_t record);
    hit_t hit;
    hit.addr   = record.addr;
    hit.hitmap = record.hitmap;
    hit.tot    = record.tot;
    hit.fine   = record.fine;
    return hit;
  endfunction

  // Compare a hit with the fields of its record
  function automatic bit hit_matches(input hit_t hit, input rec_t record);
    return (hit.addr == record.addr) && (hit.hitmap == record.hitmap) &&
        (hit.tot == record.tot) && (hit.fine == record.fine);
  endfunction

  // Require both ends of the fine-time range
  task automatic report_fine(input int low, input int high, input string what);
    $display("tb_alloc: %0d hits with fine time 0 and %0d with fine time %0d %s", low, high,
             FINE_TOP, what);
    if ((low == 0) || (high == 0)) begin
      report(0, $sformatf("fine times 0 and %0d not both %s", FINE_TOP, what));
    end
  endtask

  // Find an entry in a queue
  function automatic int find_in(ref int items[$], input int entry);
    for (int i = 0; i < items.size(); i++) begin
      if (items[i] == entry) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Build a returned list from entries held outside
  task automatic build_return(input int g, input int length);
    int pick;
    int entry;
    int members[$];
    for (int i = 0; i < length; i++) begin
      pick  = int'($urandom % out_list[g].size());
      entry = out_list[g][pick];
      out_list[g].delete(pick);
      members.push_back(entry);
      state[g][entry] = ST_RETURNING;
    end
    for (int i = 0; i + 1 < members.size(); i++) begin
      link_next[g][members[i]] = members[i+1];
      link_written[g][members[i]] = 1'b1;
    end
    ret_head[g].push_back(members[0]);
    ret_tail[g].push_back(members[members.size()-1]);
    ret_count[g].push_back(members.size());
    foreach (members[i]) ret_entries[g].push_back(members[i]);
  endtask

  // Drive one group for the coming cycle
  task automatic drive_group(input int g);
    int length;
    // Offer a stream item
    if (stream_done[g]) begin
      stream_valid[g] = 1'b0;
      stream_done[g]  = 1'b0;
    end
    if (!stream_valid[g] && (($urandom % 100) < record_pct)) begin
      stream_valid[g] = 1'b1;
      stream_item[g].is_close = (($urandom % 100) < close_pct);
      stream_item[g].seq = SEQ_W'($urandom);
      offer_rec[g] = random_record();
      stream_item[g].hit = hit_of(offer_rec[g]);
    end

    // Offer a returned list
    if (returns_on && (ret_count[g].size() == 0) && (out_list[g].size() > keep_target[g])) begin
      length = 1 + int'($urandom % MAX_LIST);
      build_return(g, (length > out_list[g].size()) ? out_list[g].size() : length);
      if (retarget_on && (($urandom % 4) == 0)) begin
        keep_target[g] = int'($urandom % (ENTRIES * 3 / 4 + 1));
      end
    end
    spl_valid[g] = (ret_count[g].size() != 0);
    if (spl_valid[g]) begin
      spl_list[g].head  = ENTRY_W'(ret_head[g][0]);
      spl_list[g].tail  = ENTRY_W'(ret_tail[g][0]);
      spl_list[g].count = COUNT_W'(ret_count[g][0]);
    end else begin
      spl_list[g] = list_t'($urandom);
    end

    // Request a walk read
    rd_valid[g] = 1'b0;
    rd_entry[g] = ENTRY_W'($urandom);
    if ((out_list[g].size() != 0) && (($urandom % 100) < read_pct)) begin
      rd_target[g] = out_list[g][$urandom%out_list[g].size()];
      rd_valid[g]  = 1'b1;
      rd_entry[g]  = ENTRY_W'(rd_target[g]);
    end

    sw_ready[g]   = (($urandom % 100) < sw_ready_pct);

    // Answer the link read granted two cycles ago
    lnk_next[g]   = ENTRY_W'($urandom);
    lnk_double[g] = 1'b0;
    if (answer_valid[g] && answer_performed[g]) begin
      if (answer_poison[g]) begin
        lnk_double[g]  = 1'b1;
        poison_wait[g] = 1'b1;
        poison_age[g]  = 0;
      end else begin
        lnk_next[g] = ENTRY_W'(answer_next[g]);
      end
    end
  endtask

  // Count taken records whose operation has not come out yet
  function automatic int records_pending(input int g);
    int count;
    count = 0;
    foreach (exp_close[g][i]) begin
      if (!exp_close[g][i]) begin
        count++;
      end
    end
    return count;
  endfunction

  // Check and perform one granted prefetch read
  task automatic take_link_read(input int g);
    bit valid;
    bit performed;
    bit poison;
    int entry;
    int next;
    valid = pf_valid[g] && pf_grant[g];
    performed = 1'b0;
    poison = 1'b0;
    entry = 0;
    next = 0;

    // Retire the read answered this cycle
    if (answer_valid[g] && answer_performed[g]) begin
      in_flight[g]--;
    end

    // Find the entry the bucket reads, following the latest prefetch read
    if (valid && pf_follow[g]) begin
      follows[g]++;
      if (issued_valid[g]) begin
        performed = issued_performed[g] && !issued_poison[g];
        entry = issued_next[g];
      end else if (answer_valid[g]) begin
        late_follows[g]++;
        performed = answer_performed[g] && !answer_poison[g];
        entry = answer_next[g];
      end else begin
        report(g, "follow without a prefetch read granted one or two cycles before");
      end
    end else if (valid) begin
      performed = 1'b1;
      entry = int'(pf_entry[g]);
      if ((issued_valid[g] && issued_performed[g]) || (answer_valid[g] && answer_performed[g]))
      begin
        report(g, $sformatf("head read of %0d with a prefetch read in flight", entry));
      end
      if (answer_valid[g] && answer_performed[g] && answer_poison[g]) begin
        report(g, $sformatf("link read of %0d issued by entry with an uncorrectable response", entry
               ));
      end
    end
    if (valid && !performed) begin
      squashed[g]++;
      if (pf_follow[g] && !issued_valid[g]) begin
        late_squashed[g]++;
      end
    end

    // Move the head of the free list towards the pool
    if (performed) begin
      if ((flist[g].size() < 2) || (flist[g][0] != entry)) begin
        report(g, $sformatf(
               "link read of %0d, free list head %0d of %0d",
               entry,
               (flist[g].size() != 0) ? flist[g][0] : -1,
               flist[g].size()
               ));
      end else begin
        void'(flist[g].pop_front());
        state[g][entry] = ST_POOL;
        pool_count[g]++;
      end
      if (sw_valid[g] && sw_ready[g] && (int'(sw_entry[g]) == entry)) begin
        report(g, $sformatf("link read of %0d in the cycle of its splice write", entry));
      end
      if (!link_written[g][entry]) begin
        report(g, $sformatf("link read of %0d never written", entry));
      end
      in_flight[g]++;
      if (in_flight[g] > most_in_flight[g]) begin
        most_in_flight[g] = in_flight[g];
      end
      if (in_flight[g] > 2) begin
        report(g, $sformatf("%0d prefetch reads in flight", in_flight[g]));
      end
      if (pool_count[g] - records_pending(g) > POOL_DEPTH) begin
        report(g, $sformatf(
               "pool and reads in flight hold %0d entries, %0d records pending",
               pool_count[g],
               records_pending(
                   g
               )
               ));
      end
      next = link_next[g][entry];
      if ((poisons[g] < MAX_POISON) && (($urandom % 1000) < poison_pct)) begin
        poison = 1'b1;
        poisons[g]++;
      end
    end

    // Advance the reads in flight
    answer_valid[g] = issued_valid[g];
    answer_performed[g] = issued_performed[g];
    answer_poison[g] = issued_poison[g];
    answer_next[g] = issued_next[g];
    issued_valid[g] = valid;
    issued_performed[g] = performed;
    issued_poison[g] = poison;
    issued_next[g] = next;
  endtask

  // Check an operation against the expected stream order
  task automatic check_op(input int g);
    int   entry;
    int   where;
    bit   close_expected;
    int   seq_expected;
    rec_t rec_expected;
    bit   was_valid;
    int   was_bank;
    bit   was_granted;
    if (!op_valid[g]) begin
      return;
    end
    ops_seen[g]++;
    if (exp_close[g].size() == 0) begin
      report(g, "operation without a taken stream item");
      return;
    end
    close_expected = exp_close[g].pop_front();
    seq_expected = exp_seq[g].pop_front();
    rec_expected = exp_rec[g].pop_front();
    was_valid = exp_rd_valid[g].pop_front();
    was_bank = exp_rd_bank[g].pop_front();
    was_granted = exp_rd_grant[g].pop_front();
    if ((op[g].is_decide != close_expected) || (int'(op[g].seq) != seq_expected)) begin
      report(g, $sformatf(
             "operation %0d/%0d, expected %0d/%0d",
             op[g].is_decide,
             op[g].seq,
             close_expected,
             seq_expected
             ));
      return;
    end
    if (close_expected) begin
      return;
    end

    // Check where the entry came from
    entry = int'(op[g].entry);
    case (state[g][entry])
      ST_FRESH: begin
        if (entry != fresh_next[g]) begin
          report(g, $sformatf("fresh entry %0d out of order, expected %0d", entry, fresh_next[g]));
        end
        fresh_next[g]++;
        fresh_ops[g]++;
      end
      ST_POOL: begin
        pool_count[g]--;
        pool_ops[g]++;
      end
      ST_LIST: begin
        where = find_in(flist[g], entry);
        if (flist[g].size() != 1) begin
          report(
              g, $sformatf(
              "entry %0d taken from a free list of %0d without a link read", entry, flist[g].size()
              ));
        end
        if (where >= 0) begin
          flist[g].delete(where);
        end
        pool_ops[g]++;
      end
      default: begin
        report(g, $sformatf("entry %0d handed out in state %0d", entry, state[g][entry]));
      end
    endcase
    if ((state[g][entry] != ST_FRESH) && (fresh_next[g] < ENTRIES) && !(was_valid && (bank_of(
            fresh_next[g]
        ) == was_bank))) begin
      report(g, $sformatf("entry %0d reused while fresh entry %0d was free", entry, fresh_next[g]));
    end

    // Check the walk read grant of that cycle
    if (was_valid && (was_granted == (bank_of(entry) == was_bank))) begin
      report(g, $sformatf(
             "read grant %0d with write bank %0d and read bank %0d",
             was_granted,
             bank_of(
                 entry
             ),
             was_bank
             ));
    end

    state[g][entry] = ST_OUT;
    stored[g][entry] = rec_expected;
    link_written[g][entry] = 1'b0;
    out_list[g].push_back(entry);
    if (watch_valid[g] && (entry == watch_entry[g])) begin
      watch_seen[g] = 1'b1;
    end
    if (sweep_on) begin
      sweep_hits[g][entry]++;
      sweep_allocs[g]++;
    end
  endtask

  // Sample one group before the clock edge
  task automatic sample_group(input int g);
    int expected_free;
    int entry;
    int length;
    bit stream_taken;
    bit writes_link;

    // Compare the free count
    expected_free = ENTRIES - taken_total[g] + spliced_total[g] - leaked_total[g];
    if (int'(free_count[g]) != expected_free) begin
      report(g, $sformatf("free count %0d, expected %0d", free_count[g], expected_free));
    end

    // Check a free-list cut
    if (leak[g] != '0) begin
      if (!poison_wait[g]) begin
        report(g, $sformatf("leak of %0d without an uncorrectable response", leak[g]));
      end else begin
        if (int'(leak[g]) != flist[g].size()) begin
          report(g, $sformatf("leak %0d, expected %0d", leak[g], flist[g].size()));
        end
        if (!flist_error) begin
          report(g, "cut without a free-list error");
        end
        for (int i = 0; i < flist[g].size(); i++) begin
          state[g][flist[g][i]] = ST_LEAKED;
        end
        leaked_total[g] += flist[g].size();
        flist[g].delete();
        poison_wait[g] = 1'b0;
        cuts[g]++;
      end
    end
    if (poison_wait[g]) begin
      poison_age[g]++;
      if (poison_age[g] > HANG_CYCLES) begin
        report(g, "uncorrectable response never cut the list");
        poison_wait[g] = 1'b0;
      end
    end

    check_op(g);

    // Check the bank word written for the operation above
    if (probe_write[g]) begin
      rec_t record;
      record = stored[g][probe_entry[g]];
      if (probe_word[g] != {(WORD_W - HIT_W)'(0), record.addr, record.hitmap, record.tot, record.fine})
      begin
        report(g, $sformatf(
               "entry %0d bank word %h, record %h", probe_entry[g], probe_word[g], record));
      end
      words_fine_low += int'(record.fine == '0);
      words_fine_high += int'(record.fine == FINE_W'(FINE_TOP));
    end

    // Check walk read data
    if (rd_due[g]) begin
      if (!hit_matches(rd_data[g], rd_expected[g])) begin
        report(g, $sformatf(
               "read data %h, fine time %0d, expected record %h, fine time %0d",
               rd_data[g],
               rd_data[g].fine,
               rd_expected[g],
               rd_expected[g].fine
               ));
      end
      reads_fine_low += int'(rd_expected[g].fine == '0);
      reads_fine_high += int'(rd_expected[g].fine == FINE_W'(FINE_TOP));
    end

    // Advance the read granted last cycle
    rd_due[g] = rd_mid[g];
    rd_expected[g] = rd_mid_expected[g];
    rd_mid[g] = rd_wait[g];
    rd_mid_expected[g] = rd_wait_expected[g];
    rd_wait[g] = 1'b0;

    // Compare the awaited flag of this cycle's response
    if (pf_expect[g] !== (answer_valid[g] && answer_performed[g])) begin
      report(g, $sformatf(
             "awaited flag %0b, expected %0b", pf_expect[g], answer_valid[g] && answer_performed[g]
             ));
    end

    take_link_read(g);

    // Take a splice
    if (spl_valid[g] && spl_ready[g]) begin
      writes_link = sw_valid[g];
      if (writes_link) begin
        if (!sw_ready[g]) begin
          report(g, "splice taken before its link write");
        end
        if ((flist[g].size() == 0) || (int'(sw_entry[g]) != flist[g][$]) ||
            (sw_next[g] != spl_list[g].head)) begin
          report(g, $sformatf(
                 "link write %0d -> %0d, free tail %0d",
                 sw_entry[g],
                 sw_next[g],
                 (flist[g].size() != 0) ? flist[g][$] : -1
                 ));
        end
        link_next[g][sw_entry[g]] = int'(sw_next[g]);
        link_written[g][sw_entry[g]] = 1'b1;
      end else begin
        if (flist[g].size() > 1) begin
          report(g, $sformatf("splice loaded over a free list of %0d", flist[g].size()));
        end else if (flist[g].size() == 1) begin
          state[g][flist[g][0]] = ST_POOL;
          pool_count[g]++;
          void'(flist[g].pop_front());
        end
      end
      length = ret_count[g].pop_front();
      void'(ret_head[g].pop_front());
      void'(ret_tail[g].pop_front());
      for (int i = 0; i < length; i++) begin
        entry = ret_entries[g].pop_front();
        flist[g].push_back(entry);
        state[g][entry] = ST_LIST;
      end
      spliced_total[g] += length;
    end else if (sw_valid[g] && sw_ready[g]) begin
      report(g, "link write taken without its splice");
    end

    // Take the stream head
    stream_taken = stream_valid[g] && stream_ready[g];
    if (drop[g]) begin
      drops[g]++;
      if (!stream_taken || stream_item[g].is_close) begin
        report(g, "drop without a record taken");
      end
      if ((fresh_next[g] < ENTRIES) || (pool_count[g] != 0) || (flist[g].size() != 0) ||
          spl_valid[g]) begin
        report(g, $sformatf(
               "drop with fresh %0d, pool %0d, list %0d, splice %0d",
               ENTRIES - fresh_next[g],
               pool_count[g],
               flist[g].size(),
               spl_valid[g]
               ));
      end
    end else if (stream_taken) begin
      exp_close[g].push_back(stream_item[g].is_close);
      exp_seq[g].push_back(int'(stream_item[g].seq));
      exp_rec[g].push_back(offer_rec[g]);
      exp_rd_valid[g].push_back(rd_valid[g]);
      exp_rd_bank[g].push_back(bank_of(int'(rd_entry[g])));
      exp_rd_grant[g].push_back(rd_grant[g]);
      if (!stream_item[g].is_close) begin
        taken_total[g]++;
        allocs[g]++;
      end else if (rd_valid[g] && !rd_grant[g]) begin
        report(g, "read refused in a cycle without a write");
      end
    end else if (rd_valid[g] && !rd_grant[g]) begin
      report(g, "read refused in a cycle without a write");
    end
    stream_done[g] = stream_taken;

    // Count allocations for the rate measurement
    if (measure_on) begin
      measure_cycles[g]++;
      if (stream_taken && !drop[g] && !stream_item[g].is_close) begin
        measure_allocs[g]++;
      end
    end

    // Require a record taken in every cycle of the stream test
    if (stream_on && stream_valid[g]) begin
      if (stream_taken && !drop[g]) begin
        stream_records[g]++;
      end else begin
        stream_low[g]++;
        report(
            g,
            drop[g] ? "record dropped in the stream test" : "stream not ready in the stream test");
      end
    end

    // Count records that wait while the free list holds entries
    if (rate_on && stream_valid[g] && !stream_taken && !stream_item[g].is_close &&
        ((pool_count[g] != 0) || (flist[g].size() != 0))) begin
      rate_waits[g]++;
    end

    // Watch for a stuck record
    if (stream_valid[g] && !stream_taken && !stream_item[g].is_close &&
        ((fresh_next[g] < ENTRIES) || (pool_count[g] != 0) || (flist[g].size() != 0))) begin
      hang_age[g]++;
      if (hang_age[g] == HANG_CYCLES) begin
        report(g, $sformatf(
               "record waits with fresh %0d, pool %0d, list %0d",
               ENTRIES - fresh_next[g],
               pool_count[g],
               flist[g].size()
               ));
      end
    end else begin
      hang_age[g] = 0;
    end

    // Expect read data three cycles later
    if (rd_valid[g] && rd_grant[g]) begin
      rd_wait[g] = 1'b1;
      rd_wait_expected[g] = stored[g][rd_target[g]];
      reads_granted[g]++;
    end else if (rd_valid[g]) begin
      reads_denied[g]++;
    end
  endtask

  // Run one clock cycle
  task automatic step();
    bit any_leak;
    bit walk_wants;
    @(negedge clk);
    for (int g = 0; g < G; g++) begin
      drive_group(g);
    end
    #1;
    for (int g = 0; g < G; g++) begin
      if (walk_pct != 0) begin
        walk_wants  = (($urandom % 100) < walk_pct);
        pf_grant[g] = pf_valid[g] && !(walk_wants && walk_first[g]);
        if (pf_valid[g] && walk_wants) begin
          walk_first[g] = !walk_first[g];
        end
      end else begin
        pf_grant[g] = pf_valid[g] && (($urandom % 100) < grant_pct);
      end
    end
    #1;
    any_leak = 1'b0;
    for (int g = 0; g < G; g++) begin
      any_leak |= (leak[g] != '0);
      sample_group(g);
    end
    if (flist_error && !any_leak) begin
      report(0, "free-list error without a cut");
    end
    cycle++;
  endtask

  task automatic run(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      step();
    end
  endtask

  // Run until every group has dropped
  task automatic run_until_drops(input int limit);
    bit all;
    for (int g = 0; g < G; g++) begin
      drops[g] = 0;
    end
    for (int i = 0; i < limit; i++) begin
      step();
      all = 1'b1;
      for (int g = 0; g < G; g++) begin
        all &= (drops[g] != 0);
      end
      if (all) begin
        return;
      end
    end
    for (int g = 0; g < G; g++) begin
      if (drops[g] == 0) begin
        report(g, "no drop with a full buffer");
      end
    end
  endtask

  task automatic reset_model();
    for (int g = 0; g < G; g++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        state[g][e] = ST_FRESH;
        link_written[g][e] = 1'b0;
        link_next[g][e] = 0;
      end
      flist[g].delete();
      out_list[g].delete();
      exp_close[g].delete();
      exp_seq[g].delete();
      exp_rec[g].delete();
      exp_rd_valid[g].delete();
      exp_rd_bank[g].delete();
      exp_rd_grant[g].delete();
      ret_head[g].delete();
      ret_tail[g].delete();
      ret_count[g].delete();
      ret_entries[g].delete();
      pool_count[g] = 0;
      fresh_next[g] = 0;
      leaked_total[g] = 0;
      taken_total[g] = 0;
      spliced_total[g] = 0;
      poisons[g] = 0;
      poison_wait[g] = 1'b0;
      issued_valid[g] = 1'b0;
      answer_valid[g] = 1'b0;
      in_flight[g] = 0;
      most_in_flight[g] = 0;
      follows[g] = 0;
      late_follows[g] = 0;
      rd_due[g] = 1'b0;
      rd_wait[g] = 1'b0;
      rd_mid[g] = 1'b0;
      hang_age[g] = 0;
      watch_valid[g] = 1'b0;
      walk_first[g] = 1'b0;
      keep_target[g] = ENTRIES / 2;
      stream_valid[g] = 1'b0;
      stream_done[g] = 1'b0;
      stream_item[g] = '0;
      offer_rec[g] = '0;
      spl_valid[g] = 1'b0;
      spl_list[g] = '0;
      rd_valid[g] = 1'b0;
      rd_entry[g] = '0;
      sw_ready[g] = 1'b0;
      pf_grant[g] = 1'b0;
      lnk_next[g] = '0;
      lnk_double[g] = 1'b0;
    end
  endtask

  task automatic apply_reset();
    reset_model();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Allocate from one long free list at one record a cycle
  task automatic stream_test();
    int length;
    bit fresh_left;
    $display("tb_alloc: use up the fresh entries");
    record_pct = 100;
    close_pct = 0;
    read_pct = 0;
    grant_pct = 100;
    sw_ready_pct = 100;
    poison_pct = 0;
    returns_on = 1'b0;
    retarget_on = 1'b0;
    for (int i = 0; i < ENTRIES + 1000; i++) begin
      step();
      fresh_left = 1'b0;
      for (int g = 0; g < G; g++) begin
        fresh_left |= (fresh_next[g] < ENTRIES);
      end
      if (!fresh_left) begin
        break;
      end
    end
    record_pct = 0;
    run(16);

    // Return one long list per group and let the pool fill
    length = (STREAM_LIST < ENTRIES / 2) ? STREAM_LIST : ENTRIES / 2;
    $display("tb_alloc: return a list of %0d entries to every group", length);
    for (int g = 0; g < G; g++) begin
      if (fresh_next[g] < ENTRIES) begin
        report(g, $sformatf("%0d fresh entries left", ENTRIES - fresh_next[g]));
      end
      build_return(g, length);
    end
    run(STREAM_FILL);
    for (int g = 0; g < G; g++) begin
      if (ret_count[g].size() != 0) begin
        report(g, "long list not taken");
      end
      stream_low[g] = 0;
      stream_records[g] = 0;
      follows[g] = 0;
      most_in_flight[g] = 0;
    end

    // Offer a record every cycle with no walk reads
    $display("tb_alloc: one record a cycle for %0d cycles", STREAM_CYCLES);
    record_pct = 100;
    stream_on  = 1'b1;
    run(STREAM_CYCLES);
    for (int g = 0; g < G; g++) begin
      $display(
          "tb_alloc: group %0d took %0d records, %0d cycles without, %0d follows, %0d reads in flight at most",
          g, stream_records[g], stream_low[g], follows[g], most_in_flight[g]);
      if (stream_records[g] != STREAM_CYCLES) begin
        report(g, $sformatf("%0d records taken in %0d cycles", stream_records[g], STREAM_CYCLES));
      end
      stream_records[g] = 0;
      stream_low[g] = 0;
      keep_target[g] = ENTRIES / 2;
    end

    // Keep streaming while short lists come back to the tail
    $display("tb_alloc: one record a cycle with lists returning for %0d cycles",
             STREAM_RETURN_CYCLES);
    returns_on = 1'b1;
    run(STREAM_RETURN_CYCLES);
    stream_on  = 1'b0;
    record_pct = 0;
    returns_on = 1'b0;
    run(16);
    for (int g = 0; g < G; g++) begin
      $display("tb_alloc: group %0d took %0d records, %0d cycles without, %0d entries spliced", g,
               stream_records[g], stream_low[g], spliced_total[g]);
      if (stream_records[g] != STREAM_RETURN_CYCLES) begin
        report(g, $sformatf(
               "%0d records taken in %0d cycles", stream_records[g], STREAM_RETURN_CYCLES));
      end
    end
    report_fine(words_fine_low, words_fine_high, "written");
    finish_test("stream");
  endtask

  // Measure allocations a cycle at three walk link read loads
  task automatic contention_test();
    int loads[3];
    int all_allocs;
    int all_cycles;
    bit outside;
    loads = '{0, 50, 100};
    $display("tb_alloc: allocation rate with walk link reads");
    returns_on = 1'b1;
    record_pct = 100;
    close_pct  = 0;
    grant_pct  = 100;
    foreach (loads[i]) begin
      walk_pct = loads[i];
      for (int g = 0; g < G; g++) begin
        measure_cycles[g] = 0;
        measure_allocs[g] = 0;
      end
      measure_on = 1'b1;
      run(CONTENTION_CYCLES);
      measure_on = 1'b0;
      all_allocs = 0;
      all_cycles = 0;
      for (int g = 0; g < G; g++) begin
        all_allocs += measure_allocs[g];
        all_cycles += measure_cycles[g];
      end
      $display(
          "tb_alloc: walk link reads in %0d %% of cycles: %0.3f allocations a cycle per group (%0d in %0d group cycles)",
          walk_pct, real'(all_allocs) / real'(all_cycles), all_allocs, all_cycles);
    end
    walk_pct   = 0;

    // Bring every entry back before the sweep
    record_pct = 0;
    for (int i = 0; i < 4 * ENTRIES + 200; i++) begin
      step();
      outside = 1'b0;
      for (int g = 0; g < G; g++) begin
        outside |= (out_list[g].size() != 0) || (ret_count[g].size() != 0);
      end
      if (!outside) begin
        break;
      end
    end
    run(16);
    for (int g = 0; g < G; g++) begin
      if ((out_list[g].size() != 0) || (ret_count[g].size() != 0)) begin
        report(g, $sformatf("%0d entries still outside", out_list[g].size()));
      end
    end
    finish_test("contention");
  endtask

  int seed;
  string test_name;
  int expected_sweep;
  int watch_index;
  bit waiting;

  // Run the random and directed phases
  task automatic default_test();
    // Random traffic with returns, reads and a few uncorrectable responses
    $display("tb_alloc: random traffic for %0d cycles", RANDOM_CYCLES);
    record_pct = 70;
    close_pct = 10;
    read_pct = 60;
    grant_pct = 70;
    sw_ready_pct = 75;
    poison_pct = 0;
    returns_on = 1'b1;
    retarget_on = 1'b1;
    for (int g = 0; g < G; g++) begin
      ops_seen[g] = 0;
      fresh_ops[g] = 0;
      pool_ops[g] = 0;
      cuts[g] = 0;
      squashed[g] = 0;
      late_squashed[g] = 0;
      reads_denied[g] = 0;
      reads_granted[g] = 0;
    end
    run(RANDOM_CYCLES);
    for (int g = 0; g < G; g++) begin
      $display("tb_alloc: group %0d ops %0d fresh %0d reused %0d cuts %0d reads %0d/%0d denied", g,
               ops_seen[g], fresh_ops[g], pool_ops[g], cuts[g], reads_denied[g],
               reads_granted[g] + reads_denied[g]);
      $display("tb_alloc: group %0d link reads %0d follows, %0d of them late", g, follows[g],
               late_follows[g]);
      if (pool_ops[g] == 0) begin
        report(g, "no entry reused");
      end
      if (late_follows[g] == 0) begin
        report(g, "no late follow");
      end
    end
    report_fine(reads_fine_low, reads_fine_high, "read back");
    report_fine(words_fine_low, words_fine_high, "written");
    finish_test("random");

    // Force a cut on every group
    $display("tb_alloc: uncorrectable responses");
    poison_pct = 1000;
    for (int g = 0; g < G; g++) begin
      poisons[g] = MAX_POISON - 1;
      cuts[g] = 0;
      squashed[g] = 0;
      late_squashed[g] = 0;
      keep_target[g] = 0;
    end
    for (int i = 0; i < 20 * ENTRIES + 2000; i++) begin
      step();
      waiting = 1'b0;
      for (int g = 0; g < G; g++) begin
        waiting |= (cuts[g] == 0);
      end
      if (!waiting) begin
        break;
      end
    end
    poison_pct = 0;
    run(50);
    for (int g = 0; g < G; g++) begin
      if (cuts[g] == 0) begin
        report(g, "no free-list cut seen");
      end
      $display(
          "tb_alloc: group %0d cuts %0d leaked %0d, %0d squashed reads, %0d of them late follows",
          g, cuts[g], leaked_total[g], squashed[g], late_squashed[g]);
    end
    finish_test("cut");

    // Fill the buffer until records drop
    $display("tb_alloc: full buffer");
    returns_on = 1'b0;
    record_pct = 100;
    close_pct  = 0;
    run_until_drops(20 * ENTRIES + 1000);
    finish_test("full");

    // Return one entry into a full buffer and see it allocated
    $display("tb_alloc: single-entry list into a full buffer");
    for (int g = 0; g < G; g++) begin
      watch_valid[g] = 1'b1;
      watch_seen[g] = 1'b0;
      watch_entry[g] = out_list[g][$urandom%out_list[g].size()];
      state[g][watch_entry[g]] = ST_RETURNING;
      watch_index = find_in(out_list[g], watch_entry[g]);
      out_list[g].delete(watch_index);
      ret_head[g].push_back(watch_entry[g]);
      ret_tail[g].push_back(watch_entry[g]);
      ret_count[g].push_back(1);
      ret_entries[g].push_back(watch_entry[g]);
    end
    run(HANG_CYCLES);
    for (int g = 0; g < G; g++) begin
      if (!watch_seen[g]) begin
        report(g, $sformatf("returned entry %0d never allocated", watch_entry[g]));
      end
      watch_valid[g] = 1'b0;
    end
    run_until_drops(HANG_CYCLES);
    finish_test("last_entry");

    // Return every entry and stop records
    $display("tb_alloc: return every entry");
    record_pct  = 0;
    returns_on  = 1'b1;
    retarget_on = 1'b0;
    for (int g = 0; g < G; g++) begin
      keep_target[g] = 0;
    end
    run(4 * ENTRIES + 200);
    for (int g = 0; g < G; g++) begin
      if ((out_list[g].size() != 0) || (ret_count[g].size() != 0)) begin
        report(g, $sformatf("%0d entries still outside", out_list[g].size()));
      end
      if (int'(free_count[g]) != ENTRIES - leaked_total[g]) begin
        report(g, $sformatf(
               "free count %0d after return, expected %0d", free_count[g], ENTRIES - leaked_total[g]
               ));
      end
    end
    finish_test("return");

    // Measure the allocation rate while walk link reads contend for the port
    contention_test();

    // Allocate everything once more, one record a cycle with every link read granted
    $display("tb_alloc: allocate every free entry");
    returns_on = 1'b0;
    record_pct = 100;
    close_pct  = 0;
    grant_pct  = 100;
    rate_on    = 1'b1;
    for (int g = 0; g < G; g++) begin
      rate_waits[g]   = 0;
      sweep_allocs[g] = 0;
      for (int e = 0; e < ENTRIES; e++) begin
        sweep_hits[g][e] = 0;
      end
    end
    sweep_on = 1'b1;
    run_until_drops(20 * ENTRIES + 1000);
    run(4);
    sweep_on  = 1'b0;
    rate_on   = 1'b0;
    grant_pct = 70;
    for (int g = 0; g < G; g++) begin
      $display("tb_alloc: group %0d allocated %0d free-list entries, %0d cycles waited", g,
               sweep_allocs[g], rate_waits[g]);
      if (rate_waits[g] != 0) begin
        report(g, $sformatf("records waited %0d cycles with free entries", rate_waits[g]));
      end
      expected_sweep = ENTRIES - leaked_total[g];
      if (sweep_allocs[g] != expected_sweep) begin
        report(g, $sformatf("%0d entries allocated, expected %0d", sweep_allocs[g], expected_sweep
               ));
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if ((state[g][e] == ST_LEAKED) ? (sweep_hits[g][e] != 0) : (sweep_hits[g][e] != 1)) begin
          report(g, $sformatf("entry %0d allocated %0d times", e, sweep_hits[g][e]));
        end
      end
    end
    finish_test("sweep");

    // Reset and run random traffic with uncorrectable responses
    $display("tb_alloc: reset, then random traffic with uncorrectable responses");
    apply_reset();
    for (int g = 0; g < G; g++) begin
      fresh_ops[g] = 0;
      cuts[g] = 0;
      squashed[g] = 0;
      late_squashed[g] = 0;
    end
    record_pct  = 70;
    close_pct   = 10;
    returns_on  = 1'b1;
    retarget_on = 1'b1;
    poison_pct  = 5;
    run(RANDOM_CYCLES);
    poison_pct = 0;
    run(50);
    for (int g = 0; g < G; g++) begin
      if (fresh_ops[g] != ENTRIES) begin
        report(g, $sformatf("%0d fresh entries after reset, expected %0d", fresh_ops[g], ENTRIES));
      end
      $display(
          "tb_alloc: group %0d cuts %0d leaked %0d, %0d squashed reads, %0d of them late follows",
          g, cuts[g], leaked_total[g], squashed[g], late_squashed[g]);
    end
    finish_test("reset_random_cut");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    errors = 0;
    cycle = 0;
    sweep_on = 1'b0;
    rate_on = 1'b0;
    measure_on = 1'b0;
    walk_pct = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    $display("tb_alloc: %0d groups of %0d entries", G, ENTRIES);
    stream_on = 1'b0;
    words_fine_low = 0;
    words_fine_high = 0;
    reads_fine_low = 0;
    reads_fine_high = 0;
    apply_reset();

    if ($value$plusargs("test=%s", test_name) && (test_name == "stream")) begin
      stream_test();
    end else begin
      default_test();
    end

    $display("tb_alloc: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
