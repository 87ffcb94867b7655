// Trigger unit

module tgr_trig
  import tgr_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_fc_strobe,
    input  logic        [       2:0] i_fc_cmd,
    input  logic        [ TAG_W-1:0] i_fc_tag,
    // Lane and monitor fields of the configuration belong to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  config_t                  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     o_sync,
    output logic        [ SEQ_W-1:0] o_seq,
    output logic        [BCID_W-1:0] o_bcid,
    output logic        [ SEQ_W-1:0] o_open_span,
    output epoch_t                   o_epoch         [EPOCHS],
    output logic                     o_close_valid,
    output logic        [ SEQ_W-1:0] o_close_seq,
    output logic        [REFS_W-1:0] o_close_refs,
    output logic        [HELD_W-1:0] o_close_row,
    input  logic                     i_close_ready,
    input  logic                     i_done_valid,
    input  logic        [ SEQ_W-1:0] i_done_seq,
    input  logic                     i_row_free_valid,
    input  logic        [HELD_W-1:0] i_row_free,
    output logic                     o_wd_valid,
    output walk_desc_t               o_wd,
    input  logic                     i_wd_ready,
    output logic                     o_ev_valid,
    output event_desc_t              o_ev,
    input  logic                     i_ev_ready,
    input  logic                     i_served_done,
    output logic                     o_trig_lost,
    output logic                     o_skipped,
    output logic [1:0]               o_scrub
);

  localparam int DESCRIPTOR_DEPTH = TQ_DEPTH + SKIP_DEPTH;
  localparam int DESCRIPTOR_W = $bits(event_desc_t);
  localparam int DESCRIPTOR_COUNT_W = $clog2(DESCRIPTOR_DEPTH + 1);
  localparam int FLIGHT_W = $clog2(TQ_DEPTH + 1);
  localparam int SKIP_W = $clog2(SKIP_DEPTH + 1);
  localparam int CAL_W = 9;
  localparam int STEPS = 3;
  localparam logic [FLIGHT_W-1:0] FLIGHT_FULL = FLIGHT_W'(TQ_DEPTH);
  localparam logic [SKIP_W-1:0] SKIP_FULL = SKIP_W'(SKIP_DEPTH);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_ONE = AGE_W'(1);
  localparam logic [AGE_W-1:0] SPAN_OUT_MAX = AGE_W'(RING_SLOTS - 1);
  localparam logic [LOST_W-1:0] LOST_MAX = '1;
  localparam logic [CAL_W-1:0] CAL_ONE = CAL_W'(1);

  // Strobe decode
  logic                                 strobe;
  logic                                 cmd_trig;
  logic                                 cmd_bcr;
  logic                                 cmd_ecr;
  logic                                 cmd_cal;

  // Crossing state
  logic                                 time_start;
  logic        [             SEQ_W-1:0] time_start_seq;
  logic                                 sync;
  logic        [             SEQ_W-1:0] seq;
  logic        [            BCID_W-1:0] bcid;
  logic        [             AGE_W-1:0] open_span;
  logic        [             AGE_W-1:0] span_pre;
  logic        [             AGE_W-1:0] tracked_age;
  epoch_t                               epoch               [EPOCHS];
  logic        [             AGE_W-1:0] epoch_len           [EPOCHS];
  logic        [             LAT_W-1:0] latency;
  logic        [             WIN_W-1:0] window;
  logic        [             AGE_W-1:0] close_span;

  // Fine-time settings of the strobe
  logic                                 send;
  gate_t                                gate;
  logic                                 staged_send_r;
  gate_t                                staged_gate_r;

  // Calibration trigger
  logic                                 cal_armed_r;
  logic        [             CAL_W-1:0] cal_count_r;
  logic        [             TAG_W-1:0] cal_tag_r;
  logic                                 cal_fire;

  // Pending triggers of the last strobe
  logic        [               STEPS:1] step_r;
  logic                                 trig_pend_r;
  logic        [             TAG_W-1:0] trig_tag_r;
  logic                                 cal_pend_r;
  logic        [             TAG_W-1:0] cal_fire_tag_r;
  logic                                 pending;
  logic                                 served_strobe_r;

  // Window preparation
  logic        [             AGE_W-1:0] window_oldest;
  logic        [             AGE_W-1:0] window_edge;
  logic                                 window_ok;
  logic        [            BCID_W-1:0] window_bcid;
  logic        [             WIN_W-1:0] window_rows;
  logic        [               AGE_W:0] epoch_offset        [EPOCHS];
  logic        [            EPOCHS-1:0] epoch_match;
  logic                                 staged_ok_r;
  logic        [            BCID_W-1:0] staged_bcid_r;
  logic        [             WIN_W-1:0] staged_rows_r;
  logic        [             SEQ_W-1:0] staged_first_r;
  logic        [             SEQ_W-1:0] staged_last_r;
  logic        [             LAT_W-1:0] staged_latency_r;
  logic        [             WIN_W-1:0] staged_window_r;

  // Admission
  logic                                 decide;
  logic        [             TAG_W-1:0] decide_tag;
  logic        [             WIN_W-1:0] decide_rows;
  logic        [           WIN_MAX-1:0] rows_needed;
  logic        [           WIN_MAX-1:0] rows_free;
  logic                                 rows_ok;
  logic        [          FLIGHT_W-1:0] in_flight;
  logic                                 served;
  logic                                 skipped;
  logic                                 lost;
  logic        [            L1ID_W-1:0] l1id_r;
  logic        [             AGE_W-1:0] covered_age_r;
  logic                                 covered_valid_r;
  logic        [            LOST_W-1:0] lost_since_r;
  logic        [            SKIP_W-1:0] skip_wait_r;
  logic                                 trig_lost_r;
  logic                                 skipped_r;

  // Descriptor queue
  event_desc_t                          descriptor_push;
  logic                                 descriptor_full;
  logic                                 descriptor_pop;
  logic                                 descriptor_valid;
  logic                                 descriptor_ready;
  logic                                 descriptor_move;
  logic        [      DESCRIPTOR_W-1:0] descriptor_pop_data;
  logic        [      DESCRIPTOR_W-1:0] descriptor_out;
  logic        [DESCRIPTOR_COUNT_W-1:0] descriptor_count;

  // Decode the fast command
  assign strobe   = i_fc_strobe && i_rst_n;
  assign cmd_trig = i_fc_cmd == FC_TRIG;
  assign cmd_bcr  = i_fc_cmd == FC_BCR;
  assign cmd_ecr  = i_fc_cmd == FC_ECR;
  assign cmd_cal  = i_fc_cmd == FC_CAL;

  // Crossing time
  tgr_trig_time u_time (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_strobe     (strobe),
      .i_bcr        (cmd_bcr),
      .i_cfg_latency(i_cfg.latency),
      .i_cfg_window (i_cfg.window),
      .i_cfg_fine   (i_cfg.fine),
      .o_start      (time_start),
      .o_start_seq  (time_start_seq),
      .o_sync       (sync),
      .o_seq        (seq),
      .o_bcid       (bcid),
      .o_open_span  (open_span),
      .o_span_pre   (span_pre),
      .o_tracked_age(tracked_age),
      .o_epoch      (epoch),
      .o_epoch_len  (epoch_len),
      .o_latency    (latency),
      .o_window     (window),
      .o_send       (send),
      .o_gate       (gate),
      .o_scrub      (o_scrub)
  );

  assign o_sync      = sync;
  assign o_seq       = seq;
  assign o_bcid      = bcid;
  assign o_open_span = (open_span > SPAN_OUT_MAX) ? SEQ_W'(SPAN_OUT_MAX) : SEQ_W'(open_span);
  assign o_epoch     = epoch;

  // Count down the calibration trigger
  // A CAL on the strobe where the armed trigger fires is ignored, because the
  // trigger is still armed on that strobe.
  assign cal_fire    = cal_armed_r && (cal_count_r == CAL_ONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_armed_r <= 1'b0;
      cal_count_r <= '0;
      cal_tag_r   <= '0;
    end else if (strobe) begin
      if (cal_armed_r) begin
        cal_count_r <= cal_count_r - CAL_ONE;
        if (cal_fire) begin
          cal_armed_r <= 1'b0;
        end
      end else if (cmd_cal) begin
        cal_armed_r <= 1'b1;
        cal_count_r <= i_cfg.cal_delay;
        cal_tag_r   <= i_cfg.cal_tag;
      end
    end
  end

  // Latch the triggers of a strobe
  // The external trigger is decided two cycles after its strobe and the
  // calibration trigger three cycles after, both on the state the strobe left.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r          <= '0;
      trig_pend_r     <= 1'b0;
      trig_tag_r      <= '0;
      cal_pend_r      <= 1'b0;
      cal_fire_tag_r  <= '0;
      served_strobe_r <= 1'b0;
    end else begin
      step_r <= {step_r[STEPS-1:1], strobe};
      if (strobe) begin
        trig_pend_r     <= cmd_trig;
        trig_tag_r      <= i_fc_tag;
        cal_pend_r      <= cal_fire;
        cal_fire_tag_r  <= cal_tag_r;
        served_strobe_r <= 1'b0;
      end else begin
        if (step_r[2]) begin
          trig_pend_r <= 1'b0;
        end
        if (step_r[3]) begin
          cal_pend_r <= 1'b0;
        end
        if (served) begin
          served_strobe_r <= 1'b1;
        end
      end
    end
  end

  // Hold back closes of this strobe until its triggers are queued
  assign pending    = trig_pend_r || cal_pend_r;
  assign close_span = pending ? span_pre : open_span;

  // Check the window against the crossing state
  assign window_oldest = AGE_W'(latency) + AGE_W'(window) - AGE_ONE;
  assign window_edge   = AGE_W'(latency) + AGE_W'(window);
  assign window_ok  = sync && (window_oldest <= span_pre) && (window_oldest <= tracked_age);

  // Find the BCID of the window's newest crossing
  always_comb begin
    for (int i = 0; i < EPOCHS; i++) begin
      epoch_offset[i] = {1'b0, AGE_W'(latency)} - {1'b0, epoch[i].end_age};
      epoch_match[i]  = epoch[i].valid && !epoch_offset[i][AGE_W] &&
          (epoch[i].full || (epoch_offset[i][AGE_W-1:0] < epoch_len[i]));
    end
    window_bcid = bcid - BCID_W'(latency);
    for (int i = EPOCHS - 1; i >= 0; i--) begin
      if (epoch_match[i]) begin
        window_bcid = epoch[i].end_bcid - epoch_offset[i][BCID_W-1:0];
      end
    end
  end

  // Count rows the window newly needs
  always_comb begin
    if (!covered_valid_r || covered_age_r >= window_edge) begin
      window_rows = window;
    end else if (covered_age_r <= AGE_W'(latency)) begin
      window_rows = '0;
    end else begin
      window_rows = WIN_W'(covered_age_r - AGE_W'(latency));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_ok_r   <= 1'b0;
      staged_rows_r <= '0;
    end else if (step_r[1]) begin
      staged_ok_r   <= window_ok;
      staged_rows_r <= window_rows;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r[1]) begin
      staged_bcid_r    <= window_bcid;
      staged_first_r   <= seq - SEQ_W'(window_oldest);
      staged_last_r    <= seq - SEQ_W'(latency);
      staged_latency_r <= latency;
      staged_window_r  <= window;
      staged_send_r    <= send;
      staged_gate_r    <= gate;
    end
  end

  // Decide served, skipped or lost
  assign decide      = (step_r[2] && trig_pend_r) || (step_r[3] && cal_pend_r);
  assign decide_tag  = step_r[2] ? trig_tag_r : cal_fire_tag_r;
  assign decide_rows = served_strobe_r ? '0 : staged_rows_r;

  always_comb begin
    for (int k = 0; k < WIN_MAX; k++) begin
      rows_needed[k] = WIN_W'(k) < decide_rows;
    end
  end

  assign rows_ok = (rows_needed & ~rows_free) == '0;
  assign served  = decide && staged_ok_r && (in_flight < FLIGHT_FULL) && rows_ok;
  assign skipped = decide && !served && (skip_wait_r < SKIP_FULL);
  assign lost    = decide && !served && !skipped;

  // Keep trigger counters
  assign descriptor_pop = o_ev_valid && i_ev_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1id_r          <= '0;
      covered_age_r   <= '0;
      covered_valid_r <= 1'b0;
      lost_since_r    <= '0;
      skip_wait_r     <= '0;
      trig_lost_r     <= 1'b0;
      skipped_r       <= 1'b0;
    end else begin
      if (strobe && cmd_ecr) begin
        l1id_r <= '0;
      end else if (decide) begin
        l1id_r <= l1id_r + 1'b1;
      end

      if (served) begin
        covered_age_r   <= AGE_W'(staged_latency_r);
        covered_valid_r <= 1'b1;
      end else if (strobe && covered_age_r != AGE_MAX) begin
        covered_age_r <= covered_age_r + AGE_ONE;
      end

      if (served || skipped) begin
        lost_since_r <= '0;
      end else if (lost && lost_since_r != LOST_MAX) begin
        lost_since_r <= lost_since_r + 1'b1;
      end

      if (skipped && !(descriptor_pop && o_ev.skipped)) begin
        skip_wait_r <= skip_wait_r + 1'b1;
      end else if (!skipped && descriptor_pop && o_ev.skipped) begin
        skip_wait_r <= skip_wait_r - 1'b1;
      end

      trig_lost_r <= lost;
      skipped_r   <= skipped;
    end
  end

  assign o_trig_lost = trig_lost_r;
  assign o_skipped   = skipped_r;

  // Queue served triggers
  tgr_trig_queue u_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (time_start),
      .i_start_seq     (time_start_seq),
      .i_sync          (sync),
      .i_seq           (seq),
      .i_close_span    (close_span),
      .i_push          (served),
      .i_push_first    (staged_first_r),
      .i_push_last     (staged_last_r),
      .i_push_window   (staged_window_r),
      .i_push_rows     (decide_rows),
      .i_push_gate     (staged_gate_r),
      .o_rows_free     (rows_free),
      .o_in_flight     (in_flight),
      .o_close_valid   (o_close_valid),
      .o_close_seq     (o_close_seq),
      .o_close_refs    (o_close_refs),
      .o_close_row     (o_close_row),
      .i_close_ready   (i_close_ready),
      .i_done_valid    (i_done_valid),
      .i_done_seq      (i_done_seq),
      .i_row_free_valid(i_row_free_valid),
      .i_row_free      (i_row_free),
      .o_wd_valid      (o_wd_valid),
      .o_wd            (o_wd),
      .i_wd_ready      (i_wd_ready),
      .i_served_done   (i_served_done)
  );

  // Queue event descriptors in trigger order
  assign descriptor_push.skipped = skipped;
  assign descriptor_push.tag     = decide_tag;
  assign descriptor_push.bcid    = staged_bcid_r;
  assign descriptor_push.l1id    = l1id_r;
  assign descriptor_push.window  = staged_window_r;
  assign descriptor_push.lost    = lost_since_r;
  assign descriptor_push.send    = staged_send_r;
  assign descriptor_push.gate    = staged_gate_r.on;

  tgr_fifo #(
      .WIDTH(DESCRIPTOR_W),
      .DEPTH(DESCRIPTOR_DEPTH)
  ) u_descriptor (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (served || skipped),
      .i_push_data(descriptor_push),
      .o_full     (descriptor_full),
      .o_pop_valid(descriptor_valid),
      .o_pop_data (descriptor_pop_data),
      .i_pop      (descriptor_move),
      .o_count    (descriptor_count)
  );

  assign descriptor_move = descriptor_valid && descriptor_ready;

  // Send descriptors from flops
  // The event builder's ready depends on the skipped flag of the descriptor,
  // so the read mux of the queue would otherwise sit in a loop through both
  // units within one cycle.
  tgr_skid #(
      .WIDTH(DESCRIPTOR_W)
  ) u_ev_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(descriptor_valid),
      .o_ready(descriptor_ready),
      .i_data (descriptor_pop_data),
      .o_valid(o_ev_valid),
      .i_ready(i_ev_ready),
      .o_data (descriptor_out)
  );

  assign o_ev = event_desc_t'(descriptor_out);

  // Assertions
`ifndef SYNTHESIS
  a_skip_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_wait_r <= SKIP_FULL)
  else $error("tgr_trig: skip count past the skip queue");

  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight <= FLIGHT_FULL)
  else $error("tgr_trig: served count past the trigger queue");

  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (served || skipped) |-> !descriptor_full)
  else $error("tgr_trig: descriptor queue overflow");

  a_desc_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      descriptor_count <= DESCRIPTOR_COUNT_W'(in_flight) + DESCRIPTOR_COUNT_W'(skip_wait_r))
  else $error("tgr_trig: descriptors not accounted for");

  a_strobe_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strobe |-> step_r == '0)
  else $error("tgr_trig: strobe before the previous triggers were decided");

  a_ev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ev_valid && !i_ev_ready |=> o_ev_valid && $stable(
      o_ev
  ))
  else $error("tgr_trig: descriptor changed before it was taken");

  a_rows_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |-> decide_rows <= staged_window_r)
  else $error("tgr_trig: more new rows than the window");

  a_strobe_fine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide |-> (staged_send_r == send) && (staged_gate_r == gate))
  else $error("tgr_trig: trigger took fine-time settings other than those of its strobe");

  // Follow the gate flag of every served trigger to both outputs
  localparam int TQ_W = $clog2(TQ_DEPTH);

  logic [TQ_DEPTH-1:0] check_gate_r;
  logic [    TQ_W-1:0] check_push_r;
  logic [    TQ_W-1:0] check_dispatch_r;
  logic [    TQ_W-1:0] check_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_push_r     <= '0;
      check_dispatch_r <= '0;
      check_event_r    <= '0;
    end else begin
      if (served) begin
        check_gate_r[check_push_r] <= staged_gate_r.on;
        check_push_r               <= check_push_r + 1'b1;
      end
      if (o_wd_valid && i_wd_ready) begin
        check_dispatch_r <= check_dispatch_r + 1'b1;
      end
      if (descriptor_pop && !o_ev.skipped) begin
        check_event_r <= check_event_r + 1'b1;
      end
    end
  end

  a_walk_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wd_valid |-> o_wd.gate.on == check_gate_r[check_dispatch_r])
  else $error("tgr_trig: walk gate differs from the gate flag of its trigger");

  a_event_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ev_valid && !o_ev.skipped |-> o_ev.gate == check_gate_r[check_event_r])
  else $error("tgr_trig: event gate flag differs from the walk gate of its trigger");
`endif

endmodule
