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
    input logic [NUM_GROUPS-1:0]              i_lnk_error,
    input logic [   GROUP_W-1:0]              i_watch_group,
    input logic [   ENTRY_W-1:0]              i_watch_entry
);

  localparam int SUM_W = 10;
  localparam int CLOSE_COUNT_W = $clog2(CLOSE_DEPTH + 1);
  localparam int DONE_DEPTH = CLOSE_DEPTH + 1;
  localparam int DONE_W = REFS_W + HELD_W;
  localparam logic [SUM_W-1:0] ALL_ENTRIES = SUM_W'(GROUP_ENTRIES);
  localparam int POOL_COUNT_W = $clog2(POOL_DEPTH + 1);
  localparam int PIPE_W = 6;
  localparam int ROW_SUM_W = REFS_W + 1;
  localparam int CLOSE_W = SEQ_W + REFS_W + HELD_W;
  localparam int CLOSE_PTR_W = $clog2(CLOSE_DEPTH);
  localparam int DONE_PTR_W = $clog2(DONE_DEPTH);
  localparam int DONE_COUNT_W = $clog2(DONE_DEPTH + 1);

  // The expire's splice queue depth and message states are local to that
  // unit, so they are repeated here and must follow it. Both queue depths
  // must be powers of two for the slot offsets below.
  localparam int SPLICE_SLOTS = 4;
  localparam int SPLICE_PTR_W = $clog2(SPLICE_SLOTS);
  localparam int SPLICE_COUNT_W = $clog2(SPLICE_SLOTS + 1);
  localparam int DEC_PTR_W = $clog2(CLOSE_DEPTH);
  localparam int DEC_COUNT_W = $clog2(CLOSE_DEPTH + 1);
  localparam logic [2:0] MSG_IDLE = 3'd0;
  localparam logic [2:0] MSG_DECODE = 3'd1;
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
  logic                                                           a_pf_follow        [NUM_GROUPS];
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
  logic         [NUM_GROUPS-1:0]                                  pf_follow;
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
  hit_t                                                           rd_data            [NUM_GROUPS];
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
  logic         [NUM_GROUPS-1:0][       COUNT_W-1:0]              view_decide_out;
  logic         [NUM_GROUPS-1:0][       COUNT_W-1:0]              view_dec_head;
  logic         [NUM_GROUPS-1:0][       COUNT_W-1:0]              view_release;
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
      offer.hit      = '0;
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
  // An uncorrectable link word is injected on the allocator's side of an
  // awaited prefetch response only. The bucket still follows the pointer it
  // decoded, and the allocator squashes the reads behind the bad one.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_view
    assign op_valid[g]     = a_op_valid[g];
    assign op[g]           = a_op[g];
    assign pf_valid[g]     = a_pf_valid[g];
    assign pf_entry[g]     = a_pf_entry[g];
    assign pf_follow[g]    = a_pf_follow[g];
    assign a_pf_grant[g]   = pf_grant[g];
    assign a_lnk_next[g]   = lnk_next[g];
    assign a_lnk_double[g] = lnk_double[g] || (i_lnk_error[g] && pf_expect[g]);
    assign pf_expect[g]    = a_pf_expect[g];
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
      .i_pf_follow    (pf_follow),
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
    assign view_decide_out[g] = (u_bucket.g_group[g].u_group.decide &&
                                 u_bucket.g_group[g].u_group.cur_live) ?
        u_bucket.g_group[g].u_group.cur_list.count : '0;
    assign view_dec_head[g] = u_expire.dec_head[g].list.count;
    assign view_release[g] = u_expire.release_r[g].count;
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
    logic [  SUM_W-1:0] open_r;
    logic [  SUM_W-1:0] decided_r;
    logic [  SUM_W-1:0] held_r;
    logic [  SUM_W-1:0] splicing_r;
    logic [  SUM_W-1:0] closed_count;
    logic [  SUM_W-1:0] released_count;
    logic               ledger_balanced;
    logic               ledger_matches;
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

    // Keep a ledger of each place
    // Every transfer between places moves a count on the channels, so the
    // ledger can be checked against the unit state place by place.
    assign closed_count   = u_expire.close_go ? SUM_W'(view_dec_head[grp]) : '0;
    assign released_count = u_expire.release_go ? SUM_W'(view_release[grp]) : '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r     <= '0;
        decided_r  <= '0;
        held_r     <= '0;
        splicing_r <= '0;
      end else begin
        open_r <= open_r + SUM_W'(view_s1_append[grp]) - SUM_W'(view_decide_out[grp]);
        decided_r <= decided_r + SUM_W'(view_decide_out[grp]) - closed_count;
        held_r <= held_r + (u_expire.close_write ? closed_count : '0) - released_count;
        splicing_r <= splicing_r + (u_expire.close_write ? '0 : closed_count) + released_count -
            spl_count[grp];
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
    assign ledger_balanced = (free_count[grp] <= COUNT_W'(GROUP_ENTRIES)) &&
        (open_r <= ALL_ENTRIES) && (decided_r <= ALL_ENTRIES) && (held_r <= ALL_ENTRIES) &&
        (splicing_r <= ALL_ENTRIES) && (leaked_r <= ALL_ENTRIES) &&
        (SUM_W'(free_count[grp]) + in_flight + open_r + decided_r + held_r + splicing_r +
         leaked_r == ALL_ENTRIES);
    assign ledger_matches = (SUM_W'(free_count[grp]) == free_own) && (open_r == open_lists) &&
        (decided_r == decided) && (held_r == held) && (splicing_r == splicing);
    assign conserved[k] = (placed == ALL_ENTRIES);
    assign count_agrees[k] = (SUM_W'(free_count[grp]) == free_own) &&
        (SUM_W'(free_count[grp]) + out_r + SUM_W'(append_now[grp]) + leaked_r == ALL_ENTRIES);
  end

  // Invariant flags and views
  logic [NUM_GROUPS-1:0] inv_fresh_range;
  logic [NUM_GROUPS-1:0] inv_empty_flag;
  logic [NUM_GROUPS-1:0] inv_read_list;
  logic [NUM_GROUPS-1:0] inv_read_alone;
  logic [NUM_GROUPS-1:0] inv_pool_room;
  logic [NUM_GROUPS-1:0] inv_follow_source;
  logic [NUM_GROUPS-1:0] late_follow;
  logic [NUM_GROUPS-1:0] resp_bad;
  logic [NUM_GROUPS-1:0] inv_pf_rule;
  logic [NUM_GROUPS-1:0] two_reads;
  logic [NUM_GROUPS-1:0] register_follow;
  logic [NUM_GROUPS-1:0] squash_grant;
  logic [NUM_GROUPS-1:0] squash_behind;
  logic [NUM_GROUPS-1:0] pf_taken;
  logic [NUM_GROUPS-1:0] pf_after_pop;
  logic [NUM_GROUPS-1:0] inv_forward;
  logic [NUM_GROUPS-1:0] inv_s1_read;
  logic [NUM_GROUPS-1:0] inv_live_count;
  logic [NUM_GROUPS-1:0] inv_decide_balance;
  logic [NUM_GROUPS-1:0] inv_hold_record;
  logic [NUM_GROUPS-1:0] inv_queue_pointers;
  logic [NUM_GROUPS-1:0] inv_fetch_word;
  logic [NUM_GROUPS-1:0] inv_splice_filled;
  logic [HELD_ROWS-1:0] inv_row_refs;
  logic inv_msg_state;
  logic inv_release_row;
  logic inv_close_rows;
  logic inv_done_queue;
  logic [CLOSE_PTR_W-1:0] view_close_read;
  logic [CLOSE_PTR_W-1:0] view_close_write;
  logic [CLOSE_COUNT_W-1:0] view_close_level;
  logic [DONE_PTR_W-1:0] view_done_read;
  logic [DONE_PTR_W-1:0] view_done_write;
  logic [DONE_COUNT_W-1:0] view_done_level;
  logic [2:0] msg_state;
  logic [HELD_W-1:0] msg_row;
  logic msg_busy;
  logic [NUM_GROUPS-1:0] view_watch_s1;
  logic [NUM_GROUPS-1:0] view_watch_pooled;
  logic inv_watch_flight;
  logic inv_watch_open;
  logic inv_watch_out;

  // Tie unit state to the channels
  // These invariants hold in every reachable state and are the strengthening
  // that an induction step needs besides the properties. Only the watched
  // group is checked for the ones that depend on its counts.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_invariant
    logic       [     COUNT_W-1:0] fresh;
    logic       [     COUNT_W-1:0] listed;
    logic                          empty;
    logic                          read_first;
    logic                          read_second;
    logic       [POOL_COUNT_W-1:0] reads;
    logic                          cut_wait;
    logic       [POOL_COUNT_W-1:0] pooled;
    logic                          pf_took;
    logic                          pf_took_1_r;
    logic                          pf_live_1_r;
    logic                          pf_live_2_r;
    logic                          wk_took_1_r;
    logic                          resp_good;
    logic                          pop_1_r;
    logic                          pf_rule;
    logic                          s1_valid;
    bucket_op_t                    s1_op;
    logic                          s1_live;
    list_t                         dir_read;
    logic                          fwd_valid;
    logic       [       SEQ_W-1:0] fwd_seq;
    logic                          fwd_live;
    list_t                         fwd_list;
    list_t                         dir_at_s1;
    list_t                         dir_at_fwd;
    logic                          s1_forwarded;
    logic       [      PIPE_W-1:0] decides_ahead;
    logic       [   DEC_PTR_W-1:0] dec_write;
    logic       [SPLICE_PTR_W-1:0] spl_write;
    held_t                         held_read;
    held_t                         held_at_msg;

    // Read allocator state
    assign fresh = u_alloc.g_group[g].u_group.fresh_r;
    assign listed = u_alloc.g_group[g].u_group.count_r;
    assign empty = u_alloc.g_group[g].u_group.empty_r;
    assign read_first = u_alloc.g_group[g].u_group.read_first_r;
    assign read_second = u_alloc.g_group[g].u_group.read_second_r;
    assign reads = POOL_COUNT_W'(read_first) + POOL_COUNT_W'(read_second);
    assign cut_wait = u_alloc.g_group[g].u_group.cut_wait_r;
    assign pooled = u_alloc.g_group[g].u_group.pool_count;

    // Check free-list flags and pool room
    // The reads in flight hold list positions 0 and 1, and a read of
    // position p was issued on a list of at least p + 2 entries.
    assign inv_fresh_range[g] = (fresh <= COUNT_W'(GROUP_ENTRIES));
    assign inv_empty_flag[g] = (empty == (listed == '0));
    assign inv_read_list[g] = ((reads == '0) || (listed >= COUNT_W'(reads) + COUNT_W'(1))) &&
        (!cut_wait || (listed >= COUNT_W'(2)));
    assign inv_read_alone[g] = (reads == '0) || !cut_wait;
    assign inv_pool_room[g] = (pooled + reads + POOL_COUNT_W'(cut_wait) <=
                               POOL_COUNT_W'(POOL_DEPTH));

    // Keep the live prefetch reads of the last two cycles
    // A read is live from its grant until an uncorrectable response squashes
    // it, together with every read behind it.
    assign pf_took = pf_valid[g] && pf_grant[g];
    assign resp_bad[g] = pf_expect[g] && a_lnk_double[g];
    assign resp_good = pf_expect[g] && !a_lnk_double[g];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pf_took_1_r <= 1'b0;
        pf_live_1_r <= 1'b0;
        pf_live_2_r <= 1'b0;
        wk_took_1_r <= 1'b0;
        pop_1_r     <= 1'b0;
      end else begin
        pf_took_1_r <= pf_took;
        pf_live_1_r <= pf_took && !resp_bad[g];
        pf_live_2_r <= pf_live_1_r && !resp_bad[g];
        wk_took_1_r <= wk_grant[g];
        pop_1_r     <= resp_good;
      end
    end

    // Check the source of a prefetch read
    // A read follows when a live prefetch read was granted one or two cycles
    // before and reads the head otherwise.
    assign inv_follow_source[g] = !pf_took || (pf_follow[g] == (pf_live_1_r || pf_live_2_r));
    assign late_follow[g] = pf_took && pf_follow[g] && !pf_took_1_r;

    // Check the prefetch request against the list state
    // The request flop must equal the rule that used to drive o_pf_valid
    // directly: room in the pool and two list entries beyond the reads.
    assign pf_rule = (pooled + reads < POOL_COUNT_W'(POOL_DEPTH)) && !cut_wait &&
        (listed >= COUNT_W'(2) + COUNT_W'(reads));
    assign inv_pf_rule[g] = (pf_valid[g] == pf_rule);

    // Mark list-path states for the covers
    // A follow of the response register is performed when the bucket raises
    // its read enable for it, which it drops behind a bad pointer. The request
    // after a pop is covered on a list exactly as long as the rule needs, so
    // that one entry fewer would clear it.
    assign two_reads[g] = read_first && read_second;
    assign register_follow[g] = late_follow[g] && wk_took_1_r &&
        u_bucket.g_group[g].u_group.pf_read;
    assign squash_grant[g] = pf_took && resp_bad[g];
    assign squash_behind[g] = read_first && resp_bad[g];
    assign pf_taken[g] = pf_took;
    assign pf_after_pop[g] = pop_1_r && pf_valid[g] && pf_rule &&
        (listed == COUNT_W'(2) + COUNT_W'(reads));

    // Read bucket stages
    assign s1_valid = u_bucket.g_group[g].u_group.s1_valid_r;
    assign s1_op = u_bucket.g_group[g].u_group.s1_op_r;
    assign s1_live = u_bucket.g_group[g].u_group.s1_live_r;
    assign dir_read = u_bucket.g_group[g].u_group.dir_rd_data;
    assign fwd_valid = u_bucket.g_group[g].u_group.fwd_valid_r;
    assign fwd_seq = u_bucket.g_group[g].u_group.fwd_seq_r;
    assign fwd_live = u_bucket.g_group[g].u_group.fwd_live_r;
    assign fwd_list = u_bucket.g_group[g].u_group.fwd_list_r;
    assign dir_at_s1 = list_t'(u_bucket.g_group[g].u_group.u_dir_ram.g_flops.mem_r[s1_op.seq]);
    assign dir_at_fwd = list_t'(u_bucket.g_group[g].u_group.u_dir_ram.g_flops.mem_r[fwd_seq]);
    assign s1_forwarded = fwd_valid && (fwd_seq == s1_op.seq);

    // Check forward and update stage against the directory
    // The forward register holds what the last update wrote, and an update
    // that is not forwarded read a slot that was not written since.
    assign inv_forward[g] = !fwd_valid ||
        ((view_live[g][fwd_seq] == fwd_live) && (!fwd_live || (dir_at_fwd == fwd_list)));
    assign inv_s1_read[g] = !s1_valid || s1_forwarded ||
        ((s1_live == view_live[g][s1_op.seq]) && (!s1_live || (dir_read == dir_at_s1)));

    always_comb begin
      inv_live_count[g] = 1'b1;
      for (int s = 0; s < RING_SLOTS; s++) begin
        if (view_live[g][s] && (view_dir[g][s] == '0)) begin
          inv_live_count[g] = 1'b0;
        end
      end
    end

    // Balance decides against queued closes
    // Every close taken is a marker still to be offered, a decide op in the
    // pipeline, or a result in the decide queue.
    assign decides_ahead = PIPE_W'(marks_pending_r[g]) + PIPE_W'(op_valid[g] && op[g].is_decide) +
        PIPE_W'(s1_valid && s1_op.is_decide) + PIPE_W'(dec_valid[g]) + PIPE_W'(view_dec_level[g]);
    assign inv_decide_balance[g] = (decides_ahead == PIPE_W'(view_close_level));
    assign inv_hold_record[g] = !hold_r[g] || !hold_item_r[g].is_close;

    // Check queue pointers
    assign dec_write = u_expire.g_dec[g].u_dec_fifo.wr_ptr_r;
    assign spl_write = u_expire.g_group[g].u_splice_fifo.wr_ptr_r;
    assign inv_queue_pointers[g] = (view_dec_level[g] <= DEC_COUNT_W'(CLOSE_DEPTH)) &&
        (dec_write == view_dec_read[g] + DEC_PTR_W'(view_dec_level[g])) &&
        (view_spl_level[g] <= SPLICE_COUNT_W'(SPLICE_SLOTS)) &&
        (spl_write == view_spl_read[g] + SPLICE_PTR_W'(view_spl_level[g]));

    // Check splices are not empty
    always_comb begin
      logic [SPLICE_PTR_W-1:0] offset;
      inv_splice_filled[g] = 1'b1;
      for (int i = 0; i < SPLICE_SLOTS; i++) begin
        offset = SPLICE_PTR_W'(i) - view_spl_read[g];
        if ((SPLICE_COUNT_W'(offset) < view_spl_level[g]) && (view_spl[g][i] == '0)) begin
          inv_splice_filled[g] = 1'b0;
        end
      end
    end

    // Look for the watched entry
    assign view_watch_s1[g] = s1_valid && !s1_op.is_decide && (s1_op.entry == watch_entry_r) &&
        (s1_op.seq == watch_seq_r);

    always_comb begin
      view_watch_pooled[g] = 1'b0;
      for (int i = 0; i < POOL_DEPTH; i++) begin
        if (u_alloc.g_group[g].u_group.pool_valid_r[i] &&
            (u_alloc.g_group[g].u_group.pool_entry_r[i] == watch_entry_r)) begin
          view_watch_pooled[g] = 1'b1;
        end
      end
    end

    // Check the held word fetched for a release
    assign held_read = u_expire.held_rd_data[g];
    assign held_at_msg = held_t'(u_expire.g_group[g].u_held_ram.g_flops.mem_r[u_expire.msg_r.row]);
    assign inv_fetch_word[g] = (u_expire.msg_state_r != MSG_FETCH) || (held_read == held_at_msg);
  end

  // Read the close queue
  assign view_close_read = u_expire.u_close_fifo.rd_ptr_r;
  assign view_close_write = u_expire.u_close_fifo.wr_ptr_r;
  assign view_close_level = u_expire.u_close_fifo.count_r;
  assign view_done_read = u_done_fifo.rd_ptr_r;
  assign view_done_write = u_done_fifo.wr_ptr_r;
  assign view_done_level = u_done_fifo.count_r;
  assign msg_state = u_expire.msg_state_r;
  assign msg_row = u_expire.msg_r.row;
  assign msg_busy = (msg_state == MSG_FETCH) || (msg_state == MSG_SPLICE);

  // Check message state
  assign inv_msg_state = ((msg_state == MSG_IDLE) || (msg_state == MSG_DECODE) || msg_busy) &&
      ((msg_state == MSG_IDLE) || !u_expire.msg_r.is_trunc) &&
      (!row_free_valid || (msg_state == MSG_IDLE));

  // Check references of every held row
  // A row's references are the completions still to be offered and the one
  // in decode. A close whose done report is on the wire has set them, and
  // the harness has not yet taken them.
  always_comb begin
    logic decoding;
    logic reported;
    for (int r = 0; r < HELD_ROWS; r++) begin
      decoding = (msg_state == MSG_DECODE) && (msg_row == HELD_W'(r));
      reported = done_valid && (done_refs != '0) && (done_row == HELD_W'(r));
      if (reported) begin
        inv_row_refs[r] = (u_expire.refs_r[r] == done_refs) && (walk_refs_r[r] == '0) && !decoding;
      end else begin
        inv_row_refs[r] = (ROW_SUM_W'(u_expire.refs_r[r]) ==
                           ROW_SUM_W'(walk_refs_r[r]) + ROW_SUM_W'(decoding));
      end
      if ((u_expire.refs_r[r] != '0) && !row_busy_r[r]) begin
        inv_row_refs[r] = 1'b0;
      end
    end
  end

  assign inv_release_row =
      (!msg_busy || (row_busy_r[msg_row] && (u_expire.refs_r[msg_row] == '0))) &&
      (!row_free_valid || (u_expire.refs_r[row_free] == '0));

  // Check rows named by queued closes
  // A triggered close waits for a row that is busy, has no references and
  // is not being released, and no two queued closes share a row.
  always_comb begin
    logic [CLOSE_PTR_W-1:0] slot_i;
    logic [CLOSE_PTR_W-1:0] slot_j;
    logic [     REFS_W-1:0] refs_i;
    logic [     REFS_W-1:0] refs_j;
    logic [     HELD_W-1:0] row_i;
    logic [     HELD_W-1:0] row_j;
    inv_close_rows = 1'b1;
    for (int i = 0; i < CLOSE_DEPTH; i++) begin
      slot_i = view_close_read + CLOSE_PTR_W'(i);
      refs_i = u_expire.u_close_fifo.mem_r[slot_i][HELD_W+:REFS_W];
      row_i  = u_expire.u_close_fifo.mem_r[slot_i][HELD_W-1:0];
      if ((CLOSE_COUNT_W'(i) < view_close_level) && (refs_i != '0)) begin
        if (!row_busy_r[row_i] || (u_expire.refs_r[row_i] != '0) ||
            (msg_busy && (msg_row == row_i)) || (row_free_valid && (row_free == row_i))) begin
          inv_close_rows = 1'b0;
        end
        for (int j = i + 1; j < CLOSE_DEPTH; j++) begin
          slot_j = view_close_read + CLOSE_PTR_W'(j);
          refs_j = u_expire.u_close_fifo.mem_r[slot_j][HELD_W+:REFS_W];
          row_j  = u_expire.u_close_fifo.mem_r[slot_j][HELD_W-1:0];
          if ((CLOSE_COUNT_W'(j) < view_close_level) && (refs_j != '0) && (row_j == row_i)) begin
            inv_close_rows = 1'b0;
          end
        end
      end
    end
  end

  // Check the done queue against the close queue
  // The done queue holds every queued close, behind the close whose report
  // is on the wire.
  always_comb begin
    logic [DONE_PTR_W:0] done_slot;
    logic [CLOSE_PTR_W-1:0] close_slot;
    logic [CLOSE_W-1:0] close_word;
    inv_done_queue = (view_close_level <= CLOSE_COUNT_W'(CLOSE_DEPTH)) &&
        (view_close_write == view_close_read + CLOSE_PTR_W'(view_close_level)) &&
        (view_done_read < DONE_PTR_W'(DONE_DEPTH)) && (view_done_write < DONE_PTR_W'(DONE_DEPTH)) &&
        (view_done_level == DONE_COUNT_W'(view_close_level) + DONE_COUNT_W'(done_valid));
    done_slot = (DONE_PTR_W + 1)'(view_done_read) + (DONE_PTR_W + 1)'(view_done_level);
    if (done_slot >= (DONE_PTR_W + 1)'(DONE_DEPTH)) begin
      done_slot = done_slot - (DONE_PTR_W + 1)'(DONE_DEPTH);
    end
    if (DONE_PTR_W'(done_slot) != view_done_write) begin
      inv_done_queue = 1'b0;
    end
    for (int i = 0; i < CLOSE_DEPTH; i++) begin
      done_slot = (DONE_PTR_W + 1)'(view_done_read) + (DONE_PTR_W + 1)'(done_valid) +
          (DONE_PTR_W + 1)'(i);
      if (done_slot >= (DONE_PTR_W + 1)'(DONE_DEPTH)) begin
        done_slot = done_slot - (DONE_PTR_W + 1)'(DONE_DEPTH);
      end
      close_slot = view_close_read + CLOSE_PTR_W'(i);
      close_word = u_expire.u_close_fifo.mem_r[close_slot];
      if ((CLOSE_COUNT_W'(i) < view_close_level) &&
          (u_done_fifo.mem_r[DONE_PTR_W'(done_slot)] != close_word[DONE_W-1:0])) begin
        inv_done_queue = 1'b0;
      end
    end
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

  // Place the watched entry
  // A live entry has left the fresh range and the prefetch pool, an entry in
  // flight sits in the bucket's update stage, and an open entry's slot is
  // live until its decide result is on the wire.
  assign inv_watch_flight = (watch_state_r != WATCH_FLIGHT) || view_watch_s1[watch_group_r];
  assign inv_watch_open = (watch_state_r != WATCH_OPEN) || view_live[watch_group_r][watch_seq_r] ||
      watch_decide;
  assign inv_watch_out = (watch_state_r == WATCH_FREE) ||
      ((view_fresh[watch_group_r] > COUNT_W'(watch_entry_r)) && !view_watch_pooled[watch_group_r]);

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

`ifdef CHECK_INVARIANTS
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (g_count[0].ledger_balanced);
      assert (g_count[0].ledger_matches);
      assert (inv_fresh_range[watch_group_r]);
      assert (inv_empty_flag[watch_group_r]);
      assert (inv_read_list[watch_group_r]);
      assert (inv_read_alone[watch_group_r]);
      assert (inv_pool_room[watch_group_r]);
      assert (inv_follow_source[watch_group_r]);
      assert (inv_pf_rule[watch_group_r]);
      assert (inv_forward[watch_group_r]);
      assert (inv_s1_read[watch_group_r]);
      assert (inv_live_count[watch_group_r]);
      assert (inv_splice_filled[watch_group_r]);
      assert (&inv_decide_balance);
      assert (&inv_hold_record);
      assert (&inv_queue_pointers);
      assert (&inv_fetch_word);
      assert (&inv_row_refs);
      assert (inv_msg_state);
      assert (inv_release_row);
      assert (inv_close_rows);
      assert (inv_done_queue);
      assert (inv_watch_flight);
      assert (inv_watch_open);
      assert (inv_watch_out);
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

`ifdef CHECK_COVERS
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_reuse : cover (watch_uses_r == 2'd2);
      f_two_reads : cover (two_reads[watch_group_r]);
      f_register_follow : cover (register_follow[watch_group_r]);
      f_squash_grant : cover (squash_grant[watch_group_r]);
      f_squash_behind : cover (squash_behind[watch_group_r]);
      f_pf_taken : cover (pf_taken[watch_group_r]);
      f_pf_after_pop : cover (pf_after_pop[watch_group_r]);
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

    a_ledger :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_count[g].ledger_balanced && g_count[g].ledger_matches)
    else $error("tgr_formal_listpath: ledger of group %0d disagrees with the units", g);

    a_fresh_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_invariant[g].fresh <= COUNT_W'(GROUP_ENTRIES))
    else $error("tgr_formal_listpath: fresh pointer of group %0d out of range", g);

    a_empty_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_invariant[g].empty == (g_invariant[g].listed == '0))
    else $error("tgr_formal_listpath: empty flag of group %0d disagrees", g);

    a_read_list :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (g_invariant[g].reads != '0) || g_invariant[g].cut_wait |->
        (int'(g_invariant[g].listed) >= int'(g_invariant[g].reads) + 1) &&
        (int'(g_invariant[g].listed) >= 2))
    else $error("tgr_formal_listpath: prefetch of group %0d on a short list", g);

    a_read_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (g_invariant[g].reads != '0) |-> !g_invariant[g].cut_wait)
    else $error("tgr_formal_listpath: prefetch of group %0d while a cut waits", g);

    a_pool_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(g_invariant[g].pooled) + int'(g_invariant[g].reads) +
        int'(g_invariant[g].cut_wait) <= POOL_DEPTH)
    else $error("tgr_formal_listpath: pool of group %0d overbooked", g);

    a_follow_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_invariant[g].pf_took |->
        pf_follow[g] == (g_invariant[g].pf_live_1_r || g_invariant[g].pf_live_2_r))
    else $error("tgr_formal_listpath: prefetch read of group %0d follows the wrong source", g);

    a_pf_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_pf_rule[g])
    else $error("tgr_formal_listpath: prefetch request of group %0d disagrees with its rule", g);

    a_forward :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_invariant[g].fwd_valid |->
        (view_live[g][g_invariant[g].fwd_seq] == g_invariant[g].fwd_live) &&
        (!g_invariant[g].fwd_live || (g_invariant[g].dir_at_fwd == g_invariant[g].fwd_list)))
    else $error("tgr_formal_listpath: forward register of group %0d stale", g);

    a_s1_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_invariant[g].s1_valid && !g_invariant[g].s1_forwarded |->
        (g_invariant[g].s1_live == view_live[g][g_invariant[g].s1_op.seq]) &&
        (!g_invariant[g].s1_live || (g_invariant[g].dir_read == g_invariant[g].dir_at_s1)))
    else $error("tgr_formal_listpath: update stage of group %0d read a stale slot", g);

    a_live_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_live_count[g])
    else $error("tgr_formal_listpath: live slot of group %0d without entries", g);

    a_decide_balance :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_invariant[g].decides_ahead == PIPE_W'(view_close_level))
    else $error("tgr_formal_listpath: decides of group %0d out of step with closes", g);

    a_hold_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r[g] |-> !hold_item_r[g].is_close)
    else $error("tgr_formal_listpath: close marker of group %0d held", g);

    a_queue_pointers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_queue_pointers[g])
    else $error("tgr_formal_listpath: queue pointers of group %0d disagree", g);

    a_splice_filled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_splice_filled[g])
    else $error("tgr_formal_listpath: empty splice queued in group %0d", g);

    a_fetch_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (msg_state == MSG_FETCH) |-> (g_invariant[g].held_read == g_invariant[g].held_at_msg))
    else $error("tgr_formal_listpath: released row of group %0d read stale", g);
  end

  a_msg_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (msg_state != MSG_IDLE) |->
      ((msg_state == MSG_DECODE) || msg_busy) && !u_expire.msg_r.is_trunc)
  else $error("tgr_formal_listpath: message state %0d not reachable", msg_state);

  a_free_after_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_free_valid |-> (msg_state == MSG_IDLE) && (u_expire.refs_r[row_free] == '0))
  else $error("tgr_formal_listpath: row %0d freed while in use", row_free);

  a_release_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      msg_busy |-> row_busy_r[msg_row] && (u_expire.refs_r[msg_row] == '0))
  else $error("tgr_formal_listpath: released row %0d still referenced", msg_row);

  for (genvar r = 0; r < HELD_ROWS; r++) begin : g_row_check
    a_row_refs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_row_refs[r])
    else $error("tgr_formal_listpath: references of held row %0d disagree", r);
  end

  a_close_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_close_rows)
  else $error("tgr_formal_listpath: queued close names a row in use");

  a_done_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_done_queue)
  else $error("tgr_formal_listpath: done queue out of step with the close queue");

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

  a_watch_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_append |=> (watch_state_r == WATCH_FLIGHT) && inv_watch_flight)
  else $error("tgr_formal_listpath: watched entry not in the update stage");

  a_watch_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (watch_state_r == WATCH_OPEN) |-> view_live[watch_group_r][watch_seq_r] || watch_decide)
  else $error("tgr_formal_listpath: watched entry open in a dead slot");

  a_watch_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (watch_state_r != WATCH_FREE) |-> inv_watch_out)
  else $error("tgr_formal_listpath: live watched entry still in the free pool");

  c_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_uses_r == 2'd2);

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_cover
    c_two_reads :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) two_reads[g]);

    c_register_follow :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) register_follow[g]);

    c_squash_grant :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) squash_grant[g]);

    c_squash_behind :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) squash_behind[g]);

    c_pf_taken :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) pf_taken[g]);

    c_pf_after_pop :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) pf_after_pop[g]);
  end
`endif

endmodule
