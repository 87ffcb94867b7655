// Bucket of one group

module tgr_bucket_group
  import tgr_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_op_valid,
    input  bucket_op_t               i_op,
    output logic                     o_dec_valid,
    output decide_t                  o_dec,
    input  logic                     i_pf_valid,
    input  logic       [ENTRY_W-1:0] i_pf_entry,
    input  logic                     i_pf_follow,
    output logic                     o_pf_grant,
    input  logic                     i_wk_valid,
    input  logic       [ENTRY_W-1:0] i_wk_entry,
    output logic                     o_wk_grant,
    output logic       [ENTRY_W-1:0] o_lnk_next,
    output logic                     o_lnk_single,
    output logic                     o_lnk_double,
    input  logic                     i_pf_expect,
    input  logic                     i_sw_valid,
    input  logic       [ENTRY_W-1:0] i_sw_entry,
    input  logic       [ENTRY_W-1:0] i_sw_next,
    output logic                     o_sw_ready,
    output logic                     o_corrected,
    output logic                     o_uncorrectable
);

  // The link word is sized from the code rather than LINK_W, because the
  // package fixes six check bits, which only fits the full-size entry.
  localparam int CODE_W = ENTRY_W + parity_bits(ENTRY_W) + 1;
  localparam int LIST_W = $bits(list_t);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Count Hamming parity bits
  function automatic int parity_bits(input int data_w);
    int bits;
    bits = 1;
    while ((1 << bits) < data_w + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  // Issue stage
  logic       [RING_SLOTS-1:0] slot_live_r;
  logic       [RING_SLOTS-1:0] slot_live_nxt;
  logic                        s1_valid_r;
  bucket_op_t                  s1_op_r;
  logic                        s1_live_r;
  logic                        s1_append_r;

  // Update stage
  list_t                       dir_rd_data;
  logic                        cur_live;
  list_t                       cur_list;
  list_t                       new_list;
  logic                        append;
  logic                        decide;
  logic                        link_append;

  // Forward and result registers
  logic                        fwd_valid_r;
  logic       [     SEQ_W-1:0] fwd_seq_r;
  logic                        fwd_live_r;
  list_t                       fwd_list_r;
  logic                        dec_valid_r;
  decide_t                     dec_r;

  // Link RAM ports
  logic                        lnk_wr_en;
  logic       [   ENTRY_W-1:0] lnk_wr_addr;
  logic       [   ENTRY_W-1:0] lnk_wr_next;
  logic       [    CODE_W-1:0] lnk_wr_code;
  logic                        lnk_rd_en;
  logic                        follow_read;
  logic       [   ENTRY_W-1:0] follow_next;
  logic                        pf_read;
  logic       [   ENTRY_W-1:0] pf_addr;
  logic       [   ENTRY_W-1:0] lnk_rd_addr;
  logic       [    CODE_W-1:0] lnk_rd_code;
  logic       [    CODE_W-1:0] lnk_rsp_code;
  logic                        wr_en_r;
  logic       [   ENTRY_W-1:0] wr_addr_r;
  logic       [    CODE_W-1:0] wr_code_r;
  logic                        fwd_r;
  logic       [    CODE_W-1:0] fwd_code_r;
  logic                        splice_take;
  logic                        prio_walk_r;
  logic                        rsp_valid_r;
  logic                        rsp_prefetch_r;
  logic       [   ENTRY_W-1:0] dec_next;
  logic                        dec_single;
  logic                        dec_double;

  // Response registers
  logic                        lnk_valid_r;
  logic                        lnk_prefetch_r;
  logic       [   ENTRY_W-1:0] lnk_next_r;
  logic                        lnk_single_r;
  logic                        lnk_double_r;
  logic                        rsp_counted;
  logic                        corrected_r;
  logic                        uncorrectable_r;

  // Read directory slot
  tgr_ram_1r1w #(
      .DEPTH(RING_SLOTS),
      .WIDTH(LIST_W)
  ) u_dir_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_op_valid),
      .i_rd_addr(i_op.seq),
      .o_rd_data(dir_rd_data),
      .i_wr_en  (append),
      .i_wr_addr(s1_op_r.seq),
      .i_wr_data(new_list)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      s1_append_r <= 1'b0;
    end else begin
      s1_valid_r  <= i_op_valid;
      s1_append_r <= i_op_valid && !i_op.is_decide;
    end
  end

  // Sample slot flag with the read
  // The flag is read in the same cycle as the RAM, so both miss the write of
  // the op ahead and the forward below covers them together.
  always_ff @(posedge i_clk) begin
    s1_op_r   <= i_op;
    s1_live_r <= slot_live_r[i_op.seq];
  end

  // Pick current list
  always_comb begin
    if (fwd_valid_r && (fwd_seq_r == s1_op_r.seq)) begin
      cur_live = fwd_live_r;
      cur_list = fwd_list_r;
    end else begin
      cur_live = s1_live_r;
      cur_list = dir_rd_data;
    end
  end

  assign append      = s1_valid_r && !s1_op_r.is_decide;
  assign decide      = s1_valid_r && s1_op_r.is_decide;
  assign link_append = append && cur_live;

  // Apply append
  always_comb begin
    new_list.head  = cur_live ? cur_list.head : s1_op_r.entry;
    new_list.tail  = s1_op_r.entry;
    new_list.count = cur_live ? cur_list.count + 1'b1 : COUNT_W'(1);
  end

  // Track live slots
  always_comb begin
    slot_live_nxt = slot_live_r;
    if (append) begin
      slot_live_nxt[s1_op_r.seq] = 1'b1;
    end else if (decide) begin
      slot_live_nxt[s1_op_r.seq] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_live_r <= '0;
    end else begin
      slot_live_r <= slot_live_nxt;
    end
  end

  // Keep result for the next op
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= 1'b0;
    end else begin
      fwd_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fwd_seq_r  <= s1_op_r.seq;
    fwd_live_r <= append;
    fwd_list_r <= new_list;
  end

  // Return decide result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
    end else begin
      dec_valid_r <= decide;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide) begin
      dec_r.seq  <= s1_op_r.seq;
      dec_r.list <= cur_live ? cur_list : '0;
    end
  end

  assign o_dec_valid = dec_valid_r;
  assign o_dec       = dec_r;

  // Share link write port
  // The splice is refused for any append in the update stage, even one that
  // writes no link, so that the ready comes straight from a flop.
  assign o_sw_ready  = !s1_append_r;
  assign splice_take = i_sw_valid && o_sw_ready;
  assign lnk_wr_en   = link_append || splice_take;
  assign lnk_wr_addr = s1_append_r ? cur_list.tail : i_sw_entry;
  assign lnk_wr_next = s1_append_r ? s1_op_r.entry : i_sw_next;

  tgr_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_link_enc (
      .i_data(lnk_wr_next),
      .o_code(lnk_wr_code)
  );

  // Register the link write
  // The write reaches the RAM a cycle after it is taken, to keep the directory
  // forwarding and the encoder off the macro pins. A read of that word in the
  // cycle the write lands is answered from the write register instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
      fwd_r   <= 1'b0;
    end else begin
      wr_en_r <= lnk_wr_en;
      fwd_r   <= lnk_rd_en && wr_en_r && (lnk_rd_addr == wr_addr_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (lnk_wr_en) begin
      wr_addr_r <= lnk_wr_addr;
      wr_code_r <= lnk_wr_code;
    end
    fwd_code_r <= wr_code_r;
  end

  // Share link read port
  // A prefetch read follows the latest prefetch response. When that read was
  // granted in the previous cycle, the pointer is taken from the decoder, a
  // cycle before it leaves on o_lnk_next, so the loop from the RAM output
  // back to its address stays inside this unit. When the walk took the
  // previous cycle, the pointer is taken from the response register. The
  // follow is granted even when that pointer is bad or was never read, and
  // only its read enable is dropped, which keeps the grant off the decoder.
  assign o_pf_grant = i_pf_valid && (!i_wk_valid || !prio_walk_r);
  assign o_wk_grant = i_wk_valid && (!i_pf_valid || prio_walk_r);
  assign follow_read = rsp_prefetch_r ? (rsp_valid_r && !dec_double) :
      (lnk_prefetch_r && !lnk_double_r);
  assign follow_next = rsp_prefetch_r ? dec_next : lnk_next_r;
  assign pf_read = o_pf_grant && (!i_pf_follow || follow_read);
  assign lnk_rd_en = pf_read || o_wk_grant;
  assign pf_addr = i_pf_follow ? follow_next : i_pf_entry;
  assign lnk_rd_addr = o_pf_grant ? pf_addr : i_wk_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_walk_r    <= 1'b0;
      rsp_valid_r    <= 1'b0;
      rsp_prefetch_r <= 1'b0;
    end else begin
      rsp_valid_r    <= lnk_rd_en;
      rsp_prefetch_r <= o_pf_grant;
      if (o_pf_grant) begin
        prio_walk_r <= 1'b1;
      end else if (o_wk_grant) begin
        prio_walk_r <= 1'b0;
      end
    end
  end

  tgr_ram_1r1w #(
      .DEPTH(GROUP_ENTRIES),
      .WIDTH(CODE_W)
  ) u_link_ram (
      .i_clk    (i_clk),
      .i_rd_en  (lnk_rd_en),
      .i_rd_addr(lnk_rd_addr),
      .o_rd_data(lnk_rd_code),
      .i_wr_en  (wr_en_r),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(wr_code_r)
  );

  // Check and correct response
  assign lnk_rsp_code = fwd_r ? fwd_code_r : lnk_rd_code;

  tgr_secded_dec #(
      .DATA_W(ENTRY_W)
  ) u_link_dec (
      .i_code  (lnk_rsp_code),
      .o_data  (dec_next),
      .o_single(dec_single),
      .o_double(dec_double)
  );

  // Register the response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lnk_valid_r    <= 1'b0;
      lnk_prefetch_r <= 1'b0;
      lnk_single_r   <= 1'b0;
      lnk_double_r   <= 1'b0;
    end else begin
      lnk_valid_r    <= rsp_valid_r;
      lnk_prefetch_r <= rsp_valid_r && rsp_prefetch_r;
      lnk_single_r   <= rsp_valid_r && dec_single;
      lnk_double_r   <= rsp_valid_r && dec_double;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_valid_r) begin
      lnk_next_r <= dec_next;
    end
  end

  assign o_lnk_next   = lnk_next_r;
  assign o_lnk_single = lnk_single_r;
  assign o_lnk_double = lnk_double_r;

  // Count link errors
  // A prefetch response is counted only when i_pf_expect marks it as awaited,
  // so reads that the allocator squashed stay out of the counts. The pulses
  // are registered so that i_pf_expect does not reach the outputs.
  assign rsp_counted  = !lnk_prefetch_r || i_pf_expect;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corrected_r     <= 1'b0;
      uncorrectable_r <= 1'b0;
    end else begin
      corrected_r     <= o_lnk_single && rsp_counted;
      uncorrectable_r <= o_lnk_double && rsp_counted;
    end
  end

  assign o_corrected     = corrected_r;
  assign o_uncorrectable = uncorrectable_r;

  // Assertions
`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_pf_grant && o_wk_grant))
  else $error("tgr_bucket_group: two link read grants");

  a_alternate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pf_valid && i_wk_valid && o_pf_grant |=>
                   !(i_pf_valid && i_wk_valid) || o_wk_grant)
  else $error("tgr_bucket_group: prefetch granted twice over a waiting walk");

  a_append_link_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   link_append |-> lnk_wr_en && (lnk_wr_addr == cur_list.tail) &&
                   (lnk_wr_next == s1_op_r.entry))
  else $error("tgr_bucket_group: append link write lost");

  a_splice_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   splice_take |-> !link_append && (lnk_wr_addr == i_sw_entry))
  else $error("tgr_bucket_group: splice write collides with an append");

  // Every append of the decided list reached its update stage, and wrote
  // its link there, in an earlier cycle than this result.
  a_decide_after_links :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_valid |-> $past(
      decide
  ) && !$past(
      lnk_wr_en && !splice_take
  ))
  else $error("tgr_bucket_group: decide result ahead of a link write");

  a_live_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s1_valid_r && cur_live |-> (cur_list.count != '0) && (cur_list.count != COUNT_MAX))
  else $error("tgr_bucket_group: live list count out of range");

  a_follow_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pf_valid && i_pf_follow |-> rsp_prefetch_r || $past(
      o_pf_grant, 2
  ))
  else $error("tgr_bucket_group: prefetch read follows no prefetch grant");

  a_follow_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pf_read && i_pf_follow && rsp_prefetch_r |=> lnk_prefetch_r && (o_lnk_next == $past(
      lnk_rd_addr
  )))
  else $error("tgr_bucket_group: followed pointer differs from its response");

  a_follow_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pf_read && i_pf_follow && !rsp_prefetch_r |-> lnk_prefetch_r && (lnk_rd_addr == o_lnk_next))
  else $error("tgr_bucket_group: late follow reads another pointer than the response");

  a_follow_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pf_grant && i_pf_follow && !(rsp_prefetch_r ? rsp_valid_r && !dec_double :
                   lnk_prefetch_r && !lnk_double_r) |-> !lnk_rd_en)
  else $error("tgr_bucket_group: follow of a bad or skipped read performed");

  a_response_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lnk_valid_r |-> $past(lnk_rd_en, 2))
  else $error("tgr_bucket_group: link response not two cycles after its read");

  a_response_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !lnk_valid_r |-> !o_lnk_single && !o_lnk_double)
  else $error("tgr_bucket_group: error flag without a performed read");

  a_expect_prefetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pf_expect |-> lnk_prefetch_r)
  else $error("tgr_bucket_group: expected response of a prefetch read not performed");

  a_response_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid_r |-> !$isunknown(
      lnk_rsp_code
  ))
  else $error("tgr_bucket_group: link word read before it was written");
`endif

endmodule
