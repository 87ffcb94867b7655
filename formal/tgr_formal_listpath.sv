// List-path formal harness

module tgr_formal_listpath
  import tgr_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic [NUM_GROUPS-1:0]              i_rec_valid,
    input logic [NUM_GROUPS-1:0]              i_rec_close,
    input logic [NUM_GROUPS-1:0][  SEQ_W-1:0] i_rec_seq,
    input logic                               i_close_valid,
    input logic [    REFS_W-1:0]              i_close_refs,
    input logic [    HELD_W-1:0]              i_close_row,
    input logic                               i_wmsg_valid,
    input logic [    HELD_W-1:0]              i_wmsg_row,
    input logic [   GROUP_W-1:0]              i_wmsg_group,
    input logic                               i_hr_valid,
    input logic [    HELD_W-1:0]              i_hr_row,
    input logic [NUM_GROUPS-1:0]              i_wk_valid,
    input logic [NUM_GROUPS-1:0][ENTRY_W-1:0] i_wk_entry,
    input logic [NUM_GROUPS-1:0]              i_rd_valid,
    input logic [NUM_GROUPS-1:0][ENTRY_W-1:0] i_rd_entry,
    input logic [   GROUP_W-1:0]              i_watch_group,
    input logic [   ENTRY_W-1:0]              i_watch_entry
);

  localparam int SUM_W = 10;
  localparam int CLOSE_COUNT_W = $clog2(CLOSE_DEPTH + 1);
  localparam int DONE_DEPTH = CLOSE_DEPTH + 1;
  localparam int DONE_W = REFS_W + HELD_W;
  localparam logic [SUM_W-1:0] ALL_ENTRIES = SUM_W'(GROUP_ENTRIES);

  // The expire's splice queue depth and message states are local to that
  // unit, so they are repeated here and must follow it. Both queue depths
  // must be powers of two for the slot offsets below.
  localparam int SPLICE_SLOTS = 4;
  localparam int SPLICE_PTR_W = $clog2(SPLICE_SLOTS);
  localparam int SPLICE_COUNT_W = $clog2(SPLICE_SLOTS + 1);
  localparam int DEC_PTR_W = $clog2(CLOSE_DEPTH);
  localparam int DEC_COUNT_W = $clog2(CLOSE_DEPTH + 1);
  localparam logic [2:0] MSG_FETCH = 3'd3;
  localparam logic [2:0] MSG_SPLICE = 3'd4;

  typedef enum logic [1:0] {
    WATCH_FREE    = 2'd0,
    WATCH_FLIGHT  = 2'd1,
    WATCH_OPEN    = 2'd2,
    WATCH_DECIDED = 2'd3
  } watch_state_e;

  // Group streams
  logic                                                           stream_valid       [NUM_GROUPS];
  stream_item_t                                                   stream_item        [NUM_GROUPS];
  logic                                                           stream_ready       [NUM_GROUPS];
  logic         [NUM_GROUPS-1:0]                                  hold_r;
  stream_item_t                                                   hold_item_r        [NUM_GROUPS];
  logic         [NUM_GROUPS-1:0]                                  mark_take;
  logic         [NUM_GROUPS-1:0][ CLOSE_COUNT_W-1:0]              marks_pending_r;
  logic         [NUM_GROUPS-1:0][         SEQ_W-1:0]              mark_seq_r;
  logic         [   COUNT_W-1:0]                                  free_count         [NUM_GROUPS];

  // Alloc to bucket
  logic                                                           a_op_valid         [NUM_GROUPS];
  bucket_op_t                                                     a_op               [NUM_GROUPS];
  logic         [NUM_GROUPS-1:0]                                  op_valid;
  bucket_op_t   [NUM_GROUPS-1:0]                                  op;

  // Link reads and writes
  logic                                                           a_pf_valid         [NUM_GROUPS];
  logic         [   ENTRY_W-1:0]                                  a_pf_entry         [NUM_GROUPS];
  logic                                                           a_pf_grant         [NUM_GROUPS];
  logic         [   ENTRY_W-1:0]                                  a_lnk_next         [NUM_GROUPS];
  logic                                                           a_lnk_double       [NUM_GROUPS];
  logic                                                           a_pf_expect        [NUM_GROUPS];
  logic                                                           a_sw_valid         [NUM_GROUPS];
  logic         [   ENTRY_W-1:0]                                  a_sw_entry         [NUM_GROUPS];
  logic         [   ENTRY_W-1:0]                                  a_sw_next          [NUM_GROUPS];
  logic                                                           a_sw_ready         [NUM_GROUPS];
  logic         [NUM_GROUPS-1:0]                                  pf_valid;
  logic         [NUM_GROUPS-1:0][       ENTRY_W-1:0]              pf_entry;
  logic         [NUM_GROUPS-1:0]                                  pf_grant;
  logic         [NUM_GROUPS-1:0]                                  wk_grant;
  logic         [NUM_GROUPS-1:0][       ENTRY_W-1:0]              lnk_next;
  logic         [NUM_GROUPS-1:0]                                  lnk_single;
  logic         [NUM_GROUPS-1:0]                                  lnk_double;
  logic         [NUM_GROUPS-1:0]                                  pf_expect;
  logic         [NUM_GROUPS-1:0]                                  sw_valid;
  logic         [NUM_GROUPS-1:0][       ENTRY_W-1:0]              sw_entry;
  logic         [NUM_GROUPS-1:0][       ENTRY_W-1:0]              sw_next;
  logic         [NUM_GROUPS-1:0]                                  sw_ready;
  logic         [NUM_GROUPS-1:0]                                  corrected;
  logic         [NUM_GROUPS-1:0]                                  uncorrectable;

  // Walk data reads
  logic                                                           a_rd_valid         [NUM_GROUPS];
  logic         [   ENTRY_W-1:0]                                  a_rd_entry         [NUM_GROUPS];
  logic                                                           a_rd_grant         [NUM_GROUPS];
  rec_t                                                           rd_data            [NUM_GROUPS];
  logic                                                           drop               [NUM_GROUPS];
  logic         [   COUNT_W-1:0]                                  alloc_leak         [NUM_GROUPS];
  logic                                                           flist_error;

  // Decide results and splices
  logic         [NUM_GROUPS-1:0]                                  dec_valid;
  decide_t      [NUM_GROUPS-1:0]                                  dec;
  logic         [NUM_GROUPS-1:0]                                  spl_valid;
  list_t        [NUM_GROUPS-1:0]                                  spl_list;
  logic         [NUM_GROUPS-1:0]                                  spl_ready;
  logic                                                           a_spl_valid        [NUM_GROUPS];
  list_t                                                          a_spl_list         [NUM_GROUPS];
  logic                                                           a_spl_ready        [NUM_GROUPS];
  logic         [NUM_GROUPS-1:0]                                  spl_take;

  // Close channel and held rows
  logic         [     SEQ_W-1:0]                                  close_seq_r;
  logic                                                           close_triggered;
  logic         [    REFS_W-1:0]                                  close_refs;
  logic                                                           close_ready;
  logic                                                           close_take;
  logic         [ HELD_ROWS-1:0]                                  row_busy_r;
  logic                                                           done_valid;
  logic         [     SEQ_W-1:0]                                  done_seq;
  logic                                                           done_queued;
  logic         [    DONE_W-1:0]                                  done_head;
  logic         [    REFS_W-1:0]                                  done_refs;
  logic         [    HELD_W-1:0]                                  done_row;
  logic                                                           row_free_valid;
  logic         [    HELD_W-1:0]                                  row_free;
  logic                                                           hr_grant;
  held_t        [NUM_GROUPS-1:0]                                  hr_data;
  logic         [ HELD_ROWS-1:0][        REFS_W-1:0]              walk_refs_r;
  logic                                                           wmsg_valid;
  walk_msg_t                                                      wmsg;
  logic                                                           wmsg_ready;
  logic                                                           wmsg_take;
  logic         [   COUNT_W+1:0]                                  expire_leak;

  // Accounting
  logic         [NUM_GROUPS-1:0]                                  append_now;
  logic         [NUM_GROUPS-1:0][         SUM_W-1:0]              spl_count;
  logic         [NUM_GROUPS-1:0][       COUNT_W-1:0]              view_fresh;
  logic         [NUM_GROUPS-1:0][       COUNT_W-1:0]              view_list;
  logic         [NUM_GROUPS-1:0][         SUM_W-1:0]              view_pool;
  logic         [NUM_GROUPS-1:0]                                  view_s1_append;
  logic         [NUM_GROUPS-1:0][    RING_SLOTS-1:0]              view_live;
  logic         [NUM_GROUPS-1:0][    RING_SLOTS-1:0][COUNT_W-1:0] view_dir;
  logic         [NUM_GROUPS-1:0][     DEC_PTR_W-1:0]              view_dec_read;
  logic         [NUM_GROUPS-1:0][   DEC_COUNT_W-1:0]              view_dec_level;
  logic         [NUM_GROUPS-1:0][   CLOSE_DEPTH-1:0][COUNT_W-1:0] view_dec;
  logic         [NUM_GROUPS-1:0][     HELD_ROWS-1:0][COUNT_W-1:0] view_held;
  logic         [NUM_GROUPS-1:0][  SPLICE_PTR_W-1:0]              view_spl_read;
  logic         [NUM_GROUPS-1:0][SPLICE_COUNT_W-1:0]              view_spl_level;
  logic         [NUM_GROUPS-1:0][  SPLICE_SLOTS-1:0][COUNT_W-1:0] view_spl;
  logic         [NUM_GROUPS-1:0]                                  conserved;
  logic         [NUM_GROUPS-1:0]                                  count_agrees;

  // Watched entry
  logic         [   GROUP_W-1:0]                                  watch_group_r;
  logic         [   ENTRY_W-1:0]                                  watch_entry_r;
  watch_state_e                                                   watch_state_r;
  watch_state_e                                                   watch_state_nxt;
  logic         [     SEQ_W-1:0]                                  watch_seq_r;
  logic         [   ENTRY_W-1:0]                                  watch_head_r;
  logic                                                           watch_append;
  logic                                                           watch_decide;
  logic                                                           watch_return;
  logic         [           1:0]                                  watch_uses_r;
  logic                                                           single_alloc;
  logic                                                           decide_holds_watch;

  // Offer stream items
  // An offer that was not taken is held, and a marker is offered only for a
  // close that the expire has already taken, in close order.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_stream
    stream_item_t offer;

    always_comb begin
      offer.is_close = i_rec_close[g] && (marks_pending_r[g] != '0);
      offer.seq      = offer.is_close ? mark_seq_r[g] : i_rec_seq[g];
      offer.rec      = '0;
    end

    assign stream_valid[g] = hold_r[g] || i_rec_valid[g];
    assign stream_item[g]  = hold_r[g] ? hold_item_r[g] : offer;
    assign mark_take[g]    = stream_valid[g] && stream_ready[g] && stream_item[g].is_close;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_r[g]          <= 1'b0;
        marks_pending_r[g] <= '0;
        mark_seq_r[g]      <= '0;
      end else begin
        hold_r[g] <= stream_valid[g] && !stream_ready[g];
        marks_pending_r[g] <= marks_pending_r[g] + CLOSE_COUNT_W'(close_take) -
            CLOSE_COUNT_W'(mark_take[g]);
        if (mark_take[g]) begin
          mark_seq_r[g] <= mark_seq_r[g] + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      hold_item_r[g] <= stream_item[g];
    end
  end

  // Offer closes
  // A triggered close needs a free held row, as the trigger unit assigns
  // only rows that the expire has released.
  assign close_triggered = (i_close_refs != '0) && (i_close_refs <= REFS_W'(WIN_MAX)) &&
      !row_busy_r[i_close_row];
  assign close_refs = close_triggered ? i_close_refs : '0;
  assign close_take = i_close_valid && close_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_seq_r <= '0;
    end else if (close_take) begin
      close_seq_r <= close_seq_r + 1'b1;
    end
  end

  // Track held rows in use
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_busy_r <= '0;
    end else begin
      if (row_free_valid) begin
        row_busy_r[row_free] <= 1'b0;
      end
      if (close_take && close_triggered) begin
        row_busy_r[i_close_row] <= 1'b1;
      end
    end
  end

  // Queue closes until processed
  tgr_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (close_take),
      .i_push_data({close_refs, i_close_row}),
      .o_full     (),
      .o_pop_valid(done_queued),
      .o_pop_data (done_head),
      .i_pop      (done_valid),
      .o_count    ()
  );

  assign done_refs     = done_head[DONE_W-1:HELD_W];
  assign done_row      = done_head[HELD_W-1:0];

  // Offer walk completions
  // A row can be walked once its close is processed, and each reference
  // sends one completion. Truncations are not offered.
  assign wmsg_valid    = i_wmsg_valid && (walk_refs_r[i_wmsg_row] != '0);
  assign wmsg.is_trunc = 1'b0;
  assign wmsg.row      = i_wmsg_row;
  assign wmsg.group    = i_wmsg_group;
  assign wmsg.tail     = '0;
  assign wmsg.count    = '0;
  assign wmsg.leaked   = '0;
  assign wmsg_take     = wmsg_valid && wmsg_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_refs_r <= '0;
    end else begin
      if (wmsg_take) begin
        walk_refs_r[i_wmsg_row] <= walk_refs_r[i_wmsg_row] - 1'b1;
      end
      if (done_valid && (done_refs != '0)) begin
        walk_refs_r[done_row] <= done_refs;
      end
    end
  end

  // Connect per-group views
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_view
    assign op_valid[g]     = a_op_valid[g];
    assign op[g]           = a_op[g];
    assign pf_valid[g]     = a_pf_valid[g];
    assign pf_entry[g]     = a_pf_entry[g];
    assign a_pf_grant[g]   = pf_grant[g];
    assign a_lnk_next[g]   = lnk_next[g];
    assign a_lnk_double[g] = lnk_double[g];
    assign pf_expect[g] = a_pf_expect[g];
    assign sw_valid[g]     = a_sw_valid[g];
    assign sw_entry[g]     = a_sw_entry[g];
    assign sw_next[g]      = a_sw_next[g];
    assign a_sw_ready[g]   = sw_ready[g];
    assign a_spl_valid[g]  = spl_valid[g];
    assign a_spl_list[g]   = spl_list[g];
    assign spl_ready[g]    = a_spl_ready[g];
    assign a_rd_valid[g]   = i_rd_valid[g];
    assign a_rd_entry[g]   = i_rd_entry[g];
    assign spl_take[g]     = spl_valid[g] && spl_ready[g];
  end

  // Units under proof
  tgr_alloc u_alloc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stream_valid(stream_valid),
      .i_stream_item (stream_item),
      .o_stream_ready(stream_ready),
      .o_free_count  (free_count),
      .o_op_valid    (a_op_valid),
      .o_op          (a_op),
      .o_pf_valid    (a_pf_valid),
      .o_pf_entry    (a_pf_entry),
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
      .i_rd_valid    (a_rd_valid),
      .i_rd_entry    (a_rd_entry),
      .o_rd_grant    (a_rd_grant),
      .o_rd_data     (rd_data),
      .o_drop        (drop),
      .o_leak        (alloc_leak),
      .o_flist_error (flist_error)
  );

  tgr_bucket u_bucket (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_op_valid     (op_valid),
      .i_op           (op),
      .o_dec_valid    (dec_valid),
      .o_dec          (dec),
      .i_pf_valid     (pf_valid),
      .i_pf_entry     (pf_entry),
      .o_pf_grant     (pf_grant),
      .i_wk_valid     (i_wk_valid),
      .i_wk_entry     (i_wk_entry),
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
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_close_take    (close_take),
      .i_close_seq     (close_seq_r),
      .i_close_refs    (close_refs),
      .i_close_row     (i_close_row),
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
      .i_hr_valid      (i_hr_valid),
      .i_hr_row        (i_hr_row),
      .o_hr_grant      (hr_grant),
      .o_hr_data       (hr_data),
      .i_wmsg_valid    (wmsg_valid),
      .i_wmsg          (wmsg),
      .o_wmsg_ready    (wmsg_ready),
      .o_leak          (expire_leak)
  );

  // Gather place counts of every group
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_view_count
    assign append_now[g] = op_valid[g] && !op[g].is_decide;
    assign spl_count[g] = spl_take[g] ? SUM_W'(spl_list[g].count) : '0;
    assign view_fresh[g] = u_alloc.g_group[g].u_group.fresh_r;
    assign view_list[g] = u_alloc.g_group[g].u_group.count_r;
    assign view_pool[g] = SUM_W'($countones(u_alloc.g_group[g].u_group.pool_valid_r));
    assign view_s1_append[g] = u_bucket.g_group[g].u_group.s1_valid_r &&
        !u_bucket.g_group[g].u_group.s1_op_r.is_decide;
    assign view_live[g] = u_bucket.g_group[g].u_group.slot_live_r;
    assign view_dec_read[g] = u_expire.g_dec[g].u_dec_fifo.rd_ptr_r;
    assign view_dec_level[g] = u_expire.g_dec[g].u_dec_fifo.count_r;
    assign view_spl_read[g] = u_expire.g_group[g].u_splice_fifo.rd_ptr_r;
    assign view_spl_level[g] = u_expire.g_group[g].u_splice_fifo.count_r;

    always_comb begin
      list_t   dir_word;
      decide_t dec_word;
      held_t   held_word;
      list_t   splice_word;
      for (int s = 0; s < RING_SLOTS; s++) begin
        dir_word = list_t'(u_bucket.g_group[g].u_group.u_dir_ram.g_flops.mem_r[s]);
        view_dir[g][s] = dir_word.count;
      end
      for (int i = 0; i < CLOSE_DEPTH; i++) begin
        dec_word = decide_t'(u_expire.g_dec[g].u_dec_fifo.mem_r[i]);
        view_dec[g][i] = dec_word.list.count;
      end
      for (int r = 0; r < HELD_ROWS; r++) begin
        held_word = held_t'(u_expire.g_group[g].u_held_ram.g_flops.mem_r[r]);
        view_held[g][r] = held_word.list.count;
      end
      for (int i = 0; i < SPLICE_SLOTS; i++) begin
        splice_word = list_t'(u_expire.g_group[g].u_splice_fifo.mem_r[i]);
        view_spl[g][i] = splice_word.count;
      end
    end
  end

  // Pick checked groups
  // The proof checks the watched group only, which stands for any group
  // because the solver picks it, and keeps one adder tree in the model.
`ifdef FORMAL
  localparam int CHECKED_GROUPS = 1;
`else
  localparam int CHECKED_GROUPS = NUM_GROUPS;
`endif

  for (genvar k = 0; k < CHECKED_GROUPS; k++) begin : g_count
    logic [GROUP_W-1:0] grp;
    logic [  SUM_W-1:0] out_r;
    logic [  SUM_W-1:0] leaked_r;
    logic [  SUM_W-1:0] free_own;
    logic [  SUM_W-1:0] in_flight;
    logic [  SUM_W-1:0] open_lists;
    logic [  SUM_W-1:0] decided;
    logic [  SUM_W-1:0] held;
    logic [  SUM_W-1:0] splicing;
    logic [  SUM_W-1:0] placed;

`ifdef FORMAL
    assign grp = watch_group_r;
`else
    assign grp = GROUP_W'(k);
`endif

    // Count handed-out entries from the channels
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_r    <= '0;
        leaked_r <= '0;
      end else begin
        out_r    <= out_r + SUM_W'(append_now[grp]) - spl_count[grp];
        leaked_r <= leaked_r + SUM_W'(alloc_leak[grp]);
      end
    end

    // Count the allocator's free pool
    assign free_own = ALL_ENTRIES - SUM_W'(view_fresh[grp]) + SUM_W'(view_list[grp]) +
        view_pool[grp];

    // Count appends in flight and open sublists
    always_comb begin
      in_flight  = SUM_W'(append_now[grp]) + SUM_W'(view_s1_append[grp]);
      open_lists = '0;
      for (int s = 0; s < RING_SLOTS; s++) begin
        if (view_live[grp][s]) begin
          open_lists = open_lists + SUM_W'(view_dir[grp][s]);
        end
      end
    end

    // Count decided lists waiting for their close
    always_comb begin
      logic [DEC_PTR_W-1:0] offset;
      decided = dec_valid[grp] ? SUM_W'(dec[grp].list.count) : '0;
      for (int i = 0; i < CLOSE_DEPTH; i++) begin
        offset = DEC_PTR_W'(i) - view_dec_read[grp];
        if (DEC_COUNT_W'(offset) < view_dec_level[grp]) begin
          decided = decided + SUM_W'(view_dec[grp][i]);
        end
      end
    end

    // Count held rows and the release in progress
    always_comb begin
      held = '0;
      for (int r = 0; r < HELD_ROWS; r++) begin
        if ((u_expire.refs_r[r] != '0) ||
            ((u_expire.msg_state_r == MSG_FETCH) && (u_expire.msg_r.row == HELD_W'(r)))) begin
          held = held + SUM_W'(view_held[grp][r]);
        end
      end
      if (u_expire.msg_state_r == MSG_SPLICE) begin
        held = held + SUM_W'(u_expire.release_r[grp].count);
      end
    end

    // Count splices waiting for the allocator
    always_comb begin
      logic [SPLICE_PTR_W-1:0] offset;
      splicing = '0;
      for (int i = 0; i < SPLICE_SLOTS; i++) begin
        offset = SPLICE_PTR_W'(i) - view_spl_read[grp];
        if (SPLICE_COUNT_W'(offset) < view_spl_level[grp]) begin
          splicing = splicing + SUM_W'(view_spl[grp][i]);
        end
      end
    end

    // Compare with the group size
    assign placed = free_own + in_flight + open_lists + decided + held + splicing + leaked_r;
    assign conserved[k] = (placed == ALL_ENTRIES);
    assign count_agrees[k] = (SUM_W'(free_count[grp]) == free_own) &&
        (SUM_W'(free_count[grp]) + out_r + SUM_W'(append_now[grp]) + leaked_r == ALL_ENTRIES);
  end

  // Follow the watched entry
  // The watched entry is fixed during reset. The bucket returns a decide
  // result two cycles after its op, so the state opens one cycle after the
  // append and an older decide of the same slot is not taken for its own.
  assign watch_append = op_valid[watch_group_r] && !op[watch_group_r].is_decide &&
      (op[watch_group_r].entry == watch_entry_r);
  assign watch_decide = dec_valid[watch_group_r] && (dec[watch_group_r].seq == watch_seq_r);
  assign watch_return = spl_take[watch_group_r] && (spl_list[watch_group_r].head == watch_head_r);

  always_comb begin
    watch_state_nxt = watch_state_r;
    unique case (watch_state_r)
      WATCH_FREE: begin
        if (watch_append) begin
          watch_state_nxt = WATCH_FLIGHT;
        end
      end
      WATCH_FLIGHT: begin
        watch_state_nxt = WATCH_OPEN;
      end
      WATCH_OPEN: begin
        if (watch_decide) begin
          watch_state_nxt = WATCH_DECIDED;
        end
      end
      WATCH_DECIDED: begin
        if (watch_return) begin
          watch_state_nxt = WATCH_FREE;
        end
      end
      default: begin
        watch_state_nxt = WATCH_FREE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_group_r <= i_watch_group;
      watch_entry_r <= i_watch_entry;
      watch_state_r <= WATCH_FREE;
      watch_uses_r  <= '0;
    end else begin
      watch_state_r <= watch_state_nxt;
      if (watch_append && (watch_uses_r != 2'd3)) begin
        watch_uses_r <= watch_uses_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_append) begin
      watch_seq_r <= op[watch_group_r].seq;
    end
    if ((watch_state_r == WATCH_OPEN) && watch_decide) begin
      watch_head_r <= dec[watch_group_r].list.head;
    end
  end

  assign single_alloc = !watch_append || (watch_state_r == WATCH_FREE);
  assign decide_holds_watch = !((watch_state_r == WATCH_OPEN) && watch_decide) ||
      (dec[watch_group_r].list.count != '0);

  // Assertions
`ifdef FORMAL
  logic init_r = 1'b1;

  // Reset in the first cycle only
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
  end

`ifdef CHECK_CONSERVATION
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (conserved[0]);
    end
  end
`endif

`ifdef CHECK_FREE_COUNT
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (count_agrees[0]);
    end
  end
`endif

`ifdef CHECK_SINGLE_ALLOC
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (single_alloc);
      assert (decide_holds_watch);
    end
  end
`endif

`ifdef CHECK_REUSE
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (watch_uses_r == 2'd2);
    end
  end
`endif

`else
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_check
    a_conservation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_count[g].free_own + g_count[g].in_flight + g_count[g].open_lists +
        g_count[g].decided + g_count[g].held + g_count[g].splicing + g_count[g].leaked_r ==
        ALL_ENTRIES)
    else $error("tgr_formal_listpath: entries of group %0d not conserved", g);

    a_free_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (SUM_W'(free_count[g]) == g_count[g].free_own) &&
        (SUM_W'(free_count[g]) + g_count[g].out_r + SUM_W'(append_now[g]) +
         g_count[g].leaked_r == ALL_ENTRIES))
    else $error("tgr_formal_listpath: free count of group %0d disagrees", g);
  end

  a_single_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_append |-> watch_state_r == WATCH_FREE)
  else
    $error(
        "tgr_formal_listpath: entry %0d of group %0d handed out while live",
        watch_entry_r,
        watch_group_r
    );

  a_decide_holds_watch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (watch_state_r == WATCH_OPEN) && watch_decide |-> dec[watch_group_r].list.count != '0)
  else
    $error(
        "tgr_formal_listpath: decided list lost entry %0d of group %0d",
        watch_entry_r,
        watch_group_r
    );

  c_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_uses_r == 2'd2);
`endif

endmodule
