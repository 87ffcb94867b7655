// Input stage formal harness

module tgr_formal_agg_in
  import tgr_agg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_src_rst_n,

    // Instance lane
    input logic   i_offer,
    input block_t i_block,
    input logic   i_raw,

    // Staged blocks
    input logic i_ready,

    // Block to follow
    input logic i_track
);

  localparam int ENTRIES = 2;
  localparam int COUNT_W = $clog2(ENTRIES + 1);
  localparam int QUIET_W = $clog2(BLOCK_CYCLES);
  localparam logic [QUIET_W-1:0] QUIET_LOAD = QUIET_W'(BLOCK_CYCLES - 2);

  // Instance side
  logic                 held_r;
  block_t               held_block_r;
  logic                 level_prev_r;
  logic                 offered_r;
  logic                 inst_raw;
  logic                 inst_valid;
  block_t               inst_block;
  logic                 take;

  // Stage
  logic                 stage_ready;
  logic                 stage_valid;
  block_t               stage_block;
  logic                 stage_raw;
  logic                 pop;

  // Model of the stage, marks only
  logic   [COUNT_W-1:0] count_r;
  logic   [ENTRIES-1:0] mark_r;
  logic                 hide_r;
  logic                 dropped_r;
  logic                 level_r;
  logic   [QUIET_W-1:0] quiet_r;
  logic   [COUNT_W-1:0] popped_count;
  logic   [ENTRIES-1:0] popped_mark;
  logic   [COUNT_W-1:0] taken_count;
  logic   [ENTRIES-1:0] taken_mark;
  logic   [ENTRIES-1:0] kept;
  logic   [COUNT_W-1:0] count_nxt;
  logic   [ENTRIES-1:0] mark_nxt;
  logic   [QUIET_W-1:0] quiet_nxt;

  // Followed block
  logic                 track_r;
  logic                 tracked_r;
  logic                 place_r;
  block_t               track_block_r;
  logic                 track_raw_r;
  logic                 track_reset_r;
  logic                 track_left_r;
  logic                 track_dropped_r;
  logic                 track_second_r;
  logic                 track_start;
  logic                 track_leave;
  logic                 track_place;
  logic                 track_kept;

  // Head held by the stage
  logic                 hold_armed_r;
  block_t               hold_block_r;
  logic                 hold_raw_r;

  // Results
  logic                 valid_ok;
  logic                 shown_ok;
  logic                 level_ok;
  logic                 ready_ok;
  logic                 room_ok;
  logic                 order_ok;
  logic                 head_ok;
  logic                 hold_ok;

  // Offer a block and hold it until taken
  // The level may change next to any cycle without an offer, before or after
  // the change, which is the looser reading of the lane rule of the
  // instance. An instance reset clears the offer.
  assign inst_raw = held_r ? level_prev_r : i_raw;
  assign inst_valid = i_src_rst_n &&
      (held_r || (i_offer && ((inst_raw == level_prev_r) || !offered_r)));
  assign inst_block = held_r ? held_block_r : i_block;
  assign take = inst_valid && stage_ready && i_rst_n;

  always_ff @(posedge i_clk) begin
    held_r       <= inst_valid && !take;
    held_block_r <= inst_block;
    level_prev_r <= inst_raw;
    offered_r    <= inst_valid;
  end

  // Stage under proof, ports closed in a core reset as in tgr_agg
  tgr_agg_in u_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_src_rst_n(i_src_rst_n),
      .i_valid    (inst_valid && i_rst_n),
      .i_block    (inst_block),
      .o_ready    (stage_ready),
      .i_raw      (inst_raw),
      .o_valid    (stage_valid),
      .o_block    (stage_block),
      .i_ready    (i_ready),
      .o_raw      (stage_raw)
  );

  assign pop = stage_valid && i_ready && i_rst_n;

  // Pop the oldest mark
  always_comb begin
    popped_count = count_r - COUNT_W'(pop);
    popped_mark  = pop ? {1'b0, mark_r[1]} : mark_r;
  end

  // Append the mark of a block taken
  always_comb begin
    taken_count = popped_count + COUNT_W'(take);
    taken_mark  = popped_mark;
    if (take && (popped_count == '0)) begin
      taken_mark[0] = inst_raw;
    end
    if (take && (popped_count == COUNT_W'(1))) begin
      taken_mark[1] = inst_raw;
    end
  end

  // Drop raw marks in an instance reset
  always_comb begin
    kept[0]     = (taken_count >= COUNT_W'(1)) && (i_src_rst_n || !taken_mark[0]);
    kept[1]     = (taken_count >= COUNT_W'(2)) && (i_src_rst_n || !taken_mark[1]);
    count_nxt   = COUNT_W'(kept[0]) + COUNT_W'(kept[1]);
    mark_nxt[0] = kept[0] ? taken_mark[0] : taken_mark[1];
    mark_nxt[1] = taken_mark[1];
  end

  // Count down after a scrambled block leaves
  always_comb begin
    quiet_nxt = (quiet_r != '0) ? quiet_r - 1'b1 : '0;
    if (pop && !mark_r[0]) begin
      quiet_nxt = QUIET_LOAD;
    end
  end

  // Update the model
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      mark_r    <= '0;
      hide_r    <= 1'b0;
      dropped_r <= 1'b0;
      level_r   <= 1'b0;
      quiet_r   <= '0;
    end else begin
      count_r   <= count_nxt;
      mark_r    <= mark_nxt;
      hide_r    <= kept[1] && !kept[0];
      dropped_r <= (count_nxt != taken_count);
      level_r   <= inst_raw;
      quiet_r   <= quiet_nxt;
    end
  end

  // Follow one block chosen by the solver
  assign track_start = take && i_track && !tracked_r;
  assign track_leave = pop && track_r && !place_r;
  assign track_place = track_start ? (popped_count != '0) : (place_r && !pop);
  assign track_kept  = track_place ? kept[1] : kept[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r         <= 1'b0;
      tracked_r       <= 1'b0;
      place_r         <= 1'b0;
      track_reset_r   <= 1'b0;
      track_left_r    <= 1'b0;
      track_dropped_r <= 1'b0;
      track_second_r  <= 1'b0;
    end else begin
      if (track_start) begin
        tracked_r      <= 1'b1;
        track_second_r <= track_place;
        track_block_r  <= inst_block;
        track_raw_r    <= inst_raw;
      end
      if (track_start || (track_r && !track_leave)) begin
        track_r         <= track_kept;
        track_dropped_r <= !track_kept;
        place_r         <= track_place && kept[0];
        track_reset_r   <= track_reset_r || !i_src_rst_n;
      end else begin
        track_r <= 1'b0;
      end
      if (track_leave) begin
        track_left_r <= 1'b1;
      end
    end
  end

  // Compare the stage with the model
  // shown_ok also lets the stage hide its head for the cycle after any drop
  // in an instance reset, which valid_ok does not. The stage does so, and
  // valid_ok runs as a known failure.
  assign valid_ok = stage_valid == ((count_r != '0) && !hide_r);
  assign shown_ok = stage_valid ? ((count_r != '0) && !hide_r) :
      ((count_r == '0) || hide_r || dropped_r);
  assign level_ok = stage_raw == ((count_r != '0) ? mark_r[0] : level_r);
  assign ready_ok = stage_ready == (level_r ? (count_r < COUNT_W'(ENTRIES)) :
      ((count_r == '0) && (quiet_r == '0)));
  assign room_ok = !take || (popped_count < COUNT_W'(ENTRIES));
  assign order_ok = !track_leave || ((stage_block == track_block_r) && (stage_raw == track_raw_r));
  assign head_ok = !(track_r && !place_r && stage_valid) || (stage_block == track_block_r);

  // Record a head that is not taken outside an instance reset
  always_ff @(posedge i_clk) begin
    hold_armed_r <= i_rst_n && i_src_rst_n && stage_valid && !i_ready;
    hold_block_r <= stage_block;
    hold_raw_r   <= stage_raw;
  end

  assign hold_ok = !hold_armed_r ||
      (stage_valid && (stage_block == hold_block_r) && (stage_raw == hold_raw_r));

  // Assertions
`ifdef FORMAL
  logic init_r = 1'b1;

  // Reset in the first cycle, both resets free after it
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

`ifdef CHECK_STAGE
  always_comb begin
    if (!init_r) begin
      assert (shown_ok);
      assert (level_ok);
      assert (ready_ok);
      assert (room_ok);
      assert (order_ok);
      assert (head_ok);
      assert (hold_ok);
    end
  end
`endif

`ifdef CHECK_VISIBLE
  always_comb begin
    if (!init_r) begin
      assert (valid_ok);
    end
  end
`endif

`ifdef CHECK_COVERS
  always_comb begin
    if (!init_r && i_rst_n) begin
      f_raw_dropped : cover (track_dropped_r);
      f_scrambled_kept : cover (track_left_r && track_reset_r && !track_raw_r);
      f_full : cover (count_r == COUNT_W'(ENTRIES));
      f_quiet_hold : cover (inst_valid && !stage_ready && !level_r && (count_r == '0));
      f_moved_up : cover (hide_r && track_r && !track_raw_r);
      f_second_left : cover (track_left_r && track_second_r);
      f_raw_left_in_reset : cover (pop && !i_src_rst_n && stage_raw);
    end
  end
`endif
`endif

endmodule
