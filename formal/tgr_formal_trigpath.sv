// Trigger-path formal harness

module tgr_formal_trigpath
  import tgr_pkg::*;
#(
    parameter int TRAILER_BOUND = 16,
    parameter int FULL_QUEUE_BOUND = 80
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_fc_strobe,
    input logic [           2:0] i_fc_cmd,
    input logic [     TAG_W-1:0] i_fc_tag,
    input logic [           1:0] i_latency,
    input logic [           1:0] i_window,
    input logic [           8:0] i_cal_delay,
    input logic [     TAG_W-1:0] i_cal_tag,
    input logic                  i_send,
    input logic                  i_gate,
    input logic [    TIME_W-1:0] i_gate_start,
    input logic [    TIME_W-1:0] i_gate_length,
    input logic [NUM_GROUPS-1:0] i_spl_ready,
    input logic [NUM_GROUPS-1:0] i_wk_grant,
    input logic [NUM_GROUPS-1:0] i_lnk_single,
    input logic [NUM_GROUPS-1:0] i_lnk_double,
    input logic [NUM_GROUPS-1:0] i_rd_grant,
    input logic                  i_item_ready,
    input logic [           7:0] i_watch
);

  localparam int STROBE_GAP = CROSSING_CYCLES;
  localparam int GAP_W = $clog2(STROBE_GAP + 1);
  localparam int DECIDE_DELAY = 3;
  localparam int NUMBER_W = 8;
  localparam int TIMER_W = $clog2(FULL_QUEUE_BOUND + 2);
  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(STROBE_GAP);
  localparam logic [LOST_W-1:0] LOST_FULL = '1;
  localparam logic [TIMER_W-1:0] TIMER_LAST = TIMER_W'(TRAILER_BOUND);
  localparam logic [TIMER_W-1:0] TIMER_FULL_LAST = TIMER_W'(FULL_QUEUE_BOUND);
  localparam int ROW_CHAINS = NUM_WALKS * WIN_MAX;

  // Fine-time settings a trigger takes
  typedef struct packed {
    logic  send;
    gate_t gate;
  } settings_t;

  // Fast commands and configuration
  logic                            strobe;
  logic        [        GAP_W-1:0] gap_r;
  config_t                         cfg;

  // Close channel
  logic                            close_valid;
  logic        [        SEQ_W-1:0] close_seq;
  logic        [       REFS_W-1:0] close_refs;
  logic        [       HELD_W-1:0] close_row;
  logic                            expire_close_ready;
  logic                            close_ready;
  logic                            close_take;
  logic        [ DECIDE_DELAY-1:0] decide_pipe_r;
  logic        [        SEQ_W-1:0] decide_seq_r       [DECIDE_DELAY];
  logic        [   NUM_GROUPS-1:0] dec_valid;
  decide_t     [   NUM_GROUPS-1:0] dec;
  logic                            done_valid;
  logic        [        SEQ_W-1:0] done_seq;
  logic                            row_free_valid;
  logic        [       HELD_W-1:0] row_free;

  // Splices and link reads of the list path
  logic        [   NUM_GROUPS-1:0] spl_valid;
  list_t       [   NUM_GROUPS-1:0] spl_list;
  logic        [   NUM_GROUPS-1:0] wk_valid;
  logic        [      ENTRY_W-1:0] wk_entry           [  NUM_GROUPS];
  logic        [      ENTRY_W-1:0] lnk_next           [  NUM_GROUPS];
  logic        [   NUM_GROUPS-1:0] rd_valid;
  logic        [      ENTRY_W-1:0] rd_entry           [  NUM_GROUPS];
  hit_t                            rd_data            [  NUM_GROUPS];
  logic        [      COUNT_W+1:0] expire_leak;

  // Held rows and walk messages
  logic                            hr_valid;
  logic        [       HELD_W-1:0] hr_row;
  logic                            hr_grant;
  held_t       [   NUM_GROUPS-1:0] hr_data;
  held_t                           walk_hr_data       [  NUM_GROUPS];
  logic                            wmsg_valid;
  walk_msg_t                       wmsg;
  logic                            wmsg_ready;

  // Dispatch, descriptors and walk progress
  logic                            wd_valid;
  walk_desc_t                      wd;
  logic                            wd_ready;
  logic                            ev_valid;
  event_desc_t                     ev;
  logic                            ev_ready;
  logic                            served_done;
  logic                            trig_lost;
  logic                            trig_skipped;
  logic [1:0]                      scrub;
  logic                            start_valid;
  logic                            hit_valid;
  walk_hit_t                       hit;
  logic                            end_valid;
  logic        [       WALK_W-1:0] end_slot;
  logic                            end_truncated;
  logic                            end_corrected;
  logic        [    NUM_WALKS-1:0] credit;
  logic                            release_valid;
  logic        [       WALK_W-1:0] release_slot;
  logic                            item_valid;
  evb_item_t                       item;
  logic                            event_sent;
  logic                            event_truncated;
  logic        [GATED_COUNT_W-1:0] gated_count;

  // Crossing state, read by the ingress only
  logic                            sync;
  logic        [        SEQ_W-1:0] seq;
  logic        [       BCID_W-1:0] bcid;
  logic        [        SEQ_W-1:0] open_span;
  epoch_t                          epoch              [      EPOCHS];

  // Trigger numbering
  logic                            cmd_trig;
  logic                            cmd_cal;
  logic                            cmd_ecr;
  logic                            cmd_bcr;
  settings_t                       programmed;
  settings_t                       settings_r;
  settings_t                       strobe_settings;
  logic                            cal_armed_r;
  logic        [              8:0] cal_left_r;
  logic        [        TAG_W-1:0] cal_tag_r;
  logic                            cal_fire;
  logic        [       L1ID_W-1:0] l1id_r;
  logic        [     NUMBER_W-1:0] port_count_r;
  logic        [     NUMBER_W-1:0] watch_r;
  logic        [     NUMBER_W-1:0] cal_number;
  logic                            decide;
  logic        [     NUMBER_W-1:0] decide_count_r;
  logic        [     NUMBER_W-1:0] kept_count_r;
  logic        [       LOST_W-1:0] lost_run_r;
  logic                            kept;
  logic        [     NUMBER_W-1:0] header_count_r;
  logic                            header_take;
  logic                            trailer_take;
  logic                            decide_in_order;
  logic                            header_in_order;

  // Trailer timing
  logic                            open_r;
  logic                            steady_r;
  logic        [      TIMER_W-1:0] timer_r;
  logic        [       WALK_W-1:0] timed_slot_r;
  logic        [   ROW_CHAINS-1:0] row_pushed;
  logic        [    NUM_WALKS-1:0] row_waits;
  logic        [    NUM_WALKS-1:0] slot_waited_r;
  logic                            queue_waited;
  logic                            trailer_late;
  logic                            trailer_late_full;

  // Space strobes a crossing apart
  assign strobe = i_fc_strobe && (gap_r == GAP_FULL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= GAP_FULL;
    end else if (strobe) begin
      gap_r <= GAP_W'(1);
    end else if (gap_r != GAP_FULL) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  // Keep the close age inside the small ring
  // LATENCY is 1 to 4 and WINDOW 1 to 4, so the oldest open crossing is at
  // most seven crossings old and fits the 8-crossing ring of TGR_SMALL.
  always_comb begin
    cfg                = '0;
    cfg.latency        = LAT_W'(i_latency) + LAT_W'(1);
    cfg.window         = WIN_W'(i_window) + WIN_W'(1);
    cfg.cal_delay      = (i_cal_delay == '0) ? 9'd1 : i_cal_delay;
    cfg.cal_tag        = i_cal_tag;
    cfg.monitor_period = 16'd1024;
    cfg.fine.send      = i_send;
    cfg.fine.gate      = i_gate;
    cfg.fine.start     = i_gate_start;
    cfg.fine.length    = GATE_W'(i_gate_length) + GATE_W'(1);
  end

  // Return an empty decide result for every close
  // The bucket answers a close a fixed DECIDE_DELAY cycles after it is taken,
  // with an empty list in every group, because no record is ever stored.
  assign close_ready = expire_close_ready;
  assign close_take  = close_valid && close_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decide_pipe_r <= '0;
    end else begin
      decide_pipe_r <= {decide_pipe_r[DECIDE_DELAY-2:0], close_take};
    end
  end

  always_ff @(posedge i_clk) begin
    decide_seq_r[0] <= close_seq;
    for (int i = 1; i < DECIDE_DELAY; i++) begin
      decide_seq_r[i] <= decide_seq_r[i-1];
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_decide
    assign dec_valid[g]    = decide_pipe_r[DECIDE_DELAY-1];
    assign dec[g].seq      = decide_seq_r[DECIDE_DELAY-1];
    assign dec[g].list     = '0;
    assign walk_hr_data[g] = hr_data[g];
    assign lnk_next[g]     = '0;
    assign rd_data[g]      = '0;
  end

  // Units under proof
  tgr_trig u_trig (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fc_strobe     (strobe),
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
      .o_skipped       (trig_skipped),
      .o_scrub         (scrub)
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
      .i_spl_ready     (i_spl_ready),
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

  tgr_walk u_walk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wd_valid     (wd_valid),
      .i_wd           (wd),
      .o_wd_ready     (wd_ready),
      .o_hr_valid     (hr_valid),
      .o_hr_row       (hr_row),
      .i_hr_grant     (hr_grant),
      .i_hr_data      (walk_hr_data),
      .o_wk_valid     (wk_valid),
      .o_wk_entry     (wk_entry),
      .i_wk_grant     (i_wk_grant),
      .i_lnk_next     (lnk_next),
      .i_lnk_single   (i_lnk_single),
      .i_lnk_double   (i_lnk_double),
      .o_rd_valid     (rd_valid),
      .o_rd_entry     (rd_entry),
      .i_rd_grant     (i_rd_grant),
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
      .i_item_ready   (i_item_ready),
      .o_event_sent   (event_sent),
      .o_truncated    (event_truncated)
  );

  // Number triggers at the fast-command port
  // A calibration trigger fires CAL_DELAY strobes after its CAL and is
  // numbered after a TRIG on the same strobe. The L1ID each trigger should
  // carry is counted here from the commands alone.
  assign cmd_trig = strobe && (i_fc_cmd == FC_TRIG);
  assign cmd_cal = strobe && (i_fc_cmd == FC_CAL);
  assign cmd_ecr = strobe && (i_fc_cmd == FC_ECR);
  assign cmd_bcr = strobe && (i_fc_cmd == FC_BCR);
  assign cal_fire = strobe && cal_armed_r && (cal_left_r == 9'd1);
  assign cal_number = port_count_r + NUMBER_W'(cmd_trig);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_armed_r  <= 1'b0;
      cal_left_r   <= '0;
      cal_tag_r    <= '0;
      l1id_r       <= '0;
      port_count_r <= '0;
    end else begin
      if (strobe && cal_armed_r) begin
        cal_left_r <= cal_left_r - 1'b1;
        if (cal_fire) begin
          cal_armed_r <= 1'b0;
        end
      end else if (cmd_cal) begin
        cal_armed_r <= 1'b1;
        cal_left_r  <= cfg.cal_delay;
        cal_tag_r   <= cfg.cal_tag;
      end
      l1id_r <= (cmd_ecr ? '0 : l1id_r) + L1ID_W'(cmd_trig) + L1ID_W'(cal_fire);
      port_count_r <= port_count_r + NUMBER_W'(cmd_trig) + NUMBER_W'(cal_fire);
    end
  end

  // Follow the active fine-time settings
  // A core reset and every BCR strobe load the programmed ones, and every
  // trigger of a strobe takes them after the strobe's own BCR.
  assign programmed.send       = cfg.fine.send;
  assign programmed.gate.on    = cfg.fine.gate;
  assign programmed.gate.start = cfg.fine.start;
  assign programmed.gate.stop  = GATE_W'(cfg.fine.start) + cfg.fine.length;
  assign strobe_settings       = cmd_bcr ? programmed : settings_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_bcr) begin
      settings_r <= programmed;
    end
  end

  // Pick checked triggers
  // The proof records the watched trigger only, which stands for any trigger
  // because the solver picks its number during reset. Simulation records
  // every number.
`ifdef FORMAL
  localparam int RECORDS = 1;
`else
  localparam int RECORDS = 1 << NUMBER_W;
`endif

  logic      [ TAG_W-1:0] port_tag_r     [RECORDS];
  logic      [L1ID_W-1:0] port_l1id_r    [RECORDS];
  logic      [ TAG_W-1:0] kept_tag_r     [RECORDS];
  logic      [L1ID_W-1:0] kept_l1id_r    [RECORDS];
  logic                   kept_skipped_r [RECORDS];
  logic      [LOST_W-1:0] kept_lost_r    [RECORDS];
  settings_t              port_settings_r[RECORDS];
  logic      [       1:0] kept_flags_r   [RECORDS];

  function automatic logic watched(input logic [NUMBER_W-1:0] number);
    return (RECORDS != 1) || (number == watch_r);
  endfunction

  function automatic int slot(input logic [NUMBER_W-1:0] number);
    return (RECORDS == 1) ? 0 : int'(number);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= i_watch;
    end
  end

  // Record triggers at the port
  always_ff @(posedge i_clk) begin
    if (cmd_trig && watched(port_count_r)) begin
      port_tag_r[slot(port_count_r)] <= i_fc_tag;
      port_l1id_r[slot(port_count_r)] <= l1id_r;
      port_settings_r[slot(port_count_r)] <= strobe_settings;
    end
    if (cal_fire && watched(cal_number)) begin
      port_tag_r[slot(cal_number)] <= cal_tag_r;
      port_l1id_r[slot(cal_number)] <= cmd_ecr ? '0 : l1id_r + L1ID_W'(cmd_trig);
      port_settings_r[slot(cal_number)] <= strobe_settings;
    end
  end

  // Compare decisions with port triggers
  // The decision pulse and its fields are read by hierarchical name.
  assign decide = u_trig.decide;
  assign kept = u_trig.served || u_trig.skipped;
  assign decide_in_order = !decide || !watched(
      decide_count_r
  ) || ((decide_count_r != port_count_r) && (u_trig.decide_tag == port_tag_r[slot(
      decide_count_r
  )]) && (u_trig.l1id_r == port_l1id_r[slot(
      decide_count_r
  )]) && ({u_trig.staged_send_r, u_trig.staged_gate_r} == port_settings_r[slot(
      decide_count_r
  )]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decide_count_r <= '0;
      kept_count_r   <= '0;
      lost_run_r     <= '0;
    end else begin
      decide_count_r <= decide_count_r + NUMBER_W'(decide);
      kept_count_r   <= kept_count_r + NUMBER_W'(kept);
      if (kept) begin
        lost_run_r <= '0;
      end else if (u_trig.lost && (lost_run_r != LOST_FULL)) begin
        lost_run_r <= lost_run_r + 1'b1;
      end
    end
  end

  // Record kept decisions
  always_ff @(posedge i_clk) begin
    if (kept && watched(kept_count_r)) begin
      kept_tag_r[slot(kept_count_r)]     <= u_trig.decide_tag;
      kept_l1id_r[slot(kept_count_r)]    <= u_trig.l1id_r;
      kept_skipped_r[slot(kept_count_r)] <= u_trig.skipped;
      kept_lost_r[slot(kept_count_r)]    <= lost_run_r;
      kept_flags_r[slot(kept_count_r)]   <= {u_trig.staged_send_r, u_trig.staged_gate_r.on};
    end
  end

  // Compare headers with kept decisions
  assign header_take = item_valid && i_item_ready && (item.kind == ITEM_HEADER);
  assign trailer_take = item_valid && i_item_ready && (item.kind == ITEM_TRAILER);
  assign header_in_order = !header_take || !watched(
      header_count_r
  ) || ((header_count_r != kept_count_r) && (item.header.tag == kept_tag_r[slot(
      header_count_r
  )]) && (item.header.l1id == kept_l1id_r[slot(
      header_count_r
  )]) && (item.header.skipped == kept_skipped_r[slot(
      header_count_r
  )]) && (item.header.lost == kept_lost_r[slot(
      header_count_r
  )]) && ({item.header.send, item.header.gate} == kept_flags_r[slot(
      header_count_r
  )]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_count_r <= '0;
    end else begin
      header_count_r <= header_count_r + NUMBER_W'(header_take);
    end
  end

  // Relate trigger state to the records
  // These invariants strengthen the order proof for induction and are also
  // checked in simulation. They read the pending triggers and calibration
  // state of tgr_trig, its descriptor queue and output skid, and the output
  // skid of tgr_evb.
  localparam int ITEM_W = $bits(evb_item_t);
  localparam int DESC_PTR_W = $clog2(TQ_DEPTH + SKIP_DEPTH);

  logic        [  NUMBER_W-1:0] probe;
  logic        [  NUMBER_W-1:0] probe_r;
  logic        [  NUMBER_W-1:0] pending;
  settings_t                    pending_settings;
  logic        [  NUMBER_W-1:0] probe_offset;
  logic        [           1:0] skid_state;
  evb_item_t                    skid_main;
  evb_item_t                    skid_spare;
  logic                         main_header;
  logic                         spare_header;
  logic        [  NUMBER_W-1:0] skid_headers;
  logic        [           1:0] ev_state;
  event_desc_t                  ev_main;
  event_desc_t                  ev_spare;
  logic        [  NUMBER_W-1:0] ev_count;
  logic        [  NUMBER_W-1:0] ev_skipped;
  logic        [  NUMBER_W-1:0] queue_offset;
  logic        [  NUMBER_W-1:0] desc_count;
  logic        [DESC_PTR_W-1:0] desc_read;
  logic        [DESC_PTR_W-1:0] desc_write;
  event_desc_t                  desc_probe;
  logic        [  NUMBER_W-1:0] desc_skipped;
  logic        [  NUMBER_W-1:0] events_open;
  logic        [          18:0] order_invariants;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_r <= '0;
    end else begin
      probe_r <= probe_r + 1'b1;
    end
  end

`ifdef FORMAL
  assign probe = watch_r;
`else
  assign probe = header_count_r + probe_r[5:0];
`endif

  assign pending = NUMBER_W'(u_trig.trig_pend_r) + NUMBER_W'(u_trig.cal_pend_r);

  // Pending triggers have their settings staged one cycle after the strobe
  assign pending_settings = u_trig.step_r[1] ? {u_trig.send, u_trig.gate} :
      {u_trig.staged_send_r, u_trig.staged_gate_r};
  assign skid_state = u_evb.u_out.state_r;
  assign skid_main = evb_item_t'(u_evb.u_out.main_r[ITEM_W-1:0]);
  assign skid_spare = evb_item_t'(u_evb.u_out.spare_r[ITEM_W-1:0]);
  assign main_header = (skid_state != 2'd0) && (skid_main.kind == ITEM_HEADER);
  assign spare_header = (skid_state == 2'd2) && (skid_spare.kind == ITEM_HEADER);
  assign skid_headers = NUMBER_W'(main_header) + NUMBER_W'(spare_header);
  assign ev_state = u_trig.u_ev_out.state_r;
  assign ev_main = event_desc_t'(u_trig.u_ev_out.main_r);
  assign ev_spare = event_desc_t'(u_trig.u_ev_out.spare_r);
  assign ev_count = NUMBER_W'(ev_state != 2'd0) + NUMBER_W'(ev_state == 2'd2);
  assign ev_skipped   = NUMBER_W'((ev_state != 2'd0) && ev_main.skipped) +
      NUMBER_W'((ev_state == 2'd2) && ev_spare.skipped);
  assign desc_count = NUMBER_W'(u_trig.u_descriptor.count_r);
  assign desc_read = u_trig.u_descriptor.rd_ptr_r;
  assign desc_write = u_trig.u_descriptor.wr_ptr_r;
  assign probe_offset = probe - header_count_r - skid_headers;
  assign queue_offset = probe_offset - ev_count;
  assign desc_probe = event_desc_t'(u_trig.u_descriptor.mem_r[desc_read+DESC_PTR_W'(queue_offset)]);

  // Count skipped descriptors and served events past the queue
  always_comb begin
    event_desc_t word;
    logic [DESC_PTR_W-1:0] offset;
    desc_skipped = '0;
    for (int i = 0; i < TQ_DEPTH + SKIP_DEPTH; i++) begin
      word   = event_desc_t'(u_trig.u_descriptor.mem_r[i]);
      offset = DESC_PTR_W'(i) - desc_read;
      if ((NUMBER_W'(offset) < desc_count) && word.skipped) begin
        desc_skipped = desc_skipped + 1'b1;
      end
    end
  end

  assign events_open = NUMBER_W'((u_evb.state_r == 2'd1) || (u_evb.state_r == 2'd2)) +
      NUMBER_W'((skid_state != 2'd0) && (skid_main.kind == ITEM_TRAILER) &&
                u_evb.u_out.main_r[ITEM_W+WALK_W]) +
      NUMBER_W'((skid_state == 2'd2) && (skid_spare.kind == ITEM_TRAILER) &&
                u_evb.u_out.spare_r[ITEM_W+WALK_W]) +
      NUMBER_W'(u_evb.served_taken_r);

  function automatic logic header_matches(input event_desc_t header,
                                          input logic [NUMBER_W-1:0] number);
    return (header.tag == kept_tag_r[slot(number)]) && (header.l1id == kept_l1id_r[slot(number)]) &&
        (header.skipped == kept_skipped_r[slot(number)]) &&
        (header.lost == kept_lost_r[slot(number)]) &&
        ({header.send, header.gate} == kept_flags_r[slot(number)]);
  endfunction

  always_comb begin
    // Pending triggers follow the strobe
    order_invariants[0] = (gap_r != '0) && (gap_r <= GAP_FULL) &&
        (u_trig.step_r == {gap_r == GAP_W'(3), gap_r == GAP_W'(2), gap_r == GAP_W'(1)});
    order_invariants[1] = !u_trig.trig_pend_r || (u_trig.step_r[2:1] != '0);
    order_invariants[2] = !u_trig.cal_pend_r || (u_trig.step_r != '0);
    order_invariants[3] = port_count_r - decide_count_r == pending;
    order_invariants[4] = (u_trig.cal_armed_r == cal_armed_r) &&
        (!cal_armed_r || ((u_trig.cal_count_r == cal_left_r) && (u_trig.cal_tag_r == cal_tag_r))) &&
        ({u_trig.send, u_trig.gate} == settings_r);
    order_invariants[5] = l1id_r == u_trig.l1id_r + L1ID_W'(pending);
    order_invariants[6] = !(u_trig.trig_pend_r && (probe == decide_count_r)) ||
        ((port_tag_r[slot(probe)] == u_trig.trig_tag_r) &&
         (port_l1id_r[slot(probe)] == u_trig.l1id_r) &&
         (port_settings_r[slot(probe)] == pending_settings));
    order_invariants[7] = !(u_trig.cal_pend_r &&
                            (probe == decide_count_r + NUMBER_W'(u_trig.trig_pend_r))) ||
        ((port_tag_r[slot(probe)] == u_trig.cal_fire_tag_r) &&
        (port_l1id_r[slot(probe)] == u_trig.l1id_r + L1ID_W'(u_trig.trig_pend_r)) &&
        (port_settings_r[slot(probe)] == pending_settings));

    // Kept decisions wait in the descriptor queue or one of the output skids
    order_invariants[8] = kept_count_r - header_count_r == desc_count + ev_count + skid_headers;
    order_invariants[9] = (skid_state != 2'd3) && (ev_state != 2'd3) &&
        (desc_count <= NUMBER_W'(TQ_DEPTH + SKIP_DEPTH)) &&
        (desc_write == desc_read + DESC_PTR_W'(desc_count));
    order_invariants[10] = lost_run_r == u_trig.lost_since_r;
    order_invariants[11] = (probe_offset < ev_count) || (queue_offset >= desc_count) ||
        header_matches(desc_probe, probe);
    order_invariants[12] = !(main_header && (probe == header_count_r)) ||
        header_matches(skid_main.header, probe);
    order_invariants[13] = !(spare_header && (probe == header_count_r + NUMBER_W'(main_header))) ||
        header_matches(skid_spare.header, probe);

    // Queue room follows from the served and skipped counts
    order_invariants[14] = NUMBER_W'(u_trig.skip_wait_r) == desc_skipped + ev_skipped;
    order_invariants[15] = NUMBER_W'(u_trig.in_flight) ==
        desc_count - desc_skipped + ev_count - ev_skipped + events_open;
    order_invariants[17] = !((ev_state != 2'd0) && (probe == header_count_r + skid_headers)) ||
        header_matches(ev_main, probe);
    order_invariants[18] = !((ev_state == 2'd2) &&
                             (probe == header_count_r + skid_headers + NUMBER_W'(1))) ||
        header_matches(ev_spare, probe);
    order_invariants[16] = (u_trig.skip_wait_r <= SKIP_DEPTH) && (u_trig.in_flight <= TQ_DEPTH);
  end

  // Time the trailer of a served event
  // The timer starts when the encoder takes the header and is abandoned in
  // the first cycle the encoder is not ready.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= 1'b0;
      steady_r     <= 1'b0;
      timer_r      <= '0;
      timed_slot_r <= '0;
    end else begin
      if (header_take && !item.header.skipped) begin
        open_r       <= 1'b1;
        steady_r     <= 1'b1;
        timer_r      <= TIMER_W'(1);
        timed_slot_r <= u_evb.slot_r;
      end else if (trailer_take) begin
        open_r <= 1'b0;
      end else if (open_r) begin
        steady_r <= steady_r && i_item_ready;
        if (timer_r != '1) begin
          timer_r <= timer_r + 1'b1;
        end
      end
    end
  end

  // Note finished rows that wait for the message queue
  // A finished row waits when the queue is full or a row of a lower walk
  // slot takes the free place. The note of a slot is kept until the next
  // walk is dispatched into it.
  always_comb begin
    row_pushed = '0;
    if (u_walk.msg_push && !u_walk.msg_push_data.is_trunc) begin
      row_pushed[u_walk.done_chain] = 1'b1;
    end
    for (int w = 0; w < NUM_WALKS; w++) begin
      row_waits[w] = (u_walk.row_done[w*WIN_MAX+:WIN_MAX] & ~row_pushed[w*WIN_MAX+:WIN_MAX]) != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_waited_r <= '0;
    end else begin
      for (int w = 0; w < NUM_WALKS; w++) begin
        if (wd_valid && wd_ready && (u_walk.dispatch_slot_r == WALK_W'(w))) begin
          slot_waited_r[w] <= 1'b0;
        end else if (row_waits[w]) begin
          slot_waited_r[w] <= 1'b1;
        end
      end
    end
  end

  assign queue_waited = slot_waited_r[timed_slot_r];
  assign trailer_late = open_r && steady_r && (timer_r == TIMER_LAST) && i_item_ready &&
      !trailer_take && !queue_waited;
  assign trailer_late_full = open_r && steady_r && (timer_r == TIMER_FULL_LAST) && i_item_ready &&
      !trailer_take;

  // Relate walk state to the open event
  // These invariants strengthen the trailer proof. With every list empty no
  // engine chain, hit, splice or truncation ever starts, and the walk of the
  // open event is the oldest one whose rows are not all read.
  localparam int ENGINE_CHAINS = NUM_WALKS * WIN_MAX;
  localparam int CHAIN_W = WALK_W + OFFSET_W;
  localparam int MESSAGES = 4;
  localparam int DEC_PTR_W = $clog2(CLOSE_DEPTH);
  localparam int DEC_COUNT_W = $clog2(CLOSE_DEPTH + 1);

  logic [    WALK_W-1:0] open_slot;
  logic                  open_walk;
  logic [NUM_GROUPS-1:0] engine_idle;
  logic [NUM_GROUPS-1:0] lists_empty;
  logic                  queues_empty;
  logic                  trailer_queued;
  logic                  rows_held;
  logic [ NUM_WALKS-1:0] rows_left;
  logic [ NUM_WALKS-1:0] waiting_walk;
  logic [ NUM_WALKS-1:0] walk_sane;
  logic [      WALK_W:0] walks_waiting;
  logic [    WALK_W-1:0] next_slot;
  logic [          15:0] trailer_invariants;

  assign open_slot = u_evb.slot_r;
  assign open_walk = (u_evb.state_r == 2'd1) || (u_evb.state_r == 2'd2);
  assign trailer_queued =
      ((skid_state != 2'd0) && (skid_main.kind == ITEM_TRAILER) &&
       u_evb.u_out.main_r[ITEM_W+WALK_W]) ||
      ((skid_state == 2'd2) && (skid_spare.kind == ITEM_TRAILER) &&
       u_evb.u_out.spare_r[ITEM_W+WALK_W]);

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_idle
    always_comb begin
      held_t                   held_word;
      held_t                   held_read;
      decide_t                 decide_word;
      logic    [DEC_PTR_W-1:0] offset;
      engine_idle[g] = (u_walk.g_engine[g].u_engine.live_r == '0) &&
          (u_walk.g_engine[g].u_engine.busy_r == '0) &&
          (u_walk.g_engine[g].u_engine.u_issue.count_r == '0) &&
          (u_walk.g_engine[g].u_engine.u_trunc.count_r == '0) &&
          (u_walk.g_engine[g].u_engine.u_hits.count_r == '0) &&
          !u_walk.g_engine[g].u_engine.lnk_pend_r && !u_walk.g_engine[g].u_engine.dat_pend_r &&
          (u_expire.g_group[g].u_splice_fifo.count_r == '0) &&
          (u_evb.g_slot[g].u_buffer.count_r == '0);

      // Check the lists a row or a queue can still hand on
      held_read = held_t'(u_expire.g_group[g].u_held_ram.g_flops.rd_data_r);
      lists_empty[g] = (!u_walk.ins_valid_r || (u_walk.ins_data_r[g].list.count == '0)) &&
          (!(u_walk.hr_wait_r || (u_expire.msg_state_r == 3'd3)) ||
           (held_read.list.count == '0)) &&
          ((u_expire.msg_state_r != 3'd4) || (u_expire.release_r[g].count == '0));
      for (int r = 0; r < HELD_ROWS; r++) begin
        held_word = held_t'(u_expire.g_group[g].u_held_ram.g_flops.mem_r[r]);
        if ((u_expire.refs_r[r] != '0) && (held_word.list.count != '0)) begin
          lists_empty[g] = 1'b0;
        end
      end
      for (int i = 0; i < CLOSE_DEPTH; i++) begin
        decide_word = decide_t'(u_expire.g_dec[g].u_dec_fifo.mem_r[i]);
        offset = DEC_PTR_W'(i) - u_expire.g_dec[g].u_dec_fifo.rd_ptr_r;
        if ((DEC_COUNT_W'(offset) < u_expire.g_dec[g].u_dec_fifo.count_r) &&
            (decide_word.list.count != '0)) begin
          lists_empty[g] = 1'b0;
        end
      end
    end
  end

  // Check that rows still to be read are held
  always_comb begin
    logic [HELD_W-1:0] row;
    rows_held = 1'b1;
    for (int w = 0; w < NUM_WALKS; w++) begin
      for (int o = 0; o < WIN_MAX; o++) begin
        row = u_walk.first_row_r[w] + HELD_W'(o);
        if (u_walk.busy_r[w] && (WIN_W'(o) >= u_walk.read_offset_r[w]) &&
            (WIN_W'(o) < u_walk.window_r[w]) && (u_expire.refs_r[row] == '0)) begin
          rows_held = 1'b0;
        end
      end
    end
    row = u_walk.first_row_r[u_walk.hr_wait_chain_r[CHAIN_W-1:OFFSET_W]] +
        HELD_W'(u_walk.hr_wait_chain_r[OFFSET_W-1:0]);
    if (u_walk.hr_wait_r && (u_expire.refs_r[row] == '0)) begin
      rows_held = 1'b0;
    end
  end

  // Check walks that the event builder has not begun
  assign walks_waiting = u_evb.starts_r - u_evb.begun_r;
  assign next_slot = u_evb.begun_r[WALK_W-1:0];

  always_comb begin
    for (int w = 0; w < NUM_WALKS; w++) begin
      rows_left[w] = u_walk.busy_r[w] && (u_walk.read_offset_r[w] != u_walk.window_r[w]);
      waiting_walk[w] = ((WALK_W + 1)'(WALK_W'(w) - next_slot) < walks_waiting) ||
          (open_walk && (WALK_W'(w) == open_slot));
      walk_sane[w] = !waiting_walk[w] || (u_walk.busy_r[w] && (u_walk.window_r[w] != '0) &&
          (u_walk.window_r[w] <= WIN_W'(WIN_MAX)) &&
          (u_walk.read_offset_r[w] <= u_walk.window_r[w]) &&
          (!u_walk.ended_r[w] || u_evb.ended_r[w] ||
           (u_walk.end_valid_r && (u_walk.end_slot_r == WALK_W'(w)))));
    end
  end

  // Check walk counts and queued messages
  always_comb begin
    walk_msg_t message;
    logic [1:0] offset;
    queues_empty = !u_walk.hit_valid_r;
    for (int w = 0; w < NUM_WALKS; w++) begin
      if (u_walk.pending_r[w] != '0) begin
        queues_empty = 1'b0;
      end
    end
    for (int c = 0; c < ENGINE_CHAINS; c++) begin
      if (u_walk.row_mask_r[c] != '0) begin
        queues_empty = 1'b0;
      end
    end
    for (int i = 0; i < MESSAGES; i++) begin
      message = walk_msg_t'(u_walk.u_messages.mem_r[i]);
      offset  = 2'(i) - u_walk.u_messages.rd_ptr_r;
      if ((3'(offset) < u_walk.u_messages.count_r) && message.is_trunc) begin
        queues_empty = 1'b0;
      end
    end
  end

  always_comb begin
    // Nothing but empty lists in the list path
    trailer_invariants[0] = &engine_idle;
    trailer_invariants[1] = &lists_empty;
    trailer_invariants[2] = queues_empty;
    trailer_invariants[3] = (u_expire.msg_state_r <= 3'd4) && (u_expire.msg_state_r != 3'd2) &&
        ((u_expire.msg_state_r == 3'd0) || !u_expire.msg_r.is_trunc);

    // The open event owns a busy walk
    trailer_invariants[4] = !open_walk || u_walk.busy_r[open_slot];
    trailer_invariants[5] = !open_walk || ((u_walk.window_r[open_slot] != '0) &&
        (u_walk.window_r[open_slot] <= WIN_W'(WIN_MAX)) &&
        (u_walk.read_offset_r[open_slot] <= u_walk.window_r[open_slot]));
    trailer_invariants[6] = !open_walk ||
        (u_walk.read_offset_r[open_slot] == u_walk.window_r[open_slot]) ||
        (u_walk.read_slot_r == open_slot);
    trailer_invariants[7] = !open_walk || !u_walk.ended_r[open_slot] || u_evb.ended_r[open_slot] ||
        (u_walk.end_valid_r && (u_walk.end_slot_r == open_slot));
    trailer_invariants[8] = !open_walk || !(u_evb.served_taken_r &&
                                            (u_evb.release_slot_r == open_slot));

    // The served header taken last has its trailer still ahead
    trailer_invariants[9] = !open_r || open_walk || trailer_queued;
    trailer_invariants[10] = !open_r || (timer_r != '0);
    trailer_invariants[11] = skid_state != 2'd3;
    trailer_invariants[12] = rows_held;

    // Walks are begun in dispatch order and read oldest first
    trailer_invariants[13] = &walk_sane;
    trailer_invariants[14] = (walks_waiting <= (WALK_W + 1)'(NUM_WALKS)) &&
        (u_walk.dispatch_slot_r == u_evb.starts_r[WALK_W-1:0] + WALK_W'(u_walk.start_r)) &&
        (!open_walk || (open_slot == next_slot - 1'b1));
    trailer_invariants[15] = (open_walk && rows_left[open_slot]) ||
        (walks_waiting == '0) || !rows_left[next_slot] || (u_walk.read_slot_r == next_slot);
  end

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

`ifdef CHECK_DECIDE
  always_comb begin
    if (i_rst_n) begin
      assert (decide_in_order);
      for (int i = 0; i < 8; i++) begin
        assert (order_invariants[i]);
      end
    end
  end
`endif

`ifdef CHECK_HEADER
  always_comb begin
    if (i_rst_n) begin
      assert (header_in_order);
      for (int i = 8; i < $bits(order_invariants); i++) begin
        assert (order_invariants[i]);
      end
    end
  end
`endif

`ifdef CHECK_TRAILER
  always_comb begin
    if (i_rst_n) begin
      assert (!trailer_late);
      assert (!trailer_late_full);
    end
  end
`endif

`ifdef CHECK_TRAILER_INDUCTION
  always_comb begin
    if (i_rst_n) begin
      assert (!trailer_late);
      for (int i = 0; i < $bits(trailer_invariants); i++) begin
        assert (trailer_invariants[i]);
      end
    end
  end
`endif

`else
  a_decide_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide |-> (decide_count_r != port_count_r) &&
      (u_trig.decide_tag == port_tag_r[decide_count_r]) &&
      (u_trig.l1id_r == port_l1id_r[decide_count_r]) &&
      ({u_trig.staged_send_r, u_trig.staged_gate_r} == port_settings_r[decide_count_r]))
  else $error("tgr_formal_trigpath: decision %0d out of trigger order", decide_count_r);

  a_header_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      header_take |-> (header_count_r != kept_count_r) &&
      (item.header.tag == kept_tag_r[header_count_r]) &&
      (item.header.l1id == kept_l1id_r[header_count_r]) &&
      (item.header.skipped == kept_skipped_r[header_count_r]) &&
      (item.header.lost == kept_lost_r[header_count_r]) &&
      ({item.header.send, item.header.gate} == kept_flags_r[header_count_r]))
  else $error("tgr_formal_trigpath: header %0d out of trigger order", header_count_r);

  a_order_invariants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &order_invariants)
  else $error("tgr_formal_trigpath: order invariants %b", order_invariants);

  a_trailer_invariants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &trailer_invariants)
  else $error("tgr_formal_trigpath: trailer invariants %b", trailer_invariants);

  a_trailer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      header_take && !item.header.skipped ##1
      (i_item_ready && !trailer_take) [* (TRAILER_BOUND - 1)] ##1 i_item_ready |->
      trailer_take || queue_waited)
  else $error("tgr_formal_trigpath: trailer later than %0d cycles", TRAILER_BOUND);

  a_trailer_full_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      header_take && !item.header.skipped ##1
      (i_item_ready && !trailer_take) [* (FULL_QUEUE_BOUND - 1)] ##1 i_item_ready |-> trailer_take)
  else $error("tgr_formal_trigpath: trailer later than %0d cycles", FULL_QUEUE_BOUND);
`endif

endmodule
