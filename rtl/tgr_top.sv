// Tangara-ROC instance top

module tgr_top
  import tgr_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_presetn,
    input  logic [NUM_PORTS-1:0] i_cg_valid,
    output logic [NUM_PORTS-1:0] o_cg_ready,
    input  rec_t                 i_cg_record [NUM_PORTS],
    input  logic                 i_fc_strobe,
    input  logic [          2:0] i_fc_cmd,
    input  logic [    TAG_W-1:0] i_fc_tag,
    input  logic                 i_psel,
    input  logic                 i_penable,
    input  logic                 i_pwrite,
    input  logic [         11:0] i_paddr,
    input  logic [         31:0] i_pwdata,
    input  logic [          3:0] i_pstrb,
    input  logic [          2:0] i_pprot,
    output logic                 o_pready,
    output logic [         31:0] o_prdata,
    output logic                 o_pslverr,
    output logic                 o_lane_valid,
    output logic [         65:0] o_lane_block,
    input  logic                 i_lane_ready,
    input  logic                 i_lane_raw,
    output logic                 o_lane_raw
);

  // Crossing state
  logic                                          sync;
  logic         [        SEQ_W-1:0]              seq;
  logic         [       BCID_W-1:0]              bcid;
  logic         [        SEQ_W-1:0]              open_span;
  epoch_t                                        epoch               [    EPOCHS];

  // Close channel
  logic                                          close_valid;
  logic         [        SEQ_W-1:0]              close_seq;
  logic         [       REFS_W-1:0]              close_refs;
  logic         [       HELD_W-1:0]              close_row;
  logic                                          ingress_close_ready;
  logic                                          expire_close_ready;
  logic                                          close_ready;
  logic                                          close_take;

  // Group streams
  logic         [   NUM_GROUPS-1:0]              stream_valid;
  stream_item_t                                  stream_item         [NUM_GROUPS];
  logic         [   NUM_GROUPS-1:0]              stream_ready;
  logic         [      COUNT_W-1:0]              free_count          [NUM_GROUPS];
  logic         [              3:0]              late_count;
  logic         [              2:0]              nofree_count;

  // Bucket operations
  logic         [   NUM_GROUPS-1:0]              op_valid;
  bucket_op_t   [   NUM_GROUPS-1:0]              op;

  // Link reads and writes
  logic         [   NUM_GROUPS-1:0]              pf_valid;
  logic         [   NUM_GROUPS-1:0][ENTRY_W-1:0] pf_entry;
  logic         [   NUM_GROUPS-1:0]              pf_follow;
  logic         [   NUM_GROUPS-1:0]              pf_grant;
  logic         [   NUM_GROUPS-1:0]              wk_valid;
  logic         [   NUM_GROUPS-1:0][ENTRY_W-1:0] wk_entry;
  logic         [   NUM_GROUPS-1:0]              wk_grant;
  logic         [   NUM_GROUPS-1:0][ENTRY_W-1:0] lnk_next;
  logic         [   NUM_GROUPS-1:0]              lnk_single;
  logic         [   NUM_GROUPS-1:0]              lnk_double;
  logic         [   NUM_GROUPS-1:0]              pf_expect;
  logic         [   NUM_GROUPS-1:0]              sw_valid;
  logic         [   NUM_GROUPS-1:0][ENTRY_W-1:0] sw_entry;
  logic         [   NUM_GROUPS-1:0][ENTRY_W-1:0] sw_next;
  logic         [   NUM_GROUPS-1:0]              sw_ready;
  logic         [   NUM_GROUPS-1:0]              corrected;
  logic         [   NUM_GROUPS-1:0]              uncorrectable;

  // Decide results and splices
  logic         [   NUM_GROUPS-1:0]              dec_valid;
  decide_t      [   NUM_GROUPS-1:0]              dec;
  logic         [   NUM_GROUPS-1:0]              spl_valid;
  list_t        [   NUM_GROUPS-1:0]              spl_list;
  logic         [   NUM_GROUPS-1:0]              spl_ready;

  // Walk data reads
  logic         [   NUM_GROUPS-1:0]              rd_valid;
  logic         [      ENTRY_W-1:0]              rd_entry            [NUM_GROUPS];
  logic         [   NUM_GROUPS-1:0]              rd_grant;
  hit_t                                          rd_data             [NUM_GROUPS];

  // Alloc status
  logic         [   NUM_GROUPS-1:0]              drop;
  logic         [      COUNT_W-1:0]              alloc_leak          [NUM_GROUPS];
  logic                                          flist_error;

  // Expire to trigger and walk
  logic                                          done_valid;
  logic         [        SEQ_W-1:0]              done_seq;
  logic                                          row_free_valid;
  logic         [       HELD_W-1:0]              row_free;
  logic                                          hr_valid;
  logic         [       HELD_W-1:0]              hr_row;
  logic                                          hr_grant;
  held_t        [   NUM_GROUPS-1:0]              hr_data;
  logic                                          wmsg_valid;
  walk_msg_t                                     wmsg;
  logic                                          wmsg_ready;
  logic         [      COUNT_W+1:0]              expire_leak;

  // Trigger to walk and event builder
  logic                                          wd_valid;
  walk_desc_t                                    wd;
  logic                                          wd_ready;
  logic                                          ev_valid;
  event_desc_t                                   ev;
  logic                                          ev_ready;
  logic                                          served_done;
  logic                                          trig_lost;
  logic                                          skipped;
  logic [1:0]                                    scrub;

  // Walk to event builder
  logic                                          start_valid;
  logic                                          hit_valid;
  walk_hit_t                                     hit;
  logic                                          end_valid;
  logic         [       WALK_W-1:0]              end_slot;
  logic                                          end_truncated;
  logic                                          end_corrected;
  logic         [GATED_COUNT_W-1:0]              gated_count;
  logic         [    NUM_WALKS-1:0]              credit;
  logic                                          release_valid;
  logic         [       WALK_W-1:0]              release_slot;

  // Output path
  logic                                          item_valid;
  evb_item_t                                     item;
  logic                                          item_ready;
  logic                                          event_sent;
  logic                                          truncated;
  logic                                          word_valid;
  lane_word_t                                    word;
  logic                                          word_ready;
  logic                                          prbs_active;
  logic                                          block_tick;

  // Register file
  config_t                                       cfg;
  counter_inc_t                                  inc;
  logic                                          svc_valid;
  service_t                                      svc;
  logic                                          svc_ready;

  // Per-group views for units with unpacked ports
  logic                                          a_stream_valid      [NUM_GROUPS];
  logic                                          a_stream_ready      [NUM_GROUPS];
  logic                                          a_op_valid          [NUM_GROUPS];
  bucket_op_t                                    a_op                [NUM_GROUPS];
  logic                                          a_pf_valid          [NUM_GROUPS];
  logic         [      ENTRY_W-1:0]              a_pf_entry          [NUM_GROUPS];
  logic                                          a_pf_follow         [NUM_GROUPS];
  logic                                          a_pf_grant          [NUM_GROUPS];
  logic         [      ENTRY_W-1:0]              a_lnk_next          [NUM_GROUPS];
  logic                                          a_lnk_double        [NUM_GROUPS];
  logic                                          a_pf_expect         [NUM_GROUPS];
  logic                                          a_sw_valid          [NUM_GROUPS];
  logic         [      ENTRY_W-1:0]              a_sw_entry          [NUM_GROUPS];
  logic         [      ENTRY_W-1:0]              a_sw_next           [NUM_GROUPS];
  logic                                          a_sw_ready          [NUM_GROUPS];
  logic                                          a_spl_valid         [NUM_GROUPS];
  list_t                                         a_spl_list          [NUM_GROUPS];
  logic                                          a_spl_ready         [NUM_GROUPS];
  logic                                          a_rd_valid          [NUM_GROUPS];
  logic                                          a_rd_grant          [NUM_GROUPS];
  logic                                          a_drop              [NUM_GROUPS];
  logic         [      ENTRY_W-1:0]              w_wk_entry          [NUM_GROUPS];
  held_t                                         w_hr_data           [NUM_GROUPS];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_view
    assign a_stream_valid[g] = stream_valid[g];
    assign stream_ready[g]   = a_stream_ready[g];
    assign op_valid[g]       = a_op_valid[g];
    assign op[g]             = a_op[g];
    assign pf_valid[g]       = a_pf_valid[g];
    assign pf_entry[g]       = a_pf_entry[g];
    assign pf_follow[g]      = a_pf_follow[g];
    assign a_pf_grant[g]     = pf_grant[g];
    assign a_lnk_next[g]     = lnk_next[g];
    assign a_lnk_double[g]   = lnk_double[g];
    assign pf_expect[g]      = a_pf_expect[g];
    assign sw_valid[g]       = a_sw_valid[g];
    assign sw_entry[g]       = a_sw_entry[g];
    assign sw_next[g]        = a_sw_next[g];
    assign a_sw_ready[g]     = sw_ready[g];
    assign a_spl_valid[g]    = spl_valid[g];
    assign a_spl_list[g]     = spl_list[g];
    assign spl_ready[g]      = a_spl_ready[g];
    assign a_rd_valid[g]     = rd_valid[g];
    assign rd_grant[g]       = a_rd_grant[g];
    assign drop[g]           = a_drop[g];
    assign wk_entry[g]       = w_wk_entry[g];
    assign w_hr_data[g]      = hr_data[g];
  end

  // Join the close channel
  assign close_ready = ingress_close_ready & expire_close_ready;
  assign close_take  = close_valid & close_ready;

  tgr_ingress u_ingress (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cg_valid    (i_cg_valid),
      .o_cg_ready    (o_cg_ready),
      .i_cg_record   (i_cg_record),
      .i_sync        (sync),
      .i_seq         (seq),
      .i_open_span   (open_span),
      .i_epoch       (epoch),
      .i_close_seq   (close_seq),
      .i_close_take  (close_take),
      .o_close_ready (ingress_close_ready),
      .o_stream_valid(stream_valid),
      .o_stream_item (stream_item),
      .i_stream_ready(stream_ready),
      .i_free_count  (free_count),
      .o_late_count  (late_count),
      .o_nofree_count(nofree_count)
  );

  tgr_alloc u_alloc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stream_valid(a_stream_valid),
      .i_stream_item (stream_item),
      .o_stream_ready(a_stream_ready),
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
      .i_rd_entry    (rd_entry),
      .o_rd_grant    (a_rd_grant),
      .o_rd_data     (rd_data),
      .o_drop        (a_drop),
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
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_close_take    (close_take),
      .i_close_seq     (close_seq),
      .i_close_refs    (close_refs),
      .i_close_row     (close_row),
      .o_close_ready   (expire_close_ready),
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

  tgr_trig u_trig (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fc_strobe     (i_fc_strobe),
      .i_fc_cmd        (i_fc_cmd),
      .i_fc_tag        (i_fc_tag),
      .i_cfg           (cfg),
      .o_sync          (sync),
      .o_seq           (seq),
      .o_bcid          (bcid),
      .o_open_span     (open_span),
      .o_epoch         (epoch),
      .o_close_valid   (close_valid),
      .o_close_seq     (close_seq),
      .o_close_refs    (close_refs),
      .o_close_row     (close_row),
      .i_close_ready   (close_ready),
      .i_done_valid    (done_valid),
      .i_done_seq      (done_seq),
      .i_row_free_valid(row_free_valid),
      .i_row_free      (row_free),
      .o_wd_valid      (wd_valid),
      .o_wd            (wd),
      .i_wd_ready      (wd_ready),
      .o_ev_valid      (ev_valid),
      .o_ev            (ev),
      .i_ev_ready      (ev_ready),
      .i_served_done   (served_done),
      .o_trig_lost     (trig_lost),
      .o_skipped       (skipped),
      .o_scrub         (scrub)
  );

  tgr_walk u_walk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wd_valid     (wd_valid),
      .i_wd           (wd),
      .o_wd_ready     (wd_ready),
      .o_hr_valid     (hr_valid),
      .o_hr_row       (hr_row),
      .i_hr_grant     (hr_grant),
      .i_hr_data      (w_hr_data),
      .o_wk_valid     (wk_valid),
      .o_wk_entry     (w_wk_entry),
      .i_wk_grant     (wk_grant),
      .i_lnk_next     (a_lnk_next),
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
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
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
      .o_truncated    (truncated)
  );

  tgr_enc u_enc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_item_valid(item_valid),
      .i_item      (item),
      .o_item_ready(item_ready),
      .o_word_valid(word_valid),
      .o_word      (word),
      .i_word_ready(word_ready)
  );

  tgr_lane u_lane (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_word_valid (word_valid),
      .i_word       (word),
      .o_word_ready (word_ready),
      .i_prbs       (cfg.prbs),
      .i_raw        (i_lane_raw),
      .i_svc_valid  (svc_valid),
      .i_svc        (svc),
      .o_svc_ready  (svc_ready),
      .o_lane_valid (o_lane_valid),
      .o_lane_block (o_lane_block),
      .i_lane_ready (i_lane_ready),
      .o_prbs_active(prbs_active),
      .o_raw_active (o_lane_raw),
      .o_block_tick (block_tick)
  );

  // Sum the counter increments
  always_comb begin
    logic [COUNT_W+1:0] leak_sum;

    leak_sum = expire_leak;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      leak_sum = leak_sum + (COUNT_W + 2)'(alloc_leak[g]);
    end

    inc               = '0;
    inc.lost_hits     = 5'(late_count) + 5'(nofree_count) + 5'($countones(drop));
    inc.late_hits     = late_count;
    inc.trig_lost     = trig_lost;
    inc.skipped       = skipped;
    inc.event_sent    = event_sent;
    inc.corrected     = 3'($countones(corrected));
    inc.uncorrectable = 3'($countones(uncorrectable));
    inc.leaked        = leak_sum;
    inc.truncated     = truncated;
    inc.scrub         = scrub;
    inc.gated         = gated_count;
  end

  tgr_csr u_csr (
      .i_clk        (i_clk),
      .i_presetn    (i_presetn),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_pready     (o_pready),
      .o_prdata     (o_prdata),
      .o_pslverr    (o_pslverr),
      .o_cfg        (cfg),
      .i_inc        (inc),
      .i_sync       (sync),
      .i_flist_error(flist_error),
      .i_prbs_active(prbs_active),
      .i_raw_active (o_lane_raw),
      .o_svc_valid  (svc_valid),
      .o_svc        (svc),
      .i_svc_ready  (svc_ready),
      .i_block_tick (block_tick)
  );

  // The BCID itself only reaches the header through the trigger unit
  logic unused_bcid;
  assign unused_bcid = ^bcid;

`ifndef SYNTHESIS
  // Port rules during reset
  a_cg_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_cg_ready == '0);

  a_lane_valid_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_lane_valid);

  a_lane_raw_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_lane_raw == i_lane_raw);

  a_pready_reset :
  assert property (@(posedge i_clk) !i_presetn |-> !o_pready);

  // Lane block held while stalled
  a_lane_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lane_valid && !i_lane_ready |=> o_lane_valid && $stable(
      o_lane_block
  ));

  // Close channel held until taken
  a_close_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   close_valid && !close_ready |=> close_valid && $stable(
      close_seq
  ));
`endif

endmodule
