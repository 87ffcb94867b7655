// Ingress port

module tgr_ingress_port
  import tgr_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_cg_valid,
    output logic                                  o_cg_ready,
    input  rec_t                                  i_cg_record,
    input  logic                                  i_sync,
    input  logic         [EPOCHS-1:0]             i_epoch_valid,
    input  logic         [EPOCHS-1:0]             i_epoch_full,
    input  logic         [EPOCHS-1:0][BCID_W-1:0] i_epoch_end_bcid,
    input  logic         [EPOCHS-1:0]             i_epoch_span_ok,
    input  logic         [EPOCHS-1:0][ AGE_W-1:0] i_epoch_span,
    input  logic         [EPOCHS-1:0][ SEQ_W-1:0] i_epoch_base,
    input  logic         [ SEQ_W-1:0]             i_close_seq,
    input  logic         [ SEQ_W-1:0]             i_after_seq,
    input  logic                                  i_close_open,
    input  logic                                  i_after_open,
    output logic                                  o_close_hold,
    output logic                                  o_after_hold,
    output logic                                  o_late,
    output logic                                  o_valid,
    output stream_item_t                          o_item,
    input  logic                                  i_pop
);

  localparam int SKID_DEPTH = 2;
  localparam int OCC_W = 2;
  localparam logic [OCC_W-1:0] OCC_EMPTY = OCC_W'(0);
  localparam logic [OCC_W-1:0] OCC_ONE = OCC_W'(1);
  localparam logic [OCC_W-1:0] OCC_FULL = OCC_W'(SKID_DEPTH);

  // Capture register
  logic capture_valid_r;
  logic capture_valid_nxt;
  logic capture_judged_r;
  logic capture_judged_nxt;
  rec_t capture_rec_r;
  rec_t capture_rec_nxt;
  logic [SEQ_W-1:0] capture_seq_r;
  logic [SEQ_W-1:0] capture_seq_nxt;

  // Skid buffer
  logic [OCC_W-1:0] occupancy_r;
  logic [OCC_W-1:0] occupancy_nxt;
  stream_item_t main_r;
  stream_item_t main_nxt;
  stream_item_t spare_r;
  stream_item_t spare_nxt;

  // Judgement
  logic [EPOCHS-1:0] contains;
  logic [EPOCHS-1:0] in_span;
  logic [EPOCHS-1:0][BCID_W-1:0] distance;
  logic [EPOCHS-1:0][SEQ_W-1:0] candidate_seq;
  logic found;
  logic is_open;
  logic [SEQ_W-1:0] judge_seq;
  logic late;
  logic keep;
  logic take;
  logic push;
  stream_item_t push_item;

  // Test stamp against every epoch
  always_comb begin
    for (int i = 0; i < EPOCHS; i++) begin
      contains[i] = i_epoch_valid[i] &&
          (i_epoch_full[i] || (capture_rec_r.stamp <= i_epoch_end_bcid[i]));
      distance[i] = i_epoch_end_bcid[i] - capture_rec_r.stamp;
      in_span[i] = i_epoch_span_ok[i] && (AGE_W'(distance[i]) <= i_epoch_span[i]);
      candidate_seq[i] = i_epoch_base[i] + capture_rec_r.stamp[SEQ_W-1:0];
    end
  end

  // Resolve in the first containing epoch
  always_comb begin
    is_open   = 1'b0;
    judge_seq = '0;
    for (int i = EPOCHS - 1; i >= 0; i--) begin
      if (contains[i]) begin
        is_open   = in_span[i];
        judge_seq = candidate_seq[i];
      end
    end
  end

  assign found = |contains;

  // A record is judged once, in its first cycle after capture
  assign late = capture_valid_r && !capture_judged_r && !(i_sync && found && is_open);
  assign keep = capture_valid_r && !late;
  assign push = keep && (occupancy_r != OCC_FULL);
  assign take = i_cg_valid && o_cg_ready;

  assign o_cg_ready = i_rst_n && (!capture_valid_r || (occupancy_r != OCC_FULL));

  // Build skid entry
  // The stamp is not carried past the judgement.
  always_comb begin
    push_item            = '0;
    push_item.is_close   = 1'b0;
    push_item.seq        = capture_judged_r ? capture_seq_r : judge_seq;
    push_item.hit.addr   = capture_rec_r.addr;
    push_item.hit.hitmap = capture_rec_r.hitmap;
    push_item.hit.tot    = capture_rec_r.tot;
    push_item.hit.fine   = capture_rec_r.fine;
  end

  // Load or hold the capture register
  always_comb begin
    capture_valid_nxt  = capture_valid_r;
    capture_judged_nxt = capture_judged_r;
    capture_rec_nxt    = capture_rec_r;
    capture_seq_nxt    = capture_seq_r;
    if (take) begin
      capture_valid_nxt  = 1'b1;
      capture_judged_nxt = 1'b0;
      capture_rec_nxt    = i_cg_record;
    end else if (late || push) begin
      capture_valid_nxt  = 1'b0;
      capture_judged_nxt = 1'b0;
    end else if (keep) begin
      capture_judged_nxt = 1'b1;
      capture_seq_nxt    = push_item.seq;
    end
  end

  // Advance skid buffer
  always_comb begin
    occupancy_nxt = occupancy_r;
    main_nxt      = main_r;
    spare_nxt     = spare_r;
    unique case (occupancy_r)
      OCC_EMPTY: begin
        if (push) begin
          main_nxt      = push_item;
          occupancy_nxt = OCC_ONE;
        end
      end
      OCC_ONE: begin
        if (push && i_pop) begin
          main_nxt = push_item;
        end else if (push) begin
          spare_nxt     = push_item;
          occupancy_nxt = OCC_FULL;
        end else if (i_pop) begin
          occupancy_nxt = OCC_EMPTY;
        end
      end
      OCC_FULL: begin
        if (i_pop) begin
          main_nxt      = spare_r;
          occupancy_nxt = OCC_ONE;
        end
      end
      default: begin
        occupancy_nxt = OCC_EMPTY;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_valid_r  <= 1'b0;
      capture_judged_r <= 1'b0;
      occupancy_r      <= OCC_EMPTY;
    end else begin
      capture_valid_r  <= capture_valid_nxt;
      capture_judged_r <= capture_judged_nxt;
      occupancy_r      <= occupancy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    capture_rec_r <= capture_rec_nxt;
    capture_seq_r <= capture_seq_nxt;
    main_r        <= main_nxt;
    spare_r       <= spare_nxt;
  end

  // Report records of the offered crossing and the one after it
  // An unjudged record has no sequence number yet, so it holds a close
  // whenever that crossing was still open in the copied state.
  assign o_close_hold = (capture_valid_r && !capture_judged_r && i_close_open) ||
      (capture_valid_r && capture_judged_r && (capture_seq_r == i_close_seq)) ||
      ((occupancy_r != OCC_EMPTY) && (main_r.seq == i_close_seq)) ||
      ((occupancy_r == OCC_FULL) && (spare_r.seq == i_close_seq));

  assign o_after_hold = (capture_valid_r && !capture_judged_r && i_after_open) ||
      (capture_valid_r && capture_judged_r && (capture_seq_r == i_after_seq)) ||
      ((occupancy_r != OCC_EMPTY) && (main_r.seq == i_after_seq)) ||
      ((occupancy_r == OCC_FULL) && (spare_r.seq == i_after_seq));

  assign o_late = late;
  assign o_valid = (occupancy_r != OCC_EMPTY);
  assign o_item = main_r;

  // Assertions
`ifndef SYNTHESIS
  a_occupancy_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy_r <= OCC_FULL)
  else $error("tgr_ingress_port: skid occupancy out of range");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("tgr_ingress_port: pop from empty skid buffer");

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> occupancy_r != OCC_FULL)
  else $error("tgr_ingress_port: push into full skid buffer");

  a_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take |-> !capture_valid_r || late || push)
  else $error("tgr_ingress_port: capture register overwritten");

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_cg_ready)
  else $error("tgr_ingress_port: ready during reset");

  a_late_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late |-> !capture_judged_r)
  else $error("tgr_ingress_port: record judged twice");

  a_hold_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_pop |=> o_valid && $stable(
      o_item
  ))
  else $error("tgr_ingress_port: skid head changed while waiting");

  // Follow every record from its handshake to the skid head
  localparam int TRACK_DEPTH = SKID_DEPTH + 1;
  localparam int TRACK_W = $clog2(TRACK_DEPTH + 1);

  hit_t taken_hit;
  hit_t track_hit_r[TRACK_DEPTH];
  hit_t track_hit_nxt[TRACK_DEPTH];
  logic [TRACK_W-1:0] track_count_r;
  logic [TRACK_W-1:0] track_count_nxt;

  assign taken_hit = {i_cg_record.addr, i_cg_record.hitmap, i_cg_record.tot, i_cg_record.fine};

  always_comb begin
    track_hit_nxt   = track_hit_r;
    track_count_nxt = track_count_r;
    if (late) begin
      track_count_nxt = track_count_nxt - 1'b1;
    end
    if (i_pop) begin
      for (int i = 0; i < TRACK_DEPTH - 1; i++) begin
        track_hit_nxt[i] = track_hit_nxt[i+1];
      end
      track_count_nxt = track_count_nxt - 1'b1;
    end
    if (take && (track_count_nxt < TRACK_W'(TRACK_DEPTH))) begin
      track_hit_nxt[track_count_nxt] = taken_hit;
      track_count_nxt = track_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_count_r <= '0;
    end else begin
      track_count_r <= track_count_nxt;
    end
    track_hit_r <= track_hit_nxt;
  end

  a_track_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   track_count_r == TRACK_W'(occupancy_r) + TRACK_W'(capture_valid_r))
  else $error("tgr_ingress_port: records held disagree with the records taken");

  a_head_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_item.hit == track_hit_r[0])
  else $error("tgr_ingress_port: skid head hit differs from the fields of its record");
`endif

endmodule
