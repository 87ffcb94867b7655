// Bucket link error harness

module tgr_formal_bucket
  import tgr_pkg::*;
#(
    localparam int CODE_W = ENTRY_W + hamming_bits(ENTRY_W) + 1
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic [NUM_GROUPS-1:0]                  i_op_valid,
    input logic [NUM_GROUPS-1:0]                  i_op_decide,
    input logic [NUM_GROUPS-1:0][      SEQ_W-1:0] i_op_seq,
    input logic [NUM_GROUPS-1:0][    ENTRY_W-1:0] i_op_entry,
    input logic [NUM_GROUPS-1:0]                  i_pf_valid,
    input logic [NUM_GROUPS-1:0][    ENTRY_W-1:0] i_pf_entry,
    input logic [NUM_GROUPS-1:0]                  i_pf_follow,
    input logic [NUM_GROUPS-1:0]                  i_pf_expect,
    input logic [NUM_GROUPS-1:0]                  i_wk_valid,
    input logic [NUM_GROUPS-1:0][    ENTRY_W-1:0] i_wk_entry,
    input logic [NUM_GROUPS-1:0]                  i_sw_valid,
    input logic [NUM_GROUPS-1:0][    ENTRY_W-1:0] i_sw_entry,
    input logic [NUM_GROUPS-1:0][    ENTRY_W-1:0] i_sw_next,
    input logic [NUM_GROUPS-1:0][     CODE_W-1:0] i_flip
);

  // Count Hamming parity bits
  function automatic int hamming_bits(input int data_w);
    int bits;
    bits = 1;
    while ((1 << bits) < data_w + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  // Bucket ports
  logic       [NUM_GROUPS-1:0]               op_valid;
  bucket_op_t [NUM_GROUPS-1:0]               op;
  logic       [NUM_GROUPS-1:0]               dec_valid;
  decide_t    [NUM_GROUPS-1:0]               dec;
  logic       [NUM_GROUPS-1:0]               pf_valid;
  logic       [NUM_GROUPS-1:0][ENTRY_W-1:0]  pf_entry;
  logic       [NUM_GROUPS-1:0]               pf_follow;
  logic       [NUM_GROUPS-1:0]               pf_grant;
  logic       [NUM_GROUPS-1:0]               wk_valid;
  logic       [NUM_GROUPS-1:0]               wk_grant;
  logic       [NUM_GROUPS-1:0][ENTRY_W-1:0]  lnk_next;
  logic       [NUM_GROUPS-1:0]               lnk_single;
  logic       [NUM_GROUPS-1:0]               lnk_double;
  logic       [NUM_GROUPS-1:0]               pf_expect;
  logic       [NUM_GROUPS-1:0]               sw_ready;
  logic       [NUM_GROUPS-1:0]               corrected;
  logic       [NUM_GROUPS-1:0]               uncorrectable;

  // Decoder input with the injected flips
  logic       [NUM_GROUPS-1:0][ CODE_W-1:0]  flip;
  logic       [NUM_GROUPS-1:0][ CODE_W-1:0]  code_in;

  // Checks and covers of every group
  logic       [NUM_GROUPS-1:0]               ok_grant;
  logic       [NUM_GROUPS-1:0]               ok_alternate;
  logic       [NUM_GROUPS-1:0]               ok_read;
  logic       [NUM_GROUPS-1:0]               ok_drop;
  logic       [NUM_GROUPS-1:0]               ok_response;
  logic       [NUM_GROUPS-1:0]               ok_count;
  logic       [NUM_GROUPS-1:0]               ok_decide;
  logic       [NUM_GROUPS-1:0]               ok_splice;
  logic       [NUM_GROUPS-1:0]               drop_decoder;
  logic       [NUM_GROUPS-1:0]               drop_register;
  logic       [NUM_GROUPS-1:0]               drop_behind;
  logic       [NUM_GROUPS-1:0]               count_prefetch;
  logic       [NUM_GROUPS-1:0]               count_walk;
  logic       [NUM_GROUPS-1:0]               not_awaited;
  logic       [NUM_GROUPS-1:0]               corrected_follow;
  logic       [NUM_GROUPS-1:0]               reread_clean;
  logic       [NUM_GROUPS-1:0]               count_again;
  logic       [NUM_GROUPS-1:0]               follow_after;
  logic       [NUM_GROUPS-1:0]               decide_after;

  // Model each group from the specification
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_model
    logic       [GROUP_ENTRIES-1:0][ENTRY_W-1:0] link_r;
    logic       [GROUP_ENTRIES-1:0]              written_r;
    logic                                        link_wr_r;
    logic       [      ENTRY_W-1:0]              link_wr_entry_r;
    logic       [      ENTRY_W-1:0]              link_wr_next_r;
    logic       [   RING_SLOTS-1:0]              live_r;
    list_t      [   RING_SLOTS-1:0]              list_r;
    logic                                        append_1_r;
    logic                                        dec_1_r;
    logic                                        dec_2_r;
    decide_t                                     dec_word_1_r;
    decide_t                                     dec_word_2_r;

    // Link reads of the last two cycles
    logic                                        read_1_prefetch_r;
    logic                                        read_1_done_r;
    logic       [      ENTRY_W-1:0]              read_1_entry_r;
    logic       [      ENTRY_W-1:0]              read_1_next_r;
    logic                                        read_2_prefetch_r;
    logic                                        read_2_done_r;
    logic       [      ENTRY_W-1:0]              read_2_entry_r;
    logic       [      ENTRY_W-1:0]              read_2_next_r;
    logic                                        read_2_single_r;
    logic                                        read_2_double_r;
    logic                                        count_single_r;
    logic                                        count_double_r;
    logic                                        count_walk_r;
    logic                                        contest_r;
    logic                                        contest_pf_r;
    logic                                        bad_seen_r;
    logic       [      ENTRY_W-1:0]              bad_entry_r;
    logic       [      ENTRY_W-1:0]              count_entry_r;
    logic                                        counted_seen_r;
    logic       [      ENTRY_W-1:0]              counted_entry_r;

    logic                                        flip_single;
    logic                                        flip_double;
    logic                                        follow_legal;
    logic                                        from_decoder;
    logic                                        followed_done;
    logic                                        followed_bad;
    logic                                        followed_single;
    logic       [      ENTRY_W-1:0]              followed_next;
    logic                                        pf_take;
    logic                                        wk_take;
    logic                                        follow_take;
    logic                                        read_done;
    logic       [      ENTRY_W-1:0]              read_entry;
    logic                                        ram_read;
    logic       [      ENTRY_W-1:0]              ram_entry;
    logic                                        response_good;
    logic                                        append;
    logic                                        decide;
    logic                                        splice_take;
    list_t                                       slot_list;
    decide_t                                     dec_word;

    // Shape the requests
    // A read names only a written word, as the allocator and the walk never
    // read a link before it is written. A follow is requested only behind a
    // prefetch read granted one cycle back, or two with none between, and
    // only when the pointer of that read, taken without its flip, names a
    // written word.
    assign follow_legal = read_1_prefetch_r || read_2_prefetch_r;
    assign from_decoder = read_1_prefetch_r;
    assign followed_done = from_decoder ? read_1_done_r : read_2_done_r;
    assign followed_next = from_decoder ? read_1_next_r : read_2_next_r;
    assign followed_bad = from_decoder ? flip_double : read_2_double_r;
    assign followed_single = from_decoder ? flip_single : read_2_single_r;
    assign pf_follow[g] = i_pf_follow[g] && follow_legal;
    assign pf_entry[g] = i_pf_entry[g];
    assign pf_valid[g] = i_pf_valid[g] &&
        (pf_follow[g] ? (!followed_done || written_r[followed_next]) : written_r[i_pf_entry[g]]);
    assign wk_valid[g] = i_wk_valid[g] && written_r[i_wk_entry[g]];
    assign pf_expect[g] = i_pf_expect[g] && read_2_done_r && read_2_prefetch_r;

    // Shape the ops
    // An append to an open sublist is offered only below the group size.
    assign slot_list = list_r[i_op_seq[g]];
    assign op_valid[g] = i_op_valid[g] && (i_op_decide[g] || !live_r[i_op_seq[g]] ||
                                           (slot_list.count < COUNT_W'(GROUP_ENTRIES)));
    assign op[g].is_decide = i_op_decide[g];
    assign op[g].seq = i_op_seq[g];
    assign op[g].entry = i_op_entry[g];
    assign append = op_valid[g] && !i_op_decide[g];
    assign decide = op_valid[g] && i_op_decide[g];

    // Pick flips of at most two bits
    assign flip[g] = ($countones(i_flip[g]) <= 2) ? i_flip[g] : '0;
    assign flip_single = ($countones(flip[g]) == 1);
    assign flip_double = ($countones(flip[g]) == 2);
    assign code_in[g] = u_bucket.g_group[g].u_group.lnk_rsp_code ^ flip[g];

    // Decide which read is performed
    // A follow is performed only when the read it follows was performed and
    // its response is not uncorrectable.
    assign pf_take = pf_valid[g] && pf_grant[g];
    assign wk_take = wk_valid[g] && wk_grant[g];
    assign follow_take = pf_take && pf_follow[g];
    assign read_done = wk_take || (pf_take && (!pf_follow[g] || (followed_done && !followed_bad)));
    assign read_entry = wk_take ? i_wk_entry[g] : (pf_follow[g] ? followed_next : pf_entry[g]);

    // Track reads and responses
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_1_prefetch_r <= 1'b0;
        read_1_done_r     <= 1'b0;
        read_2_prefetch_r <= 1'b0;
        read_2_done_r     <= 1'b0;
        read_2_single_r   <= 1'b0;
        read_2_double_r   <= 1'b0;
        count_single_r    <= 1'b0;
        count_double_r    <= 1'b0;
        count_walk_r      <= 1'b0;
        contest_r         <= 1'b0;
        contest_pf_r      <= 1'b0;
        bad_seen_r        <= 1'b0;
        counted_seen_r    <= 1'b0;
      end else begin
        read_1_prefetch_r <= pf_take;
        read_1_done_r     <= read_done;
        read_2_prefetch_r <= read_1_prefetch_r;
        read_2_done_r     <= read_1_done_r;
        read_2_single_r   <= read_1_done_r && flip_single;
        read_2_double_r   <= read_1_done_r && flip_double;
        count_single_r    <= read_2_done_r && read_2_single_r &&
            (!read_2_prefetch_r || pf_expect[g]);
        count_double_r    <= read_2_done_r && read_2_double_r &&
            (!read_2_prefetch_r || pf_expect[g]);
        count_walk_r      <= read_2_done_r && !read_2_prefetch_r;
        contest_r         <= pf_valid[g] && wk_valid[g];
        contest_pf_r      <= pf_grant[g];
        if (read_2_done_r && read_2_double_r) begin
          bad_seen_r <= 1'b1;
        end
        if (count_double_r) begin
          counted_seen_r <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      read_1_entry_r <= read_entry;
      read_1_next_r  <= link_r[read_entry];
      read_2_entry_r <= read_1_entry_r;
      read_2_next_r  <= read_1_next_r;
      count_entry_r  <= read_2_entry_r;
      if (read_2_done_r && read_2_double_r) begin
        bad_entry_r <= read_2_entry_r;
      end
      if (count_double_r) begin
        counted_entry_r <= count_entry_r;
      end
    end

    // Keep the link words
    // A splice write is taken when it is offered with o_sw_ready high, and
    // the link write of an append to an open sublist a cycle after its op.
    // Each is seen by the reads of the cycles after it is taken.
    assign splice_take = i_sw_valid[g] && sw_ready[g];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        written_r <= '0;
        link_wr_r <= 1'b0;
      end else begin
        link_wr_r <= append && live_r[i_op_seq[g]];
        if (splice_take) begin
          written_r[i_sw_entry[g]] <= 1'b1;
        end
        if (link_wr_r) begin
          written_r[link_wr_entry_r] <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      link_wr_entry_r <= slot_list.tail;
      link_wr_next_r  <= i_op_entry[g];
      if (splice_take) begin
        link_r[i_sw_entry[g]] <= i_sw_next[g];
      end
      if (link_wr_r) begin
        link_r[link_wr_entry_r] <= link_wr_next_r;
      end
    end

    // Keep the directory
    always_comb begin
      dec_word.seq = i_op_seq[g];
      dec_word.list = live_r[i_op_seq[g]] ? slot_list : '0;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        live_r     <= '0;
        append_1_r <= 1'b0;
        dec_1_r    <= 1'b0;
        dec_2_r    <= 1'b0;
      end else begin
        append_1_r <= append;
        dec_1_r    <= decide;
        dec_2_r    <= dec_1_r;
        if (append) begin
          live_r[i_op_seq[g]] <= 1'b1;
        end else if (decide) begin
          live_r[i_op_seq[g]] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (append) begin
        list_r[i_op_seq[g]].head <= live_r[i_op_seq[g]] ? slot_list.head : i_op_entry[g];
        list_r[i_op_seq[g]].tail <= i_op_entry[g];
        list_r[i_op_seq[g]].count <= live_r[i_op_seq[g]] ? slot_list.count + 1'b1 :
            COUNT_W'(1);
      end
      dec_word_1_r <= dec_word;
      dec_word_2_r <= dec_word_1_r;
    end

    // Compare the bucket with the model
    assign ram_read = u_bucket.g_group[g].u_group.u_link_ram.i_rd_en;
    assign ram_entry = u_bucket.g_group[g].u_group.u_link_ram.i_rd_addr;
    assign response_good = read_2_done_r && !read_2_double_r;

    assign ok_grant[g] = !(pf_grant[g] && wk_grant[g]) && (!pf_grant[g] || pf_valid[g]) &&
        (!wk_grant[g] || wk_valid[g]) && (!(pf_valid[g] || wk_valid[g]) || pf_grant[g] ||
                                          wk_grant[g]);
    assign ok_alternate[g] = !(contest_r && pf_valid[g] && wk_valid[g]) ||
        (pf_grant[g] != contest_pf_r);
    assign ok_read[g] = (ram_read == read_done) && (!read_done || (ram_entry == read_entry));
    assign ok_drop[g] = !(follow_take && !(followed_done && !followed_bad)) || !ram_read;
    assign ok_response[g] = (lnk_single[g] == (read_2_done_r && read_2_single_r)) &&
        (lnk_double[g] == (read_2_done_r && read_2_double_r)) &&
        (!response_good || (lnk_next[g] == read_2_next_r));
    assign ok_count[g] = (corrected[g] == count_single_r) && (uncorrectable[g] == count_double_r);
    assign ok_decide[g] = (dec_valid[g] == dec_2_r) &&
        (!dec_2_r || ((dec[g].seq == dec_word_2_r.seq) &&
                      (dec[g].list.count == dec_word_2_r.list.count) &&
                      ((dec_word_2_r.list.count == '0) ||
                       ((dec[g].list.head == dec_word_2_r.list.head) &&
                        (dec[g].list.tail == dec_word_2_r.list.tail)))));
    assign ok_splice[g] = (sw_ready[g] == !append_1_r);

    // Mark the states to cover
    assign drop_decoder[g] = follow_take && from_decoder && read_1_done_r && flip_double;
    assign drop_register[g] = follow_take && !from_decoder && read_2_done_r && read_2_double_r;
    assign drop_behind[g] = follow_take && !followed_done;
    assign count_prefetch[g] = uncorrectable[g] && !count_walk_r;
    assign count_walk[g] = uncorrectable[g] && count_walk_r;
    assign not_awaited[g] = read_2_done_r && read_2_double_r && read_2_prefetch_r && !pf_expect[g];
    assign corrected_follow[g] = follow_take && followed_done && followed_single;
    assign reread_clean[g] = bad_seen_r && response_good && (read_2_entry_r == bad_entry_r);
    assign count_again[g] = counted_seen_r && uncorrectable[g] &&
        (count_entry_r == counted_entry_r);
    assign follow_after[g] = bad_seen_r && follow_take && read_done;
    assign decide_after[g] = bad_seen_r && dec_valid[g] && (dec[g].list.count >= COUNT_W'(2));
  end

  // Unit under proof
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
      .i_wk_valid     (wk_valid),
      .i_wk_entry     (i_wk_entry),
      .o_wk_grant     (wk_grant),
      .o_lnk_next     (lnk_next),
      .o_lnk_single   (lnk_single),
      .o_lnk_double   (lnk_double),
      .i_pf_expect    (pf_expect),
      .i_sw_valid     (i_sw_valid),
      .i_sw_entry     (i_sw_entry),
      .i_sw_next      (i_sw_next),
      .o_sw_ready     (sw_ready),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable)
  );

  // Inject at the decoder input
  // The proof rewires the input of each u_link_dec to code_in in the Yosys
  // script of bucket.sby, because read_slang has no force. Simulation forces
  // the same net.
`ifndef FORMAL
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_inject
    initial force u_bucket.g_group[g].u_group.u_link_dec.i_code = code_in[g];
  end
`endif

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

`ifdef CHECK_ERROR
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (&ok_drop);
      assert (&ok_grant);
      assert (&ok_alternate);
      assert (&ok_read);
      assert (&ok_response);
      assert (&ok_count);
      assert (&ok_decide);
      assert (&ok_splice);
    end
  end
`endif

`ifdef CHECK_COVERS
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_drop_decoder : cover (|drop_decoder);
      f_drop_register : cover (|drop_register);
      f_drop_behind : cover (|drop_behind);
      f_count_prefetch : cover (|count_prefetch);
      f_count_walk : cover (|count_walk);
      f_not_awaited : cover (|not_awaited);
      f_corrected_follow : cover (|corrected_follow);
      f_reread_clean : cover (|reread_clean);
      f_count_again : cover (|count_again);
      f_follow_after : cover (|follow_after);
      f_decide_after : cover (|decide_after);
    end
  end
`endif

`else
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_check
    a_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_grant[g])
    else $error("tgr_formal_bucket: link read grants of group %0d break the channel rule", g);

    a_alternate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_alternate[g])
    else $error("tgr_formal_bucket: contested grants of group %0d do not alternate", g);

    a_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_read[g])
    else $error("tgr_formal_bucket: link RAM read of group %0d differs from the model", g);

    a_drop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_drop[g])
    else $error("tgr_formal_bucket: follow of a bad or dropped read performed in group %0d", g);

    a_response :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_response[g])
    else $error("tgr_formal_bucket: link response of group %0d differs from the model", g);

    a_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_count[g])
    else $error("tgr_formal_bucket: error count of group %0d differs from the model", g);

    a_decide :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_decide[g])
    else $error("tgr_formal_bucket: decide result of group %0d differs from the model", g);

    a_splice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_splice[g])
    else $error("tgr_formal_bucket: splice ready of group %0d differs from the model", g);

    c_drop_decoder :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_decoder[g]);

    c_drop_register :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_register[g]);

    c_drop_behind :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_behind[g]);

    c_count_prefetch :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) count_prefetch[g]);

    c_count_walk :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) count_walk[g]);

    c_not_awaited :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) not_awaited[g]);

    c_corrected_follow :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) corrected_follow[g]);

    c_reread_clean :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) reread_clean[g]);

    c_count_again :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) count_again[g]);

    c_follow_after :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) follow_after[g]);

    c_decide_after :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) decide_after[g]);
  end
`endif

endmodule
