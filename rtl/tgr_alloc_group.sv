// Allocator of one group

module tgr_alloc_group
  import tgr_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_stream_valid,
    input  stream_item_t               i_stream_item,
    output logic                       o_stream_ready,
    output logic         [COUNT_W-1:0] o_free_count,
    output logic                       o_op_valid,
    output bucket_op_t                 o_op,
    output logic                       o_pf_valid,
    output logic         [ENTRY_W-1:0] o_pf_entry,
    output logic                       o_pf_follow,
    input  logic                       i_pf_grant,
    input  logic         [ENTRY_W-1:0] i_lnk_next,
    input  logic                       i_lnk_double,
    output logic                       o_pf_expect,
    output logic                       o_sw_valid,
    output logic         [ENTRY_W-1:0] o_sw_entry,
    output logic         [ENTRY_W-1:0] o_sw_next,
    input  logic                       i_sw_ready,
    input  logic                       i_spl_valid,
    input  list_t                      i_spl_list,
    output logic                       o_spl_ready,
    input  logic                       i_rd_valid,
    input  logic         [ENTRY_W-1:0] i_rd_entry,
    output logic                       o_rd_grant,
    output hit_t                       o_rd_data,
    output logic                       o_drop,
    output logic         [COUNT_W-1:0] o_leak,
    output logic                       o_flist_error
);

  localparam int BANK_DATA_W = 64;
  localparam int POOL_W = $clog2(POOL_DEPTH);
  localparam int POOL_COUNT_W = $clog2(POOL_DEPTH + 1);
  localparam logic [COUNT_W-1:0] ALL_ENTRIES = COUNT_W'(GROUP_ENTRIES);
  localparam logic [POOL_COUNT_W-1:0] POOL_FULL = POOL_COUNT_W'(POOL_DEPTH);
  localparam logic [COUNT_W-1:0] ONE_ENTRY = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] TWO_ENTRIES = COUNT_W'(2);

  // Check that a hit fits the bank word
  if (HIT_W > BANK_DATA_W) begin : g_width_check
    $error("tgr_alloc_group: hit wider than the bank word");
  end

  // Fresh pointer
  logic [COUNT_W-1:0] fresh_r;
  logic [COUNT_W-1:0] fresh_nxt;

  // Prefetch pool
  logic [POOL_DEPTH-1:0] pool_valid_r;
  logic [POOL_DEPTH-1:0] pool_valid_nxt;
  logic [ENTRY_W-1:0] pool_entry_r[POOL_DEPTH];
  logic [POOL_COUNT_W-1:0] pool_count;

  // Linked free list
  logic empty_r;
  logic empty_nxt;
  logic [ENTRY_W-1:0] head_r;
  logic [ENTRY_W-1:0] head_nxt;
  logic [ENTRY_W-1:0] tail_r;
  logic [ENTRY_W-1:0] tail_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] count_less;

  // Prefetch reads in flight
  logic read_first_r;
  logic read_first_nxt;
  logic read_second_r;
  logic read_second_nxt;
  logic [POOL_COUNT_W-1:0] read_count;
  logic [COUNT_W-1:0] read_need;
  logic cut_wait_r;
  logic cut_wait_nxt;
  logic resp_good;
  logic resp_bad;
  logic cut;
  logic take_single;
  logic drained;
  logic pool_add;
  logic [POOL_W-1:0] add_slot;
  logic read_room;
  logic pf_valid_r;
  logic pf_valid_nxt;
  logic pool_dec;
  logic [POOL_COUNT_W:0] room_base;
  logic [2:0] list_sat;
  logic [2:0] take_sat;
  logic [2:0] load_sat;
  logic [3:0] stay_sat;
  logic [2:0] next_sat;
  logic [1:0] next_reads;
  logic room_same;
  logic room_less;
  logic room_more;
  logic count_now;
  logic count_more;

  // Splice
  logic sw_pending_r;
  logic splice_load;
  logic splice_take;
  logic [COUNT_W-1:0] splice_count;
  logic [COUNT_W-1:0] load_count;
  logic [COUNT_W-1:0] take_count;
  logic [COUNT_W-1:0] stay_count;
  logic [COUNT_W-1:0] pop_count;

  // Allocation
  logic is_record;
  logic fresh_avail;
  logic pool_any;
  logic [BANK_W-1:0] rd_bank;
  logic fresh_clear;
  logic [POOL_DEPTH-1:0] pool_clear;
  logic clear_found;
  logic [POOL_W-1:0] clear_slot;
  logic [POOL_W-1:0] any_slot;
  logic use_pool;
  logic [POOL_W-1:0] use_slot;
  logic alloc;
  logic drop;
  logic [ENTRY_W-1:0] alloc_entry;
  logic [BANK_W-1:0] wr_bank;
  logic [BANK_ROW_W-1:0] wr_row;
  logic [BANK_ROW_W-1:0] rd_row;
  logic rd_grant;

  // Registered outputs
  logic op_valid_r;
  bucket_op_t op_r;
  logic [COUNT_W-1:0] free_count_r;
  logic [COUNT_W-1:0] free_count_nxt;
  logic [COUNT_W-1:0] free_count_base;
  logic [COUNT_W-1:0] free_count_keep;
  logic [COUNT_W-1:0] free_count_cut;
  logic keep_accept;

  // Bank request registers
  logic write_valid_r;
  logic [ENTRY_W-1:0] write_entry_r;
  hit_t write_data_r;
  logic read_valid_r;
  logic [ENTRY_W-1:0] read_entry_r;
  logic [BANK_W-1:0] rd_bank_r;
  logic read_done_r;
  hit_t rd_data_r;

  // Bank ports
  logic [NUM_BANKS-1:0] bank_write;
  logic [NUM_BANKS-1:0] bank_read;
  logic [NUM_BANKS-1:0] bank_en;
  logic [NUM_BANKS-1:0] bank_we;
  logic [BANK_ROW_W-1:0] bank_addr[NUM_BANKS];
  logic [BANK_DATA_W-1:0] bank_wdata;
  logic [BANK_DATA_W-1:0] bank_rdata[NUM_BANKS];

  // Count pool entries
  always_comb begin
    pool_count = '0;
    for (int i = 0; i < POOL_DEPTH; i++) begin
      pool_count = pool_count + POOL_COUNT_W'(pool_valid_r[i]);
    end
  end

  // Decide the list pop
  // A good response is taken as it arrives because it never empties the list.
  // A cut waits while a splice write is pending, so the list cannot empty
  // under a raised o_sw_valid.
  assign resp_good = read_second_r && !i_lnk_double;
  assign resp_bad = read_second_r && i_lnk_double;
  assign cut = (resp_bad || cut_wait_r) && !sw_pending_r;
  assign cut_wait_nxt = (resp_bad || cut_wait_r) && sw_pending_r;
  assign take_single = !empty_r && (count_r == ONE_ENTRY) && (pool_count != POOL_FULL) &&
      !sw_pending_r;
  assign drained = empty_r || take_single || cut;
  assign pool_add = take_single || resp_good || cut;

  // Pick free pool slot
  always_comb begin
    add_slot = '0;
    for (int i = POOL_DEPTH - 1; i >= 0; i--) begin
      if (!pool_valid_r[i]) begin
        add_slot = POOL_W'(i);
      end
    end
  end

  // Issue prefetch read
  // Every read after the first follows the latest response, which the bucket
  // takes from its decoder or its response register, so no pointer on
  // i_lnk_next reaches o_pf_entry. A read of list position read_count needs
  // two more entries than that, so it never reads the tail, which a splice
  // may write in the same cycle.
  assign read_count = POOL_COUNT_W'(read_first_r) + POOL_COUNT_W'(read_second_r);
  assign read_room = (pool_count + read_count) < POOL_FULL;
  assign read_need = TWO_ENTRIES + COUNT_W'(read_count);
  assign o_pf_valid = pf_valid_r;
  assign o_pf_entry = head_r;
  assign o_pf_follow = read_first_r || read_second_r;
  assign o_pf_expect = read_second_r;

  // Squash reads behind a bad pointer
  assign read_first_nxt = pf_valid_r && i_pf_grant && !resp_bad;
  assign read_second_nxt = read_first_r && !resp_bad;

  // Decide next prefetch request
  // The request leaves from a flop, so it is decided a cycle ahead from the
  // next list length, reads in flight, pool room and cut wait. The list
  // lengths are clipped at four and five, which is all the compare needs.
  // The pool take (walk bank check) and the grant arrive late, so every
  // outcome of the two is decided first and they only select one.
  assign pool_dec = alloc && use_pool;
  assign room_base = (POOL_COUNT_W + 1)'(pool_count) + (POOL_COUNT_W + 1)'(pool_add) +
      (POOL_COUNT_W + 1)'(read_second_nxt);
  assign list_sat = (count_r > COUNT_W'(5)) ? 3'd5 : count_r[2:0];
  assign take_sat = (take_count > COUNT_W'(5)) ? 3'd5 : take_count[2:0];
  assign load_sat = (load_count > COUNT_W'(4)) ? 3'd4 : load_count[2:0];
  assign stay_sat = {1'b0, list_sat} + {1'b0, take_sat};

  always_comb begin
    if (drained) begin
      next_sat = load_sat;
    end else if (resp_good) begin
      next_sat = (stay_sat > 4'd5) ? 3'd4 : 3'(stay_sat - 4'd1);
    end else begin
      next_sat = (stay_sat > 4'd4) ? 3'd4 : stay_sat[2:0];
    end
  end

  assign next_reads = {1'b0, read_second_nxt};
  assign count_now  = next_sat >= 3'd2 + 3'(next_reads);
  assign count_more = next_sat >= 3'd3 + 3'(next_reads);
  assign room_same  = room_base < (POOL_COUNT_W + 1)'(POOL_DEPTH);
  assign room_less  = room_base < (POOL_COUNT_W + 1)'(POOL_DEPTH + 1);
  assign room_more  = room_base < (POOL_COUNT_W + 1)'(POOL_DEPTH - 1);

  always_comb begin
    if (cut_wait_nxt) begin
      pf_valid_nxt = 1'b0;
    end else if (read_first_nxt) begin
      pf_valid_nxt = count_more && (pool_dec ? room_same : room_more);
    end else begin
      pf_valid_nxt = count_now && (pool_dec ? room_less : room_same);
    end
  end

  // Handle splice request
  assign o_spl_ready = drained || i_sw_ready;
  assign o_sw_valid = i_spl_valid && !drained;
  assign o_sw_entry = tail_r;
  assign o_sw_next = i_spl_list.head;
  assign splice_load = i_spl_valid && drained;
  assign splice_take = i_spl_valid && !drained && i_sw_ready;
  assign splice_count = (splice_load || splice_take) ? i_spl_list.count : '0;

  // Update free list
  // The link check of the response arrives late, so the list lengths after a
  // pop, after no pop and after a cut are summed ahead and the check only
  // selects one of them. The pop is taken from the kept length rather than
  // from count_less, because synthesis merges two adders with a common
  // operand and puts the select back in front of the carry chain.
  assign count_less = count_r - ONE_ENTRY;
  assign load_count = i_spl_valid ? i_spl_list.count : '0;
  assign take_count = (i_spl_valid && i_sw_ready) ? i_spl_list.count : '0;
  assign stay_count = count_r + take_count;
  assign pop_count = stay_count - ONE_ENTRY;

  always_comb begin
    if (drained) begin
      count_nxt = load_count;
    end else if (resp_good) begin
      count_nxt = pop_count;
    end else begin
      count_nxt = stay_count;
    end

    head_nxt = head_r;
    tail_nxt = tail_r;
    if (splice_load) begin
      head_nxt = i_spl_list.head;
    end else if (resp_good) begin
      head_nxt = i_lnk_next;
    end
    if (splice_load || splice_take) begin
      tail_nxt = i_spl_list.tail;
    end

    empty_nxt = drained && !i_spl_valid;
  end

  // Select entry for a record
  assign is_record = i_stream_valid && !i_stream_item.is_close;
  assign fresh_avail = (fresh_r != ALL_ENTRIES);
  assign pool_any = |pool_valid_r;
  assign rd_bank = i_rd_entry[BANK_W-1:0];
  assign fresh_clear = !i_rd_valid || (fresh_r[BANK_W-1:0] != rd_bank);

  always_comb begin
    for (int i = 0; i < POOL_DEPTH; i++) begin
      pool_clear[i] = pool_valid_r[i] && (!i_rd_valid || (pool_entry_r[i][BANK_W-1:0] != rd_bank));
    end
  end

  always_comb begin
    clear_slot = '0;
    any_slot   = '0;
    for (int i = POOL_DEPTH - 1; i >= 0; i--) begin
      if (pool_clear[i]) begin
        clear_slot = POOL_W'(i);
      end
      if (pool_valid_r[i]) begin
        any_slot = POOL_W'(i);
      end
    end
  end

  // Pick write entry
  // A fresh entry on the walk's read bank yields to a pool entry on another
  // bank, so the read is refused only when no such entry exists.
  assign clear_found = |pool_clear;
  assign use_pool = !(fresh_avail && fresh_clear) && (clear_found || !fresh_avail);
  assign use_slot = clear_found ? clear_slot : any_slot;
  assign alloc_entry = use_pool ? pool_entry_r[use_slot] : fresh_r[ENTRY_W-1:0];
  assign alloc = is_record && (fresh_avail || pool_any);
  assign drop = is_record && !fresh_avail && !pool_any && empty_r && !i_spl_valid;
  assign o_stream_ready = i_stream_item.is_close || fresh_avail || pool_any ||
      (empty_r && !i_spl_valid);
  assign o_drop = drop;

  // Update fresh pointer and pool
  assign fresh_nxt = (alloc && !use_pool) ? fresh_r + ONE_ENTRY : fresh_r;

  always_comb begin
    pool_valid_nxt = pool_valid_r;
    if (alloc && use_pool) begin
      pool_valid_nxt[use_slot] = 1'b0;
    end
    if (pool_add) begin
      pool_valid_nxt[add_slot] = 1'b1;
    end
  end

  // Grant walk read on a free bank
  // The grant is taken from the bank flags rather than from the chosen entry,
  // which keeps the pool mux out of the path back to the walk.
  assign wr_bank = alloc_entry[BANK_W-1:0];
  assign rd_grant = i_rd_valid && !(alloc && !clear_found && !(fresh_avail && fresh_clear));
  assign o_rd_grant = rd_grant;

  // Account free entries
  // Both outcomes of the cut are summed ahead for the same reason. A cut
  // drains the list, so it takes any splice as the new list.
  assign free_count_base = alloc ? free_count_r - ONE_ENTRY : free_count_r;
  assign keep_accept = i_spl_valid && (empty_r || take_single || i_sw_ready);
  assign free_count_keep = free_count_base + (keep_accept ? i_spl_list.count : '0);
  assign free_count_cut = free_count_base - count_less + load_count;
  assign free_count_nxt = cut ? free_count_cut : free_count_keep;

  assign o_leak = cut ? count_less : '0;
  assign o_flist_error = cut;

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r       <= '0;
      pool_valid_r  <= '0;
      empty_r       <= 1'b1;
      count_r       <= '0;
      read_first_r  <= 1'b0;
      read_second_r <= 1'b0;
      cut_wait_r    <= 1'b0;
      pf_valid_r    <= 1'b0;
      sw_pending_r  <= 1'b0;
      op_valid_r    <= 1'b0;
      free_count_r  <= ALL_ENTRIES;
    end else begin
      fresh_r       <= fresh_nxt;
      pool_valid_r  <= pool_valid_nxt;
      empty_r       <= empty_nxt;
      count_r       <= count_nxt;
      read_first_r  <= read_first_nxt;
      read_second_r <= read_second_nxt;
      cut_wait_r    <= cut_wait_nxt;
      pf_valid_r    <= pf_valid_nxt;
      sw_pending_r  <= o_sw_valid && !i_sw_ready;
      op_valid_r    <= i_stream_valid && (i_stream_item.is_close || alloc);
      free_count_r  <= free_count_nxt;
    end
  end

  // Datapath registers
  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    tail_r <= tail_nxt;
    if (pool_add) begin
      pool_entry_r[add_slot] <= head_r;
    end
    op_r.is_decide <= i_stream_item.is_close;
    op_r.seq       <= i_stream_item.seq;
    op_r.entry     <= i_stream_item.is_close ? '0 : alloc_entry;
  end

  assign o_op_valid = op_valid_r;
  assign o_op = op_r;
  assign o_free_count = free_count_r;

  // Register bank requests
  // Every macro pin is driven from these flops rather than from the ports,
  // which keeps the conflict check and the port timing off the macro pins.
  // The read data is registered too, so a read returns its hit three
  // cycles after its grant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      read_valid_r  <= 1'b0;
      read_done_r   <= 1'b0;
      rd_bank_r     <= '0;
    end else begin
      write_valid_r <= alloc;
      read_valid_r  <= rd_grant;
      read_done_r   <= read_valid_r;
      if (read_valid_r) begin
        rd_bank_r <= read_entry_r[BANK_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      write_entry_r <= alloc_entry;
      write_data_r  <= i_stream_item.hit;
    end
    if (rd_grant) begin
      read_entry_r <= i_rd_entry;
    end
  end

  // Hit buffer banks
  assign wr_row = write_entry_r[ENTRY_W-1:BANK_W];
  assign rd_row = read_entry_r[ENTRY_W-1:BANK_W];
  assign bank_wdata = BANK_DATA_W'(write_data_r);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_write[b] = write_valid_r && (write_entry_r[BANK_W-1:0] == BANK_W'(b));
    assign bank_read[b] = read_valid_r && (read_entry_r[BANK_W-1:0] == BANK_W'(b));
    assign bank_en[b] = bank_write[b] || bank_read[b];
    assign bank_we[b] = bank_write[b];
    assign bank_addr[b] = bank_write[b] ? wr_row : rd_row;

    tgr_ram_1rw #(
        .DEPTH(BANK_ROWS),
        .WIDTH(BANK_DATA_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(bank_wdata),
        .o_rdata(bank_rdata[b])
    );
  end

  // Register read data
  // The hit leaves the unit from a flop because the macro output, after
  // the clock insertion delay and the bank select, leaves too little of the
  // cycle for the output budget.
  always_ff @(posedge i_clk) begin
    if (read_done_r) begin
      rd_data_r <= hit_t'(bank_rdata[rd_bank_r][HIT_W-1:0]);
    end
  end

  assign o_rd_data = rd_data_r;

  // Assertions
`ifndef SYNTHESIS
  int unsigned out_count;
  int unsigned leaked_total;
  int unsigned fresh_left;
  logic issue_follow_r;
  logic [ENTRY_W-1:0] issue_entry_r;
  logic [ENTRY_W-1:0] issue_tail_r;
  logic issue_sw_valid_r;
  logic [ENTRY_W-1:0] issue_sw_entry_r;
  logic [ENTRY_W-1:0] second_entry_r;
  logic first_performed;
  logic [ENTRY_W-1:0] first_entry;

  // Keep the list state of each issue
  always_ff @(posedge i_clk) begin
    issue_follow_r   <= read_first_r;
    issue_entry_r    <= (read_second_r && !read_first_r) ? i_lnk_next : o_pf_entry;
    issue_tail_r     <= tail_r;
    issue_sw_valid_r <= o_sw_valid;
    issue_sw_entry_r <= o_sw_entry;
    second_entry_r   <= first_entry;
  end

  // Name the entry of the read granted last cycle
  // A read that followed the decoder learns its entry only when the pointer
  // it followed arrives on i_lnk_next, and it was performed only if that
  // pointer is good. A read that followed the response register took the
  // pointer on i_lnk_next in its own cycle.
  assign first_performed = read_first_r && (!issue_follow_r || resp_good);
  assign first_entry = issue_follow_r ? i_lnk_next : issue_entry_r;

  // Count entries handed out and lost
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_count    <= 0;
      leaked_total <= 0;
    end else begin
      out_count    <= out_count + 32'(alloc) - 32'(splice_count);
      leaked_total <= leaked_total + 32'(o_leak);
    end
  end

  assign fresh_left = GROUP_ENTRIES - int'(fresh_r);

  a_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fresh_left + int'(pool_count) + int'(count_r) + out_count + leaked_total == GROUP_ENTRIES)
  else $error("tgr_alloc_group: entries not conserved");

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(free_count_r) == fresh_left + int'(pool_count) + int'(count_r))
  else $error("tgr_alloc_group: free count disagrees with the pool");

  for (genvar i = 0; i < POOL_DEPTH; i++) begin : g_pool_check
    for (genvar j = i + 1; j < POOL_DEPTH; j++) begin : g_pair
      a_pool_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(pool_valid_r[i] && pool_valid_r[j] && (pool_entry_r[i] == pool_entry_r[j])))
      else $error("tgr_alloc_group: entry twice in the pool");
    end
  end

  a_pool_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pool_add && (pool_count == POOL_FULL)))
  else $error("tgr_alloc_group: pool overflow");

  a_pool_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(pool_count) + int'(read_count) + int'(cut_wait_r) <= POOL_DEPTH)
  else $error("tgr_alloc_group: pool reservation exceeded");

  a_empty_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty_r == (count_r == '0))
  else $error("tgr_alloc_group: empty flag disagrees with count");

  a_single_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r == ONE_ENTRY) |-> (head_r == tail_r))
  else $error("tgr_alloc_group: one-entry list with head and tail apart");

  a_read_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (read_count != '0) |-> (count_r > COUNT_W'(read_count)))
  else $error("tgr_alloc_group: more reads in flight than list entries");

  a_follow_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_first_r && issue_follow_r |-> read_second_r)
  else $error("tgr_alloc_group: followed read not in flight");

  // Check reads the bucket performed
  a_read_not_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_performed |-> (first_entry != issue_tail_r))
  else $error("tgr_alloc_group: link read of the free-list tail");

  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(first_performed && issue_sw_valid_r && (first_entry == issue_sw_entry_r)))
  else $error("tgr_alloc_group: link read and splice write of one entry");

  a_read_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_second_r |-> (head_r == second_entry_r))
  else $error("tgr_alloc_group: prefetch response not for the list head");

  a_squash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_bad |=> !read_first_r && !read_second_r)
  else $error("tgr_alloc_group: read behind an uncorrectable pointer kept");

  a_cut_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((read_first_r || read_second_r) && cut_wait_r))
  else $error("tgr_alloc_group: prefetch read while a cut waits");

  a_cut_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_wait_r |-> (count_r >= TWO_ENTRIES))
  else $error("tgr_alloc_group: waiting cut without a list");

  a_idle_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      empty_r |-> !read_first_r && !read_second_r && !cut_wait_r)
  else $error("tgr_alloc_group: prefetch read of an empty list");

  a_sw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sw_valid && !i_sw_ready |=> o_sw_valid && $stable(
      o_sw_entry
  ) && $stable(
      o_sw_next
  ))
  else $error("tgr_alloc_group: splice write changed before it was taken");

  a_splice_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spl_valid |-> (i_spl_list.count != '0))
  else $error("tgr_alloc_group: splice of an empty list");

  a_splice_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_spl_valid && !o_spl_ready |=> i_spl_valid && $stable(
      i_spl_list
  ))
  else $error("tgr_alloc_group: splice request changed before it was taken");

  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stream_valid && !o_stream_ready |=> i_stream_valid && $stable(
      i_stream_item
  ))
  else $error("tgr_alloc_group: stream head changed before it was taken");

  a_drop_only_dry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drop |-> !fresh_avail && !pool_any && empty_r && !read_first_r && !read_second_r &&
      !cut_wait_r)
  else $error("tgr_alloc_group: record dropped with entries available");

  a_bank_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_write & bank_read) == '0)
  else $error("tgr_alloc_group: write and read on one bank");

  a_stage_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid_r && read_valid_r |-> (write_entry_r[BANK_W-1:0] != read_entry_r[BANK_W-1:0]))
  else $error("tgr_alloc_group: registered read meets a write on its bank");

  a_stage_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |=> write_valid_r && (write_entry_r == $past(
      alloc_entry
  )) && (write_data_r == $past(
      i_stream_item.hit
  )))
  else $error("tgr_alloc_group: allocation not written in the next cycle");

  a_stage_write_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_valid_r |-> $past(alloc))
  else $error("tgr_alloc_group: bank write without an allocation");

  a_stage_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_grant |=> read_valid_r && (read_entry_r == $past(
      i_rd_entry
  )))
  else $error("tgr_alloc_group: granted read not issued in the next cycle");

  a_read_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r |=> read_done_r)
  else $error("tgr_alloc_group: read data not registered after its bank read");

  a_stage_read_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r |-> $past(rd_grant))
  else $error("tgr_alloc_group: bank read without a grant");

  // Keep the hit written to every entry since the reset
  hit_t shadow_hit[GROUP_ENTRIES];
  logic [GROUP_ENTRIES-1:0] shadow_written;
  logic read_known_r;
  hit_t read_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_written <= '0;
      read_known_r   <= 1'b0;
    end else begin
      if (write_valid_r) begin
        shadow_written[write_entry_r] <= 1'b1;
      end
      read_known_r <= read_valid_r && shadow_written[read_entry_r];
    end
    if (write_valid_r) begin
      shadow_hit[write_entry_r] <= write_data_r;
    end
    read_hit_r <= shadow_hit[read_entry_r];
  end

  a_word_high_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid_r |-> bank_wdata[BANK_DATA_W-1:HIT_W] == '0)
  else $error("tgr_alloc_group: bank word bits above the hit not zero");

  a_read_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_known_r |-> bank_rdata[rd_bank_r] == BANK_DATA_W'(read_hit_r))
  else $error("tgr_alloc_group: bank word read differs from the hit written");

  a_read_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_known_r |=> o_rd_data == $past(
      read_hit_r
  ))
  else $error("tgr_alloc_group: read data differs from the hit written");

  a_refuse_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && !rd_grant |-> alloc && (wr_bank == rd_bank))
  else $error("tgr_alloc_group: read refused without a bank conflict");

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_grant |-> i_rd_valid)
  else $error("tgr_alloc_group: read granted without a request");

  a_pf_valid_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pf_valid_r == (read_room && !cut_wait_r && (count_r >= read_need)))
  else $error("tgr_alloc_group: registered prefetch request disagrees with the list state");

  c_cut_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cut_wait_r);

  c_squash :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_pf_valid && i_pf_grant && resp_bad);

  c_read_each_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      read_first_r && resp_good && o_pf_valid && i_pf_grant);
`endif

endmodule
