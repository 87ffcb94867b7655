// List-path testbench

module tb_listpath;
  import tgr_pkg::*;

  localparam int G = NUM_GROUPS;
  localparam int ENTRIES = GROUP_ENTRIES;
  localparam int MAX_OPEN = RING_SLOTS - 16;
  localparam int STALL_LIMIT = 256;
  localparam int DRAIN_LIMIT = 40000;
  localparam int WAIT_LIMIT = 60000;
  localparam int MAX_REPORTS = 40;
  localparam int BANK_LOSS_PERCENT = 5;
  localparam int NO_ENTRY = -1;
  localparam int FINE_STEP = 167;

  typedef struct packed {
    stream_item_t item;
    logic forced;
    logic need_splice;
    logic marked;
    int expect_entry;
  } tb_item_t;

  typedef struct packed {
    int   granted;
    int   row;
    int   entry;
    int   position;
    int   total;
    logic cancelled;
    hit_t hit;
  } tb_step_t;

  logic clk;
  logic rst_n;

  // Group streams and alloc ports
  logic stream_valid[G];
  stream_item_t stream_item[G];
  logic stream_ready[G];
  logic [COUNT_W-1:0] free_count[G];
  logic a_op_valid[G];
  bucket_op_t a_op[G];
  logic a_pf_valid[G];
  logic [ENTRY_W-1:0] a_pf_entry[G];
  logic a_pf_follow[G];
  logic a_pf_grant[G];
  logic [ENTRY_W-1:0] a_lnk_next[G];
  logic a_lnk_double[G];
  logic a_pf_expect[G];
  logic a_sw_valid[G];
  logic [ENTRY_W-1:0] a_sw_entry[G];
  logic [ENTRY_W-1:0] a_sw_next[G];
  logic a_sw_ready[G];
  logic a_spl_valid[G];
  list_t a_spl_list[G];
  logic a_spl_ready[G];
  logic rd_valid[G];
  logic [ENTRY_W-1:0] rd_entry[G];
  logic rd_grant[G];
  hit_t rd_data[G];
  logic drop[G];
  logic [COUNT_W-1:0] alloc_leak[G];
  logic flist_error;

  // Bucket ports
  logic [G-1:0] op_valid;
  bucket_op_t [G-1:0] op;
  logic [G-1:0] dec_valid;
  decide_t [G-1:0] dec;
  logic [G-1:0] pf_valid;
  logic [G-1:0][ENTRY_W-1:0] pf_entry;
  logic [G-1:0] pf_follow;
  logic [G-1:0] pf_grant;
  logic [G-1:0] wk_valid;
  logic [G-1:0][ENTRY_W-1:0] wk_entry;
  logic [G-1:0] wk_grant;
  logic [G-1:0][ENTRY_W-1:0] lnk_next;
  logic [G-1:0] lnk_single;
  logic [G-1:0] lnk_double;
  logic [G-1:0] pf_expect;
  logic [G-1:0] sw_valid;
  logic [G-1:0][ENTRY_W-1:0] sw_entry;
  logic [G-1:0][ENTRY_W-1:0] sw_next;
  logic [G-1:0] sw_ready;
  logic [G-1:0] corrected;
  logic [G-1:0] uncorrectable;

  // Expire ports
  logic close_take;
  logic [SEQ_W-1:0] close_seq;
  logic [REFS_W-1:0] close_refs;
  logic [HELD_W-1:0] close_row;
  logic close_ready;
  logic [G-1:0] spl_valid;
  list_t [G-1:0] spl_list;
  logic [G-1:0] spl_ready;
  logic done_valid;
  logic [SEQ_W-1:0] done_seq;
  logic row_free_valid;
  logic [HELD_W-1:0] row_free;
  logic hr_valid;
  logic [HELD_W-1:0] hr_row;
  logic hr_grant;
  held_t [G-1:0] hr_data;
  logic wmsg_valid;
  walk_msg_t wmsg;
  logic wmsg_ready;
  logic [COUNT_W+1:0] expire_leak;

  // Join per-group views as the top does
  for (genvar g = 0; g < G; g++) begin : g_view
    assign op_valid[g]     = a_op_valid[g];
    assign op[g]           = a_op[g];
    assign pf_valid[g]     = a_pf_valid[g];
    assign pf_entry[g]     = a_pf_entry[g];
    assign pf_follow[g]    = a_pf_follow[g];
    assign a_pf_grant[g]   = pf_grant[g];
    assign a_lnk_next[g]   = lnk_next[g];
    assign a_lnk_double[g] = lnk_double[g];
    assign pf_expect[g]    = a_pf_expect[g];
    assign sw_valid[g]     = a_sw_valid[g];
    assign sw_entry[g]     = a_sw_entry[g];
    assign sw_next[g]      = a_sw_next[g];
    assign a_sw_ready[g]   = sw_ready[g];
    assign a_spl_valid[g]  = spl_valid[g];
    assign a_spl_list[g]   = spl_list[g];
    assign spl_ready[g]    = a_spl_ready[g];
  end

  tgr_alloc u_alloc (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_stream_valid(stream_valid),
      .i_stream_item (stream_item),
      .o_stream_ready(stream_ready),
      .o_free_count  (free_count),
      .o_op_valid    (a_op_valid),
      .o_op          (a_op),
      .o_pf_valid    (a_pf_valid),
      .o_pf_entry    (a_pf_entry),
      .o_pf_follow   (a_pf_follow),
      .i_pf_grant    (a_pf_grant),
      .i_lnk_next    (a_lnk_next),
      .i_lnk_double  (a_lnk_double),
      .o_pf_expect   (a_pf_expect),
      .o_sw_valid    (a_sw_valid),
      .o_sw_entry    (a_sw_entry),
      .o_sw_next     (a_sw_next),
      .i_sw_ready    (a_sw_ready),
      .i_spl_valid   (a_spl_valid),
      .i_spl_list    (a_spl_list),
      .o_spl_ready   (a_spl_ready),
      .i_rd_valid    (rd_valid),
      .i_rd_entry    (rd_entry),
      .o_rd_grant    (rd_grant),
      .o_rd_data     (rd_data),
      .o_drop        (drop),
      .o_leak        (alloc_leak),
      .o_flist_error (flist_error)
  );

  tgr_bucket u_bucket (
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

  tgr_expire u_expire (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_close_take    (close_take),
      .i_close_seq     (close_seq),
      .i_close_refs    (close_refs),
      .i_close_row     (close_row),
      .o_close_ready   (close_ready),
      .i_dec_valid     (dec_valid),
      .i_dec           (dec),
      .o_spl_valid     (spl_valid),
      .o_spl_list      (spl_list),
      .i_spl_ready     (spl_ready),
      .o_done_valid    (done_valid),
      .o_done_seq      (done_seq),
      .o_row_free_valid(row_free_valid),
      .o_row_free      (row_free),
      .i_hr_valid      (hr_valid),
      .i_hr_row        (hr_row),
      .o_hr_grant      (hr_grant),
      .o_hr_data       (hr_data),
      .i_wmsg_valid    (wmsg_valid),
      .i_wmsg          (wmsg),
      .o_wmsg_ready    (wmsg_ready),
      .o_leak          (expire_leak)
  );

  // Traffic knobs
  int rec_pct;
  int recs_per_cycle;
  int old_pct;
  int pref_group;
  bit advance_en;
  int cross_cycles;
  int close_lag;
  int close_upto;
  int trig_pct;
  int refs_max;
  int force_refs;
  bit close_push_rec;
  bit allow_drop;
  int walk_pct;
  int hr_pct;
  int msg_pct;

  // Ingress and trigger side
  int cycle;
  int cur_x;
  int oldest_x;
  int rec_id;
  int next_row;
  int closes_inflight;
  tb_item_t fifo[G][$];
  int n_queued[G];
  bit pushed[G];
  tb_item_t inject_q[G][$];
  int close_queue[$];
  int close_refs_of[RING_SLOTS];
  int close_row_of[RING_SLOTS];

  // List model
  tb_item_t expect_op[G][$];
  int n_inflight[G];
  int dec_expect[G][$];
  list_t open_l[G][RING_SLOTS];
  list_t held_l[HELD_ROWS][G];
  bit row_busy[HELD_ROWS];
  int row_refs[HELD_ROWS];
  int row_walks[HELD_ROWS];
  list_t pend[G][$];
  int mnext[G][ENTRIES];
  hit_t entry_hit[G][ENTRIES];
  bit live[G][ENTRIES];
  bit lost[G][ENTRIES];
  bit tag_of[G][ENTRIES];
  int flist[G][$];
  bit in_flist[G][ENTRIES];
  int outside[G];
  int leaked[G];
  int last_diff[G];
  int inj_entry[G];
  bit inj_active[G];
  int single_flips[G];
  int squash_entry[G];

  // Link reads of the last two cycles, index 0 granted last cycle
  bit pf_go[G][2];
  bit pf_follows[G][2];
  bit pf_late[G][2];
  bit pf_done[G][2];
  int pf_addr[G][2];
  int pf_tail[G][2];
  bit wk_go[G][2];

  // Walk side
  int jobs[$];
  bit hr_wait;
  int hr_job_row;
  bit next_loaded;
  int next_job_row;
  held_t next_data[G];
  bit walk_busy;
  int walk_row;
  bit ch_active[G];
  int ch_cur[G];
  int ch_left[G];
  int ch_done[G];
  int ch_total[G];
  tb_step_t link_q[G][$];
  tb_step_t data_q[G][$];
  bit held_trunc[HELD_ROWS][G];
  int walk_fault[G];
  int trunc_leak_total;
  walk_msg_t msgq[$];
  bit wmsg_took;

  // Figures
  longint st_both_req[G];
  longint st_both_grant[G];
  longint st_rd_req[G];
  longint st_rd_denied[G];
  longint st_rd_denied_write[G];
  longint st_wk_lost[G];
  longint st_write_held[G];
  longint st_late_follow[G];
  int drops[G];
  int head_wait[G];
  int alloc_total[G];
  int stall[G];
  int pushes[G];
  int append_run[G];
  int append_run_max[G];
  int append_run_seq[G];
  int spl_near_empty;
  int cc_pushed;
  int cc_found;
  int nofree;
  int untriggered_busy;
  int uncorrectable_seen;
  int corrected_seen;
  int corrected_count[G];
  int uncorrectable_count[G];
  int squash_seen[G];
  int flist_error_seen;
  int expire_leak_total;
  int cuts;

  // Results
  int errors;
  int passed;
  int failed;
  int phase_errors;
  string phase_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void report(input string text);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("tb_listpath: FAIL cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic int rnd(input int range);
    if (range <= 1) begin
      return 0;
    end
    return int'($urandom % range);
  endfunction

  function automatic bit chance(input int percent);
    return rnd(100) < percent;
  endfunction

  function automatic string show(input list_t l);
    return $sformatf("{head %0d, tail %0d, count %0d}", l.head, l.tail, l.count);
  endfunction

  // Clear every model structure
  task automatic init_all();
    rec_pct = 0;
    recs_per_cycle = 4;
    old_pct = 0;
    pref_group = -1;
    advance_en = 1'b0;
    cross_cycles = CROSSING_CYCLES;
    close_lag = 1000000;
    close_upto = -1;
    trig_pct = 0;
    refs_max = 1;
    force_refs = -1;
    close_push_rec = 1'b0;
    allow_drop = 1'b0;
    walk_pct = 100;
    hr_pct = 100;
    msg_pct = 100;
    cycle = 0;
    cur_x = 0;
    oldest_x = 0;
    rec_id = 1;
    next_row = 0;
    closes_inflight = 0;
    close_queue.delete();
    jobs.delete();
    msgq.delete();
    hr_wait = 1'b0;
    hr_job_row = 0;
    next_loaded = 1'b0;
    next_job_row = 0;
    walk_busy = 1'b0;
    walk_row = 0;
    wmsg_took = 1'b0;
    spl_near_empty = 0;
    cc_pushed = 0;
    cc_found = 0;
    nofree = 0;
    untriggered_busy = 0;
    uncorrectable_seen = 0;
    corrected_seen = 0;
    flist_error_seen = 0;
    expire_leak_total = 0;
    cuts = 0;
    trunc_leak_total = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    phase_errors = 0;
    for (int s = 0; s < RING_SLOTS; s++) begin
      close_refs_of[s] = 0;
      close_row_of[s]  = 0;
    end
    for (int r = 0; r < HELD_ROWS; r++) begin
      row_busy[r]  = 1'b0;
      row_refs[r]  = 0;
      row_walks[r] = 0;
      for (int g = 0; g < G; g++) begin
        held_l[r][g] = '0;
        held_trunc[r][g] = 1'b0;
      end
    end
    for (int g = 0; g < G; g++) begin
      fifo[g].delete();
      inject_q[g].delete();
      expect_op[g].delete();
      dec_expect[g].delete();
      pend[g].delete();
      flist[g].delete();
      n_queued[g] = 0;
      pushed[g] = 1'b0;
      n_inflight[g] = 0;
      outside[g] = 0;
      leaked[g] = 0;
      last_diff[g] = 0;
      inj_entry[g] = NO_ENTRY;
      inj_active[g] = 1'b0;
      single_flips[g] = 0;
      squash_entry[g] = NO_ENTRY;
      corrected_count[g] = 0;
      uncorrectable_count[g] = 0;
      squash_seen[g] = 0;
      for (int i = 0; i < 2; i++) begin
        pf_go[g][i] = 1'b0;
        pf_follows[g][i] = 1'b0;
        pf_late[g][i] = 1'b0;
        pf_done[g][i] = 1'b0;
        pf_addr[g][i] = NO_ENTRY;
        pf_tail[g][i] = NO_ENTRY;
        wk_go[g][i] = 1'b0;
      end
      ch_active[g] = 1'b0;
      ch_cur[g] = 0;
      ch_left[g] = 0;
      ch_done[g] = 0;
      ch_total[g] = 0;
      link_q[g].delete();
      data_q[g].delete();
      walk_fault[g] = NO_ENTRY;
      next_data[g] = '0;
      drops[g] = 0;
      head_wait[g] = 0;
      alloc_total[g] = 0;
      stall[g] = 0;
      pushes[g] = 0;
      append_run[g] = 0;
      append_run_max[g] = 0;
      append_run_seq[g] = -1;
      for (int s = 0; s < RING_SLOTS; s++) begin
        open_l[g][s] = '0;
      end
      for (int e = 0; e < ENTRIES; e++) begin
        mnext[g][e] = 0;
        entry_hit[g][e] = '0;
        live[g][e] = 1'b0;
        lost[g][e] = 1'b0;
        tag_of[g][e] = 1'b0;
        in_flist[g][e] = 1'b0;
      end
    end
    clear_figures();
    close_take = 1'b0;
    close_seq = '0;
    close_refs = '0;
    close_row = '0;
    hr_valid = 1'b0;
    hr_row = '0;
    wmsg_valid = 1'b0;
    wmsg = '0;
    wk_valid = '0;
    wk_entry = '0;
    for (int g = 0; g < G; g++) begin
      stream_valid[g] = 1'b0;
      stream_item[g] = '0;
      rd_valid[g] = 1'b0;
      rd_entry[g] = '0;
    end
  endtask

  task automatic clear_figures();
    for (int g = 0; g < G; g++) begin
      st_both_req[g] = 0;
      st_both_grant[g] = 0;
      st_rd_req[g] = 0;
      st_rd_denied[g] = 0;
      st_rd_denied_write[g] = 0;
      st_wk_lost[g] = 0;
      st_write_held[g] = 0;
      st_late_follow[g] = 0;
    end
  endtask

  // Build one record of crossing x
  function automatic tb_item_t make_record(input int x);
    tb_item_t it;
    it = '0;
    it.item.is_close = 1'b0;
    it.item.seq = SEQ_W'(x % RING_SLOTS);
    it.item.hit.addr = ADDR_W'($urandom);
    it.item.hit.hitmap = PIXELS'($urandom);
    it.item.hit.tot = (PIXELS * TOT_W)'(rec_id);
    // Step the fine time through all values
    it.item.hit.fine = FINE_W'(rec_id * FINE_STEP);
    it.expect_entry = NO_ENTRY;
    rec_id++;
    return it;
  endfunction

  function automatic void push_item(input int g, input tb_item_t it);
    fifo[g].push_back(it);
    if (!it.item.is_close) begin
      n_queued[g]++;
      pushed[g] = 1'b1;
      pushes[g]++;
    end
  endfunction

  function automatic bit eligible(input int g);
    return !pushed[g] && (fifo[g].size() < STREAM_DEPTH) && (int'(free_count[g]) - n_queued[g] > 0);
  endfunction

  // Steer like the ingress
  function automatic int steer();
    int start;
    if ((pref_group >= 0) && eligible(pref_group)) begin
      return pref_group;
    end
    start = rnd(G);
    for (int k = 0; k < G; k++) begin
      if (eligible((start + k) % G) && ((start + k) % G != pref_group)) begin
        return (start + k) % G;
      end
    end
    return -1;
  endfunction

  function automatic bit same_list(input list_t got, input list_t want);
    return (got.count == want.count) &&
        ((want.count == 0) || ((got.head == want.head) && (got.tail == want.tail)));
  endfunction

  // Walk the model list and count marked records
  function automatic int count_tags(input int g, input list_t l);
    int e;
    int tags;
    e = int'(l.head);
    tags = 0;
    for (int k = 0; k < int'(l.count); k++) begin
      tags += int'(tag_of[g][e]);
      e = mnext[g][e];
    end
    return tags;
  endfunction

  function automatic int find_flist(input int g, input int e);
    foreach (flist[g][i]) begin
      if (flist[g][i] == e) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Cut a held list at the entry with the bad link
  function automatic void apply_truncation(input walk_msg_t m);
    int r;
    int g;
    int e;
    list_t l;
    r = int'(m.row);
    g = int'(m.group);
    l = held_l[r][g];
    if (held_trunc[r][g]) begin
      return;
    end
    e = int'(l.head);
    for (int k = 0; k < int'(m.count) - 1; k++) begin
      e = mnext[g][e];
    end
    if ((e != int'(m.tail)) || (int'(m.count) + int'(m.leaked) != int'(l.count))) begin
      report($sformatf(
             "truncation of row %0d group %0d at %0d/%0d does not fit %s",
             r,
             g,
             m.tail,
             m.count,
             show(
                 l
             )
             ));
      return;
    end
    for (int k = 0; k < int'(m.leaked); k++) begin
      e = mnext[g][e];
      lost[g][e] = 1'b1;
      live[g][e] = 1'b0;
    end
    held_l[r][g].tail  = m.tail;
    held_l[r][g].count = m.count;
    held_trunc[r][g]   = 1'b1;
    leaked[g] += int'(m.leaked);
    trunc_leak_total += int'(m.leaked);
  endfunction

  // Check the address of a performed prefetch read
  // The list is read from its head towards its tail, and never at the tail.
  function automatic void check_pf_read(input int g, input int e, input int tail);
    if ((e < 0) || (e >= ENTRIES) || !in_flist[g][e]) begin
      report($sformatf("group %0d prefetch read of entry %0d outside the free list", g, e));
    end else if (e == tail) begin
      report($sformatf("group %0d prefetch read of the free-list tail %0d", g, e));
    end
  endfunction

  // Check a resolved follow, or count it when it reads the word behind a cut
  function automatic void check_follow(input int g, input bit done, input int e, input int tail);
    if (done) begin
      check_pf_read(g, e, tail);
    end else if ((e != NO_ENTRY) && (e == squash_entry[g])) begin
      squash_seen[g]++;
    end
  endfunction

  // Sample every handshake of the cycle before the clock edge
  task automatic observe();
    bit took_record[G];
    tb_item_t it;
    list_t l;
    int e;
    int s;
    int r;
    int n;
    int diff;
    int spliced[G];
    bit matched;
    bit answered;
    bit grant_go;
    bit grant_late;
    bit grant_done;
    int grant_addr;
    int grant_tail;

    for (int g = 0; g < G; g++) begin
      spliced[g] = 0;

      // Check entry conservation
      diff = outside[g] + n_inflight[g] + int'(free_count[g]) - ENTRIES;
      if ((diff != 0) && (diff != last_diff[g])) begin
        report($sformatf(
               "group %0d conservation off by %0d: outside %0d, in flight %0d, free count %0d",
               g,
               diff,
               outside[g],
               n_inflight[g],
               free_count[g]
               ));
      end
      last_diff[g] = diff;

      // Check the response to the read granted two cycles ago
      answered = (pf_go[g][1] && pf_done[g][1]) || wk_go[g][1];
      if (!answered && (lnk_single[g] || lnk_double[g])) begin
        report($sformatf(
               "group %0d link response flags single %0b double %0b answer no performed read",
               g,
               lnk_single[g],
               lnk_double[g]
               ));
      end
      if (pf_expect[g] != (pf_go[g][1] && pf_done[g][1])) begin
        report($sformatf(
               "group %0d prefetch expect %0b, prefetch read granted %0b and performed %0b",
               g,
               pf_expect[g],
               pf_go[g][1],
               pf_done[g][1]
               ));
      end

      // Resolve the follow granted last cycle
      // Its address is the pointer of the response just checked, and it is
      // not performed when that response is uncorrectable or was not performed.
      if (pf_go[g][0] && pf_follows[g][0] && !pf_late[g][0]) begin
        pf_done[g][0] = pf_done[g][1] && !lnk_double[g];
        if (pf_done[g][1]) begin
          pf_addr[g][0] = int'(lnk_next[g]);
        end
        check_follow(g, pf_done[g][0], pf_addr[g][0], pf_tail[g][0]);
      end

      // Take the link read grants of this cycle
      // A follow with no prefetch read in the cycle before follows the read
      // of the cycle before that, whose response is on the port now.
      grant_go   = pf_valid[g] && pf_grant[g];
      grant_late = 1'b0;
      grant_done = 1'b1;
      grant_addr = pf_follow[g] ? NO_ENTRY : int'(pf_entry[g]);
      grant_tail = (flist[g].size() != 0) ? flist[g][$] : NO_ENTRY;
      if (grant_go && pf_follow[g] && !pf_go[g][0]) begin
        if (!pf_go[g][1]) begin
          report($sformatf(
                 "group %0d follow granted without a prefetch read one or two cycles before", g));
          grant_done = 1'b0;
        end else begin
          grant_late = 1'b1;
          grant_done = pf_done[g][1] && !lnk_double[g];
          if (pf_done[g][1]) begin
            grant_addr = int'(lnk_next[g]);
          end
          st_late_follow[g]++;
          check_follow(g, grant_done, grant_addr, grant_tail);
        end
      end
      if (grant_go && !pf_follow[g] &&
          ((pf_go[g][0] && pf_done[g][0]) || (pf_go[g][1] && pf_done[g][1] && !lnk_double[g])))
      begin
        report($sformatf("group %0d head read granted with a prefetch read in flight", g));
      end

      // Shift the link read grants
      pf_go[g][1] = pf_go[g][0];
      pf_follows[g][1] = pf_follows[g][0];
      pf_late[g][1] = pf_late[g][0];
      pf_done[g][1] = pf_done[g][0];
      pf_addr[g][1] = pf_addr[g][0];
      pf_tail[g][1] = pf_tail[g][0];
      wk_go[g][1] = wk_go[g][0];
      pf_go[g][0] = grant_go;
      pf_follows[g][0] = pf_follow[g];
      pf_late[g][0] = grant_late;
      pf_done[g][0] = grant_done;
      pf_addr[g][0] = grant_addr;
      pf_tail[g][0] = grant_tail;
      wk_go[g][0] = wk_valid[g] && wk_grant[g];
      if (pf_go[g][0] && wk_go[g][0]) begin
        report($sformatf("group %0d granted a prefetch and a walk link read together", g));
      end
      if (pf_go[g][0] && !pf_follow[g]) begin
        check_pf_read(g, pf_addr[g][0], pf_tail[g][0]);
      end

      // Count read and write overlap
      took_record[g] = stream_valid[g] && stream_ready[g] && !stream_item[g].is_close && !drop[g];
      if (rd_valid[g]) begin
        st_rd_req[g]++;
        if (!rd_grant[g]) begin
          st_rd_denied[g]++;
          if (took_record[g]) begin
            st_rd_denied_write[g]++;
          end
        end else if (wk_valid[g] && !wk_grant[g]) begin
          st_wk_lost[g]++;
        end
        if (stream_valid[g] && !stream_item[g].is_close && (free_count[g] != 0)) begin
          st_both_req[g]++;
          if (took_record[g] && rd_grant[g]) begin
            st_both_grant[g]++;
          end
          if (!took_record[g] && rd_grant[g]) begin
            st_write_held[g]++;
          end
        end
      end

      // Count records held back while entries are free
      if (stream_valid[g] && !stream_item[g].is_close && !stream_ready[g] &&
          (int'(free_count[g]) > 2 * POOL_DEPTH)) begin
        head_wait[g]++;
      end

      // Take the stream head
      if (stream_valid[g] && stream_ready[g]) begin
        it = fifo[g].pop_front();
        stall[g] = 0;
        if (!it.item.is_close) begin
          n_queued[g]--;
        end
        if (drop[g]) begin
          if (it.item.is_close) begin
            report($sformatf("group %0d dropped a close marker", g));
          end else begin
            drops[g]++;
            if ((free_count[g] != 0) || spl_valid[g]) begin
              report($sformatf(
                     "group %0d dropped a record with free count %0d, splice %0b",
                     g,
                     free_count[g],
                     spl_valid[g]
                     ));
            end else if (!allow_drop) begin
              report($sformatf("group %0d dropped a record the ingress steered there", g));
            end
          end
        end else begin
          expect_op[g].push_back(it);
          if (!it.item.is_close) begin
            n_inflight[g]++;
          end
        end
      end else begin
        if (drop[g]) begin
          report($sformatf("group %0d drop without a taken record", g));
        end
        if (fifo[g].size() != 0) begin
          if ((free_count[g] != 0) || fifo[g][0].item.is_close) begin
            stall[g]++;
            if (stall[g] == STALL_LIMIT) begin
              report($sformatf(
                     "group %0d stream stalled %0d cycles with free count %0d",
                     g,
                     STALL_LIMIT,
                     free_count[g]
                     ));
            end
          end
        end
      end

      // Follow bucket operations
      if (a_op_valid[g]) begin
        if (expect_op[g].size() == 0) begin
          report($sformatf("group %0d operation with nothing taken", g));
        end else begin
          it = expect_op[g].pop_front();
          s  = int'(it.item.seq);
          if ((a_op[g].is_decide != it.item.is_close) || (int'(a_op[g].seq) != s)) begin
            report($sformatf(
                   "group %0d op decide %0b seq %0d, expected decide %0b seq %0d",
                   g,
                   a_op[g].is_decide,
                   a_op[g].seq,
                   it.item.is_close,
                   s
                   ));
          end
          if (!it.item.is_close) begin
            e = int'(a_op[g].entry);
            n_inflight[g]--;
            alloc_total[g]++;
            if (live[g][e]) begin
              report($sformatf("group %0d entry %0d allocated twice while live", g, e));
            end
            if (lost[g][e]) begin
              report($sformatf("group %0d leaked entry %0d allocated", g, e));
            end
            if ((it.expect_entry != NO_ENTRY) && (e != it.expect_entry)) begin
              report($sformatf(
                     "group %0d record got entry %0d, expected spliced entry %0d",
                     g,
                     e,
                     it.expect_entry
                     ));
            end
            live[g][e] = 1'b1;
            entry_hit[g][e] = it.item.hit;
            tag_of[g][e] = it.marked;
            outside[g]++;
            n = find_flist(g, e);
            if (n >= 0) begin
              flist[g].delete(n);
            end
            in_flist[g][e] = 1'b0;
            if (open_l[g][s].count == 0) begin
              open_l[g][s].head = ENTRY_W'(e);
            end else begin
              mnext[g][open_l[g][s].tail] = e;
            end
            open_l[g][s].tail  = ENTRY_W'(e);
            open_l[g][s].count = open_l[g][s].count + 1'b1;
            if (append_run_seq[g] == s) begin
              append_run[g]++;
            end else begin
              append_run[g] = 1;
              append_run_seq[g] = s;
            end
            if (append_run[g] > append_run_max[g]) begin
              append_run_max[g] = append_run[g];
            end
          end else begin
            dec_expect[g].push_back(s);
          end
        end
      end else begin
        append_run_seq[g] = -1;
      end

      // Compare decide results
      if (dec_valid[g]) begin
        if (dec_expect[g].size() == 0) begin
          report($sformatf("group %0d decide result without a decide", g));
        end else begin
          s = dec_expect[g].pop_front();
          l = open_l[g][s];
          if (int'(dec[g].seq) != s) begin
            report($sformatf("group %0d decide of seq %0d, expected %0d", g, dec[g].seq, s));
          end
          if (!same_list(dec[g].list, l)) begin
            report($sformatf(
                   "group %0d seq %0d decided %s, model %s", g, s, show(dec[g].list), show(l)));
          end
          cc_found += count_tags(g, l);
          open_l[g][s] = '0;
          if (close_refs_of[s] == 0) begin
            if (l.count != 0) begin
              pend[g].push_back(l);
            end
          end else begin
            held_l[close_row_of[s]][g] = l;
          end
        end
      end

      // Take splices at the alloc
      if (spl_valid[g] && spl_ready[g]) begin
        matched = 1'b0;
        foreach (pend[g][i]) begin
          if (!matched && (pend[g][i] == spl_list[g])) begin
            matched = 1'b1;
            l = pend[g][i];
            pend[g].delete(i);
          end
        end
        if (!matched) begin
          report($sformatf("group %0d splice of %s matches no returned list", g, show(spl_list[g])
                 ));
        end else begin
          if (free_count[g] <= 1) begin
            spl_near_empty++;
          end
          outside[g] -= int'(l.count);
          spliced[g] = int'(l.count);
          e = int'(l.head);
          for (int k = 0; k < int'(l.count); k++) begin
            live[g][e] = 1'b0;
            flist[g].push_back(e);
            in_flist[g][e] = 1'b1;
            e = mnext[g][e];
          end
        end
      end

      // Check a free-list cut
      if (alloc_leak[g] != 0) begin
        n = int'(alloc_leak[g]);
        r = inj_active[g] ? find_flist(g, inj_entry[g]) : -1;
        if (r < 0) begin
          report($sformatf("group %0d leaked %0d entries with no injected error pending", g, n));
        end else begin
          diff = flist[g].size() - r - 1;
          if ((n != diff) && (n != diff - spliced[g])) begin
            report($sformatf(
                   "group %0d free-list cut leaked %0d, model has %0d after entry %0d",
                   g,
                   n,
                   diff,
                   inj_entry[g]
                   ));
          end
          $display("tb_listpath: group %0d free list cut at entry %0d, %0d entries leaked", g,
                   inj_entry[g], n);
        end
        for (int k = 0; (k < n) && (flist[g].size() != 0); k++) begin
          e = flist[g].pop_back();
          in_flist[g][e] = 1'b0;
          lost[g][e] = 1'b1;
        end
        outside[g] += n;
        leaked[g] += n;
        inj_active[g] = 1'b0;
        cuts++;
      end
      if (corrected[g]) begin
        corrected_seen++;
        corrected_count[g]++;
        if (single_flips[g] == 0) begin
          report($sformatf("group %0d corrected a link with no fault injected", g));
        end
      end
      if (uncorrectable[g]) begin
        uncorrectable_seen++;
        uncorrectable_count[g]++;
        if ((inj_entry[g] == NO_ENTRY) && (walk_fault[g] == NO_ENTRY)) begin
          report($sformatf("group %0d uncorrectable link with no fault injected", g));
        end
      end
    end

    if (flist_error) begin
      flist_error_seen++;
    end
    expire_leak_total += int'(expire_leak);

    // Close channel
    if (close_take && !close_ready) begin
      report("close taken while the expire was not ready");
    end
    if (done_valid) begin
      if (close_queue.size() == 0) begin
        report($sformatf("done of seq %0d with no close taken", done_seq));
      end else begin
        s = close_queue.pop_front();
        closes_inflight--;
        if (int'(done_seq) != s) begin
          report($sformatf("done of seq %0d, expected %0d", done_seq, s));
        end
        for (int k = 0; k < close_refs_of[s]; k++) begin
          jobs.push_back(close_row_of[s]);
        end
      end
    end

    // Release held rows
    if (row_free_valid) begin
      r = int'(row_free);
      if (!row_busy[r] || (row_walks[r] != row_refs[r])) begin
        report($sformatf(
               "row %0d freed with busy %0b after %0d of %0d walks",
               r,
               row_busy[r],
               row_walks[r],
               row_refs[r]
               ));
      end
      row_busy[r] = 1'b0;
    end

    // Walk side handshakes
    if (hr_valid && hr_grant) begin
      hr_wait = 1'b1;
      hr_job_row = jobs.pop_front();
    end
    for (int g = 0; g < G; g++) begin
      if (rd_valid[g] && rd_grant[g] && (!wk_valid[g] || wk_grant[g])) begin
        tb_step_t step;
        ch_left[g]--;
        ch_done[g]++;
        step.granted = cycle;
        step.row = walk_row;
        step.entry = ch_cur[g];
        step.position = ch_done[g];
        step.total = ch_total[g];
        step.cancelled = 1'b0;
        step.hit = entry_hit[g][ch_cur[g]];
        data_q[g].push_back(step);
        if (wk_valid[g]) begin
          link_q[g].push_back(step);
        end

        // Step on from the model, the link is checked when it arrives
        if (ch_left[g] == 0) begin
          ch_active[g] = 1'b0;
        end else begin
          ch_cur[g] = mnext[g][ch_cur[g]];
        end
      end
    end
    if (wmsg_valid && wmsg_ready) begin
      wmsg_took = 1'b1;
      r = int'(msgq[0].row);
      if (msgq[0].is_trunc) begin
        apply_truncation(msgq[0]);
      end else begin
        row_walks[r]++;
      end
      void'(msgq.pop_front());
      if (!row_busy[r] || (row_walks[r] > row_refs[r])) begin
        report($sformatf("walk message for row %0d beyond its %0d references", r, row_refs[r]));
      end else if ((row_walks[r] == row_refs[r]) && !wmsg.is_trunc) begin
        // The last walk starts the splice of the row's lists, ahead of the row free pulse
        for (int g = 0; g < G; g++) begin
          if (held_l[r][g].count != 0) begin
            pend[g].push_back(held_l[r][g]);
          end
          held_l[r][g] = '0;
        end
      end
    end
  endtask

  // Check the link of one walk step, and cut the walk at a bad link
  function automatic void check_link(input int g, input tb_step_t step);
    if (lnk_double[g]) begin
      if (step.entry != walk_fault[g]) begin
        report($sformatf(
               "row %0d group %0d uncorrectable link at entry %0d", step.row, g, step.entry));
      end else begin
        walk_msg_t m;
        m = '0;
        m.is_trunc = 1'b1;
        m.row = HELD_W'(step.row);
        m.group = GROUP_W'(g);
        m.tail = ENTRY_W'(step.entry);
        m.count = COUNT_W'(step.position);
        m.leaked = COUNT_W'(step.total - step.position);
        msgq.push_back(m);
        $display("tb_listpath: row %0d group %0d cut at entry %0d after %0d entries, %0d leaked",
                 step.row, g, step.entry, step.position, step.total - step.position);
      end
      cancel_steps(g, step.granted);
    end else if (int'(lnk_next[g]) != mnext[g][step.entry]) begin
      report($sformatf(
             "row %0d group %0d link of entry %0d reads %0d, model %0d",
             step.row,
             g,
             step.entry,
             lnk_next[g],
             mnext[g][step.entry]
             ));
      cancel_steps(g, step.granted);
    end
  endfunction

  // Stop a chain and drop its steps issued after the given cycle
  function automatic void cancel_steps(input int g, input int granted);
    ch_active[g] = 1'b0;
    foreach (link_q[g][i]) begin
      if (link_q[g][i].granted > granted) begin
        link_q[g][i].cancelled = 1'b1;
      end
    end
    foreach (data_q[g][i]) begin
      if (data_q[g][i].granted > granted) begin
        data_q[g][i].cancelled = 1'b1;
      end
    end
  endfunction

  // Take responses and drive the next cycle
  task automatic drive();
    tb_item_t it;
    int s;
    int g;
    int x;
    int refs;
    int row;
    bit room;
    bit idle;

    cycle++;
    for (int k = 0; k < G; k++) begin
      pushed[k] = 1'b0;
    end

    // Load the held row read last cycle
    if (hr_wait) begin
      hr_wait = 1'b0;
      for (int k = 0; k < G; k++) begin
        if ((hr_data[k].truncated != held_trunc[hr_job_row][k]) || !same_list(
                hr_data[k].list, held_l[hr_job_row][k]
            )) begin
          report($sformatf(
                 "row %0d group %0d held %s truncated %0b, model %s",
                 hr_job_row,
                 k,
                 show(
                     hr_data[k].list
                 ),
                 hr_data[k].truncated,
                 show(
                     held_l[hr_job_row][k]
                 )
                 ));
        end
        next_data[k] = hr_data[k];
      end
      next_loaded  = 1'b1;
      next_job_row = hr_job_row;
    end

    // Check records read three cycles ago
    for (int k = 0; k < G; k++) begin
      if ((data_q[k].size() != 0) && (data_q[k][0].granted + 3 <= cycle)) begin
        tb_step_t step;
        step = data_q[k].pop_front();
        if (step.granted + 3 != cycle) begin
          report($sformatf("group %0d data read of entry %0d checked late", k, step.entry));
        end else if (!step.cancelled && (rd_data[k] != step.hit)) begin
          report($sformatf(
                 "row %0d group %0d entry %0d read %h, fine time %0d, stored %h, fine time %0d",
                 step.row,
                 k,
                 step.entry,
                 rd_data[k],
                 rd_data[k].fine,
                 step.hit,
                 step.hit.fine
                 ));
        end
      end
    end

    // Check links read two cycles ago
    for (int k = 0; k < G; k++) begin
      if ((link_q[k].size() != 0) && (link_q[k][0].granted + 2 <= cycle)) begin
        tb_step_t step;
        step = link_q[k].pop_front();
        if (step.granted + 2 != cycle) begin
          report($sformatf("group %0d link read of entry %0d checked late", k, step.entry));
        end else if (!step.cancelled) begin
          check_link(k, step);
        end
      end
    end

    // Report a finished row
    idle = 1'b1;
    for (int k = 0; k < G; k++) begin
      idle &= !ch_active[k] && (link_q[k].size() == 0) && (data_q[k].size() == 0);
    end
    if (walk_busy && idle) begin
      walk_msg_t m;
      m = '0;
      m.is_trunc = 1'b0;
      m.row = HELD_W'(walk_row);
      msgq.push_back(m);
      walk_busy = 1'b0;
    end

    // Start the next walk
    if (!walk_busy && next_loaded) begin
      walk_busy = 1'b1;
      walk_row = next_job_row;
      next_loaded = 1'b0;
      for (int k = 0; k < G; k++) begin
        ch_active[k] = (next_data[k].list.count != 0);
        ch_cur[k] = int'(next_data[k].list.head);
        ch_left[k] = int'(next_data[k].list.count);
        ch_total[k] = ch_left[k];
        ch_done[k] = 0;
      end
    end

    // Request walk reads
    for (int k = 0; k < G; k++) begin
      rd_valid[k] = 1'b0;
      wk_valid[k] = 1'b0;
      if (ch_active[k] && chance(walk_pct)) begin
        rd_valid[k] = 1'b1;
        rd_entry[k] = ENTRY_W'(ch_cur[k]);
        wk_valid[k] = (ch_left[k] > 1);
        wk_entry[k] = ENTRY_W'(ch_cur[k]);
      end
    end

    // Request the next held row
    hr_valid = 1'b0;
    if (!next_loaded && !hr_wait && (jobs.size() != 0) && chance(hr_pct)) begin
      hr_valid = 1'b1;
      hr_row   = HELD_W'(jobs[0]);
    end

    // Offer walk messages
    if (wmsg_took) begin
      wmsg_valid = 1'b0;
      wmsg_took  = 1'b0;
    end
    if (!wmsg_valid && (msgq.size() != 0) && chance(msg_pct)) begin
      wmsg_valid = 1'b1;
      wmsg = msgq[0];
    end

    // Advance the crossing
    if (advance_en && (cross_cycles > 0) && (cycle % cross_cycles == 0) &&
        (cur_x - oldest_x < MAX_OPEN)) begin
      cur_x++;
    end

    // Close the oldest crossing
    close_take = 1'b0;
    room = 1'b1;
    for (int k = 0; k < G; k++) begin
      room &= (fifo[k].size() <= STREAM_DEPTH - 2);
    end
    if ((oldest_x <= cur_x) && ((oldest_x <= close_upto) || (cur_x - oldest_x >= close_lag)) &&
        close_ready && (closes_inflight < CLOSE_DEPTH) && room) begin
      s = oldest_x % RING_SLOTS;
      if (force_refs >= 0) begin
        refs = force_refs;
      end else begin
        refs = chance(trig_pct) ? 1 + rnd(refs_max) : 0;
      end
      row = 0;
      if (refs != 0) begin
        if (row_busy[next_row]) begin
          refs = 0;
          untriggered_busy++;
        end else begin
          row = next_row;
          next_row = (next_row + 1) % HELD_ROWS;
          row_busy[row] = 1'b1;
          row_refs[row] = refs;
          row_walks[row] = 0;
          for (int k = 0; k < G; k++) begin
            held_l[row][k] = '0;
            held_trunc[row][k] = 1'b0;
          end
        end
      end
      close_refs_of[s] = refs;
      close_row_of[s] = row;
      close_take = 1'b1;
      close_seq = SEQ_W'(s);
      close_refs = REFS_W'(refs);
      close_row = HELD_W'(row);
      close_queue.push_back(s);
      closes_inflight++;

      // Push a record just ahead of the marker
      if (close_push_rec) begin
        g = steer();
        if (g >= 0) begin
          it = make_record(oldest_x);
          it.marked = 1'b1;
          push_item(g, it);
          cc_pushed++;
        end
      end
      for (int k = 0; k < G; k++) begin
        it = '0;
        it.item.is_close = 1'b1;
        it.item.seq = SEQ_W'(s);
        it.expect_entry = NO_ENTRY;
        push_item(k, it);
      end
      oldest_x++;
      if (oldest_x > cur_x) begin
        cur_x = oldest_x;
      end
    end

    // Push records queued by the test
    for (int k = 0; k < G; k++) begin
      if ((inject_q[k].size() != 0) && !pushed[k]) begin
        it = inject_q[k][0];
        if ((!it.need_splice || spl_valid[k]) && (it.forced || eligible(k))) begin
          it.item.seq = SEQ_W'(cur_x % RING_SLOTS);
          void'(inject_q[k].pop_front());
          push_item(k, it);
        end
      end
    end

    // Push generated records
    for (int k = 0; k < recs_per_cycle; k++) begin
      if (chance(rec_pct)) begin
        x = cur_x;
        if ((old_pct != 0) && chance(old_pct)) begin
          x = oldest_x + rnd(cur_x - oldest_x + 1);
        end
        g = steer();
        if (g < 0) begin
          nofree++;
        end else begin
          push_item(g, make_record(x));
        end
      end
    end

    // Drive the stream heads
    for (int k = 0; k < G; k++) begin
      stream_valid[k] = (fifo[k].size() != 0);
      stream_item[k]  = (fifo[k].size() != 0) ? fifo[k][0].item : '0;
    end
  endtask

  // Engine
  // Inputs change on the falling edge, and handshakes are sampled 3 time units later, once the
  // grants that the units compute from them have settled.
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) begin
        drive();
        #3;
        observe();
      end
    end
  end

  // Test control tasks
  task automatic tick(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  function automatic void phase_begin(input string name);
    phase_name   = name;
    phase_errors = errors;
    $display("tb_listpath: phase %s at cycle %0d", name, cycle);
  endfunction

  function automatic void phase_end();
    if (errors == phase_errors) begin
      passed++;
      $display("tb_listpath: phase %s passed", phase_name);
    end else begin
      failed++;
      $display("tb_listpath: phase %s FAILED with %0d errors", phase_name, errors - phase_errors);
    end
  endfunction

  function automatic bit quiet();
    bit q;
    q = (oldest_x > close_upto) && (close_queue.size() == 0) && (jobs.size() == 0) && !hr_wait &&
        !next_loaded && !walk_busy && (msgq.size() == 0) && !wmsg_valid;
    for (int g = 0; g < G; g++) begin
      q &= (fifo[g].size() == 0) && (inject_q[g].size() == 0) && (expect_op[g].size() == 0) &&
          (dec_expect[g].size() == 0) && (pend[g].size() == 0);
    end
    for (int r = 0; r < HELD_ROWS; r++) begin
      q &= !row_busy[r];
    end
    return q;
  endfunction

  // Close everything and check that every entry came back
  task automatic drain(input string step);
    int waited;
    int live_count;
    rec_pct = 0;
    advance_en = 1'b0;
    close_upto = cur_x;
    waited = 0;
    $display("tb_listpath: %s: draining from crossing %0d to %0d", step, oldest_x, cur_x);
    while (!quiet()) begin
      tick(1);
      waited++;
      if (waited == DRAIN_LIMIT) begin
        report($sformatf("%s: drain did not finish in %0d cycles", step, DRAIN_LIMIT));
        break;
      end
    end
    tick(20);
    for (int g = 0; g < G; g++) begin
      live_count = 0;
      for (int e = 0; e < ENTRIES; e++) begin
        live_count += int'(live[g][e]);
      end
      if ((live_count != 0) || (outside[g] != leaked[g]) ||
          (int'(free_count[g]) != ENTRIES - leaked[g])) begin
        report($sformatf(
               "%s: group %0d after drain free count %0d, live %0d, leaked %0d",
               step,
               g,
               free_count[g],
               live_count,
               leaked[g]
               ));
      end
    end
    $display("tb_listpath: %s: drained in %0d cycles, free counts %0d %0d %0d %0d", step, waited,
             free_count[0], free_count[1], free_count[2], free_count[3]);
  endtask

  function automatic string percent(input longint part, input longint whole);
    if (whole == 0) begin
      return "n/a";
    end
    return $sformatf("%0.2f %%", 100.0 * real'(part) / real'(whole));
  endfunction

  task automatic show_figures(input string label);
    for (int g = 0; g < G; g++) begin
      $display("tb_listpath: %s group %0d: write and read both granted %s of %0d cycles", label, g,
               percent(st_both_grant[g], st_both_req[g]), st_both_req[g]);
      $display("tb_listpath: %s group %0d: walk reads lost to bank conflicts %s of %0d", label, g,
               percent(st_rd_denied[g], st_rd_req[g]), st_rd_req[g]);
      $display("tb_listpath: %s group %0d: %0d losses with a write, %0d writes held back", label,
               g, st_rd_denied_write[g], st_write_held[g]);
      $display("tb_listpath: %s group %0d: %0d steps lost on the link port", label, g,
               st_wk_lost[g]);
      $display("tb_listpath: %s group %0d: %0d prefetch reads followed the response register",
               label, g, st_late_follow[g]);
    end
  endtask

  // Flip bits of one link word
  task automatic flip_link(input int g, input int e, input logic [LINK_W-1:0] mask);
    case (g)
      0:
      u_bucket.g_group[0].u_group.u_link_ram.g_flops.mem_r[e] =
          u_bucket.g_group[0].u_group.u_link_ram.g_flops.mem_r[e] ^ mask;
      1:
      u_bucket.g_group[1].u_group.u_link_ram.g_flops.mem_r[e] =
          u_bucket.g_group[1].u_group.u_link_ram.g_flops.mem_r[e] ^ mask;
      2:
      u_bucket.g_group[2].u_group.u_link_ram.g_flops.mem_r[e] =
          u_bucket.g_group[2].u_group.u_link_ram.g_flops.mem_r[e] ^ mask;
      default:
      u_bucket.g_group[3].u_group.u_link_ram.g_flops.mem_r[e] =
          u_bucket.g_group[3].u_group.u_link_ram.g_flops.mem_r[e] ^ mask;
    endcase
  endtask

  // Flip two check bits of one link word
  // Bits 0 and 1 hold the overall and first Hamming parity, so the word
  // decodes as uncorrectable with its pointer intact.
  task automatic corrupt_link(input int g, input int e);
    flip_link(g, e, 'h3);
  endtask

  // Flip one data bit of one link word
  task automatic flip_link_bit(input int g, input int e);
    flip_link(g, e, 'h8);
    single_flips[g]++;
  endtask

  function automatic tb_item_t forced_record(input bit need_splice, input int expect_entry);
    tb_item_t it;
    it = make_record(cur_x);
    it.forced = 1'b1;
    it.need_splice = need_splice;
    it.expect_entry = expect_entry;
    return it;
  endfunction

  // Tests
  task automatic test_appends();
    int x;
    int waited;
    int sizes[4] = '{300, 200, 500, 3600};
    int refs[4] = '{2, 0, 4, 1};
    int first_cycle[G];
    int first_wait[G];
    for (int round = 0; round < 4; round++) begin
      phase_begin($sformatf("appends refs %0d", refs[round]));
      advance_en = 1'b0;
      old_pct = 0;
      recs_per_cycle = G;
      force_refs = refs[round];
      x = cur_x;
      for (int g = 0; g < G; g++) begin
        append_run_max[g] = 0;
        first_cycle[g] = alloc_total[g];
        first_wait[g] = head_wait[g];
      end
      rec_pct = 100;
      waited  = 0;
      while (waited < WAIT_LIMIT) begin
        bit full;
        full = 1'b1;
        for (int g = 0; g < G; g++) begin
          full &= (int'(open_l[g][x%RING_SLOTS].count) >= sizes[round]);
        end
        if (full) begin
          break;
        end
        tick(1);
        waited++;
      end
      rec_pct = 0;
      tick(8);
      for (int g = 0; g < G; g++) begin
        $display("tb_listpath: group %0d holds %0d entries of crossing %0d, longest append run %0d",
                 g, open_l[g][x%RING_SLOTS].count, x, append_run_max[g]);
        $display("tb_listpath: group %0d allocated %0d entries in %0d cycles, %0d cycles held back",
                 g, alloc_total[g] - first_cycle[g], waited + 8, head_wait[g] - first_wait[g]);
        if ((head_wait[g] - first_wait[g]) * 20 > sizes[round]) begin
          report($sformatf(
                 "group %0d held a record back %0d cycles with entries free",
                 g,
                 head_wait[g] - first_wait[g]
                 ));
        end
        if (append_run_max[g] < sizes[round] / 2) begin
          report(
              $sformatf(
              "group %0d appended at most %0d records on consecutive cycles", g, append_run_max[g]
              ));
        end
      end
      drain($sformatf("appends refs %0d", refs[round]));
      phase_end();
    end
  endtask

  task automatic test_close_cycle();
    phase_begin("close_cycle");
    advance_en = 1'b1;
    cross_cycles = 6;
    close_lag = 3;
    rec_pct = 60;
    recs_per_cycle = G;
    old_pct = 40;
    trig_pct = 40;
    refs_max = 4;
    close_push_rec = 1'b1;
    for (int k = 0; k < 4; k++) begin
      tick(2000);
      $display("tb_listpath: close_cycle: cycle %0d, %0d records pushed with their close", cycle,
               cc_pushed);
    end
    drain("close_cycle");
    close_push_rec = 1'b0;
    $display("tb_listpath: close_cycle: %0d records pushed in the close cycle, %0d found",
             cc_pushed, cc_found);
    if ((cc_pushed == 0) || (cc_found != cc_pushed)) begin
      report(
          $sformatf(
          "%0d records pushed in the close cycle, %0d in their crossing's list", cc_pushed, cc_found
          ));
    end
    phase_end();
  endtask

  task automatic test_group_empty();
    int waited;
    int start_pushes[G];
    for (int round = 0; round < 2; round++) begin
      phase_begin($sformatf("group_empty round %0d", round));
      advance_en = 1'b1;
      cross_cycles = CROSSING_CYCLES;
      close_lag = 1000000;
      pref_group = 0;
      recs_per_cycle = 1;
      rec_pct = 100;
      old_pct = 10;
      waited = 0;
      while (!((free_count[0] == 0) && (fifo[0].size() == 0)) && (waited < WAIT_LIMIT)) begin
        tick(1);
        waited++;
      end
      if (waited == WAIT_LIMIT) begin
        report("group 0 never ran out of entries");
      end
      $display("tb_listpath: group_empty: group 0 out of entries at cycle %0d", cycle);
      for (int g = 0; g < G; g++) begin
        start_pushes[g] = pushes[g];
      end
      tick(1000);
      if (pushes[0] != start_pushes[0]) begin
        report("records steered into the empty group");
      end
      for (int g = 1; g < G; g++) begin
        if (pushes[g] - start_pushes[g] < 100) begin
          report($sformatf(
                 "group %0d took only %0d records while group 0 was empty",
                 g,
                 pushes[g] - start_pushes[g]
                 ));
        end
      end
      pref_group = -1;
      drain($sformatf("group_empty round %0d", round));
      phase_end();
    end
  endtask

  task automatic test_full_splice();
    int x0;
    int xs;
    int waited;
    int n;
    bit full;

    // Fill every group
    phase_begin("full_splice fill");
    x0 = cur_x;
    for (int g = 0; g < G; g++) begin
      inject_q[g].push_back(forced_record(1'b0, NO_ENTRY));
    end
    tick(20);
    cur_x++;
    advance_en = 1'b1;
    cross_cycles = CROSSING_CYCLES;
    close_lag = 1000000;
    recs_per_cycle = G;
    rec_pct = 100;
    waited = 0;
    full = 1'b0;
    while (!full && (waited < WAIT_LIMIT)) begin
      tick(1);
      waited++;
      full = 1'b1;
      for (int g = 0; g < G; g++) begin
        full &= (free_count[g] == 0) && (fifo[g].size() == 0) && (n_inflight[g] == 0);
      end
    end
    rec_pct = 0;
    if (!full) begin
      report("buffer never filled");
    end
    $display("tb_listpath: full_splice: buffer full at cycle %0d, crossings %0d to %0d open",
             cycle, oldest_x, cur_x);
    phase_end();

    // Splice a list of one entry under waiting records
    phase_begin("full_splice single entry");
    for (int g = 0; g < G; g++) begin
      if (open_l[g][x0%RING_SLOTS].count != 1) begin
        report($sformatf(
               "group %0d crossing %0d holds %0d entries, expected 1",
               g,
               x0,
               open_l[g][x0%RING_SLOTS].count
               ));
      end
      inject_q[g].push_back(forced_record(1'b1, int'(open_l[g][x0%RING_SLOTS].head)));
    end
    force_refs = 0;
    close_upto = x0;
    waited = 0;
    while (waited < 2000) begin
      bit done;
      done = 1'b1;
      for (int g = 0; g < G; g++) begin
        done &= (inject_q[g].size() == 0) && (fifo[g].size() == 0) && (expect_op[g].size() == 0);
      end
      if (done) begin
        break;
      end
      tick(1);
      waited++;
    end
    if (waited == 2000) begin
      report("records waiting on the single-entry splice were never allocated");
    end
    phase_end();

    // Splice while the free list drains
    phase_begin("full_splice sweep");
    allow_drop = 1'b1;
    xs = x0 + 1;
    for (int k = 0; k < 24; k++) begin
      close_upto = xs + k;
      for (int g = 0; g < G; g++) begin
        n = int'(open_l[g][(xs+k)%RING_SLOTS].count);
        // Hold the first record until the splice is offered
        for (int i = 0; i < n + 2; i++) begin
          inject_q[g].push_back(forced_record(i == 0, NO_ENTRY));
        end
      end
      tick(2 + (k * 5) % 17);
    end
    waited = 0;
    while (waited < WAIT_LIMIT) begin
      bit done;
      done = 1'b1;
      for (int g = 0; g < G; g++) begin
        done &= (inject_q[g].size() == 0);
      end
      if (done) begin
        break;
      end
      tick(1);
      waited++;
    end
    $display("tb_listpath: full_splice: %0d splices taken at a free count of 0 or 1",
             spl_near_empty);
    $display("tb_listpath: full_splice: records dropped %0d %0d %0d %0d", drops[0], drops[1],
             drops[2], drops[3]);
    if (spl_near_empty == 0) begin
      report("no splice arrived while the free list was empty or down to one entry");
    end
    drain("full_splice");
    allow_drop = 1'b0;
    phase_end();
  endtask

  task automatic test_rw_per_cycle();
    bit bank_fail;
    longint late_follows;
    phase_begin("rw_per_cycle");
    advance_en = 1'b1;
    cross_cycles = CROSSING_CYCLES;
    close_lag = LAT_MIN;
    force_refs = 1;
    recs_per_cycle = G;
    rec_pct = 50;
    old_pct = 0;
    bank_fail = 1'b0;
    late_follows = 0;
    for (int window = 0; window < 2; window++) begin
      // Measure fresh entries first, then entries recycled through the free list
      if (window == 1) begin
        tick(6000);
      end
      clear_figures();
      for (int k = 0; k < 2 + 4 * window; k++) begin
        tick(3000);
        $display("tb_listpath: rw_per_cycle: cycle %0d, allocations %0d %0d %0d %0d", cycle,
                 alloc_total[0], alloc_total[1], alloc_total[2], alloc_total[3]);
      end
      show_figures((window == 0) ? "rw_per_cycle fresh entries" : "rw_per_cycle free-list entries");
      for (int g = 0; g < G; g++) begin
        if ((st_rd_req[g] == 0) || (st_rd_denied[g] * 100 >= st_rd_req[g] * BANK_LOSS_PERCENT))
        begin
          bank_fail = 1'b1;
        end
        late_follows += st_late_follow[g];
      end
    end
    if (late_follows == 0) begin
      report("no prefetch read followed the response register, case not reached");
    end
    if (bank_fail) begin
      report(
          $sformatf(
          "walk lost %0d %% or more of its reads to bank conflicts in some group", BANK_LOSS_PERCENT
          ));
    end
    if (untriggered_busy != 0) begin
      $display("tb_listpath: rw_per_cycle: %0d crossings left untriggered because the row was busy",
               untriggered_busy);
    end
    drain("rw_per_cycle");
    phase_end();
  endtask

  task automatic test_random();
    phase_begin("random");
    advance_en = 1'b1;
    for (int k = 0; k < 20; k++) begin
      rec_pct = rnd(101);
      recs_per_cycle = 1 + rnd(G);
      old_pct = rnd(41);
      close_lag = 1 + rnd(40);
      cross_cycles = 4 + rnd(13);
      trig_pct = rnd(81);
      refs_max = 1 + rnd(4);
      walk_pct = 30 + rnd(71);
      hr_pct = 30 + rnd(71);
      msg_pct = 30 + rnd(71);
      tick(2000);
      $display("tb_listpath: random: cycle %0d, crossing %0d, allocations %0d %0d %0d %0d", cycle,
               cur_x, alloc_total[0], alloc_total[1], alloc_total[2], alloc_total[3]);
    end
    drain("random");
    phase_end();
  endtask

  task automatic test_flist_error();
    localparam int FG = 1;
    localparam int DEPTH_IN_LIST = 24;
    int waited;
    int e;

    // Cycle every entry of the group through the free list
    phase_begin("flist_error setup");
    advance_en = 1'b1;
    cross_cycles = CROSSING_CYCLES;
    close_lag = 4;
    recs_per_cycle = G;
    rec_pct = 100;
    waited = 0;
    while ((alloc_total[FG] < ENTRIES + 400) && (waited < WAIT_LIMIT)) begin
      tick(1);
      waited++;
    end
    drain("flist_error setup");
    if (flist[FG].size() != ENTRIES) begin
      report($sformatf("model free list holds %0d entries, expected %0d", flist[FG].size(), ENTRIES
             ));
    end
    phase_end();

    // Cut the free list and keep the traffic going
    phase_begin("flist_error cut");
    e = flist[FG][DEPTH_IN_LIST];
    inj_entry[FG] = e;
    inj_active[FG] = 1'b1;
    corrupt_link(FG, e);
    $display("tb_listpath: flist_error: two bits flipped in the link of group %0d entry %0d", FG,
             e);
    allow_drop = 1'b1;
    advance_en = 1'b1;
    close_lag = 60;
    pref_group = FG;
    recs_per_cycle = 2;
    rec_pct = 100;
    trig_pct = 20;
    refs_max = 2;
    waited = 0;
    while ((cuts == 0) && (waited < 20000)) begin
      tick(1);
      waited++;
    end
    if (cuts == 0) begin
      report("the corrupted link never cut the free list");
    end
    for (int i = 0; i < 64; i++) begin
      inject_q[FG].push_back(forced_record(1'b0, NO_ENTRY));
    end
    tick(3000);
    $display("tb_listpath: flist_error: %0d records dropped in group %0d", drops[FG], FG);
    $display("tb_listpath: flist_error: %0d error pulses, %0d uncorrectable responses",
             flist_error_seen, uncorrectable_seen);
    if (flist_error_seen == 0) begin
      report("no free-list error pulse");
    end
    if (uncorrectable_seen == 0) begin
      report("no uncorrectable link response");
    end
    if (drops[FG] == 0) begin
      report("no record dropped behind the cut");
    end
    pref_group = -1;
    drain("flist_error cut");
    if (leaked[FG] == 0) begin
      report("no entries counted as leaked");
    end
    allow_drop = 1'b0;
    phase_end();
  endtask

  task automatic test_flist_phantom();
    localparam int USED_DEPTH = 20;
    localparam int CUT_DEPTH = 24;
    int waited;
    bit cycled;
    int fg;
    int used;
    int cut;
    int next;
    int first_cuts;
    int corrected_expect[G];
    int uncorrectable_expect[G];

    // Cycle every entry of every group through the free list
    phase_begin("flist_phantom setup");
    advance_en = 1'b1;
    cross_cycles = CROSSING_CYCLES;
    close_lag = 4;
    recs_per_cycle = G;
    rec_pct = 100;
    waited = 0;
    cycled = 1'b0;
    while (!cycled && (waited < WAIT_LIMIT)) begin
      tick(1);
      waited++;
      cycled = 1'b1;
      for (int g = 0; g < G; g++) begin
        cycled &= (alloc_total[g] >= ENTRIES + 400);
      end
    end
    if (!cycled) begin
      report("some group never cycled its entries through the free list");
    end
    drain("flist_phantom setup");
    for (int g = 0; g < G; g++) begin
      corrected_expect[g] = 0;
      uncorrectable_expect[g] = 0;
      if (flist[g].size() != ENTRIES) begin
        report(
            $sformatf(
            "group %0d model free list holds %0d entries, expected %0d", g, flist[g].size(), ENTRIES
            ));
      end
    end
    phase_end();

    // Cut one free list per round
    // The word after the cut is read in the cycle before the cut is found,
    // and the bucket must not perform that read. It holds one flipped bit in
    // the first round and two in the second, and must not be counted in
    // either.
    for (int round = 0; round < 2; round++) begin
      fg = 1 + round;
      phase_begin($sformatf("flist_phantom group %0d", fg));
      used = flist[fg][USED_DEPTH];
      cut  = flist[fg][CUT_DEPTH];
      next = flist[fg][CUT_DEPTH+1];
      flip_link_bit(fg, used);
      corrected_expect[fg]++;
      corrupt_link(fg, cut);
      uncorrectable_expect[fg]++;
      inj_entry[fg]  = cut;
      inj_active[fg] = 1'b1;
      if (round == 0) begin
        flip_link_bit(fg, next);
      end else begin
        corrupt_link(fg, next);
      end
      squash_entry[fg] = next;
      $display("tb_listpath: flist_phantom: group %0d, one bit flipped at entry %0d, two at %0d",
               fg, used, cut);
      $display("tb_listpath: flist_phantom: %0d bits flipped at entry %0d behind the cut",
               (round == 0) ? 1 : 2, next);

      // Allocate one record a cycle until the list is cut
      allow_drop = 1'b1;
      advance_en = 1'b1;
      close_lag = 60;
      pref_group = fg;
      recs_per_cycle = 2;
      rec_pct = 100;
      trig_pct = 0;
      first_cuts = cuts;
      waited = 0;
      while ((cuts == first_cuts) && (waited < 20000)) begin
        tick(1);
        waited++;
      end
      if (cuts == first_cuts) begin
        report("the corrupted link never cut the free list");
      end
      tick(2000);
      pref_group = -1;
      drain($sformatf("flist_phantom group %0d", fg));
      allow_drop = 1'b0;

      // Compare the error pulses with the words that were used
      $display("tb_listpath: flist_phantom: %0d prefetch reads of entry %0d behind the cut",
               squash_seen[fg], next);
      if (squash_seen[fg] == 0) begin
        report($sformatf("no prefetch read of entry %0d behind the cut, case not reached", next));
      end
      for (int g = 0; g < G; g++) begin
        $display("tb_listpath: flist_phantom: group %0d corrected %0d, uncorrectable %0d", g,
                 corrected_count[g], uncorrectable_count[g]);
        if (corrected_count[g] != corrected_expect[g]) begin
          report($sformatf(
                 "group %0d counted %0d corrected links, %0d were used",
                 g,
                 corrected_count[g],
                 corrected_expect[g]
                 ));
        end
        if (uncorrectable_count[g] != uncorrectable_expect[g]) begin
          report($sformatf(
                 "group %0d counted %0d uncorrectable links, %0d were used",
                 g,
                 uncorrectable_count[g],
                 uncorrectable_expect[g]
                 ));
        end
      end
      phase_end();
    end
    $display("tb_listpath: cover: reads behind a free-list cut %0d",
             squash_seen[1] + squash_seen[2]);
  endtask

  task automatic test_walk_trunc();
    localparam int WG = 2;
    localparam int CUT_AT = 40;
    int x;
    int waited;
    int e;
    list_t l;
    phase_begin("walk_trunc");
    advance_en = 1'b0;
    recs_per_cycle = G;
    force_refs = 2;
    hr_pct = 0;
    x = cur_x;
    rec_pct = 100;
    tick(100);
    rec_pct = 0;
    close_upto = x;
    waited = 0;
    while ((jobs.size() < 2) && (waited < 2000)) begin
      tick(1);
      waited++;
    end
    if (jobs.size() < 2) begin
      report("triggered crossing never reached the walk side");
    end

    // Corrupt one link inside the held list
    l = held_l[jobs[0]][WG];
    e = int'(l.head);
    for (int k = 0; k < CUT_AT; k++) begin
      e = mnext[WG][e];
    end
    walk_fault[WG] = e;
    corrupt_link(WG, e);
    $display("tb_listpath: walk_trunc: two bits flipped in the link of group %0d entry %0d of %s",
             WG, e, show(l));
    hr_pct = 100;
    drain("walk_trunc");
    if (trunc_leak_total != int'(l.count) - CUT_AT - 1) begin
      report(
          $sformatf(
          "walk truncation leaked %0d, expected %0d", trunc_leak_total, int'(l.count) - CUT_AT - 1
          ));
    end
    if (uncorrectable_seen == 0) begin
      report("no uncorrectable link response");
    end
    phase_end();
  endtask

  // Main sequence
  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) begin
      test = "random";
    end
    // Reseed only on request, so that +verilator+seed picks the stimulus otherwise
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end else begin
      seed = -1;
    end
    rst_n = 1'b0;
    init_all();
    $display("tb_listpath: test %s, seed %0d, first draw %0d", test, seed, rnd(1000000));

    // Reset
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    tick(2);

    case (test)
      "appends": test_appends();
      "close_cycle": test_close_cycle();
      "group_empty": test_group_empty();
      "full_splice": test_full_splice();
      "rw_per_cycle": test_rw_per_cycle();
      "random": test_random();
      "flist_error": test_flist_error();
      "flist_phantom": test_flist_phantom();
      "walk_trunc": test_walk_trunc();
      default: begin
        report($sformatf("unknown test %s", test));
        failed++;
      end
    endcase

    if (expire_leak_total != trunc_leak_total) begin
      report($sformatf(
             "expire counted %0d leaked entries, walk truncations leaked %0d",
             expire_leak_total,
             trunc_leak_total
             ));
      failed++;
    end
    if (errors != 0 && failed == 0) begin
      failed++;
    end
    $display(
        "tb_listpath: %0d records found no group, %0d crossings left untriggered on a busy row",
        nofree, untriggered_busy);
    $display("tb_listpath: %0d errors in %0d cycles", errors, cycle);
    $display("tb_listpath: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Assertions
  a_close_ready :
  assert property (@(posedge clk) disable iff (!rst_n) close_take |-> close_ready)
  else $error("tb_listpath: close taken without ready");

  a_close_limit :
  assert property (@(posedge clk) disable iff (!rst_n) closes_inflight <= CLOSE_DEPTH)
  else $error("tb_listpath: more than CLOSE_DEPTH closes in flight");

endmodule
