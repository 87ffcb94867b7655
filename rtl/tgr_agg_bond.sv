// Bonded lane rounds and lane commands

module tgr_agg_bond
  import tgr_agg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Merged stream
    input  logic         i_valid,
    input  frame_block_t i_item,
    output logic         o_ready,

    // Independent paths
    input  logic       [NUM_LANES-1:0] i_ind_valid,
    input  ind_block_t                 i_ind      [NUM_LANES],
    output logic       [NUM_LANES-1:0] o_ind_ready,

    // Lane commands
    input  logic      i_cmd_valid,
    input  bond_cmd_t i_cmd,
    output logic      o_cmd_done,

    // Configuration and state
    input  logic        [AM_PERIOD_W-1:0] i_am_period,
    output bond_state_t                   o_state,
    output logic                          o_marker_round,

    // Lanes
    output logic [NUM_LANES-1:0] o_lane_valid,
    output logic [  BLOCK_W-1:0] o_lane_block[NUM_LANES],
    input  logic [NUM_LANES-1:0] i_lane_ready
);

  localparam int STAGE_DEPTH = NUM_LANES;
  localparam int STAGE_W = $clog2(STAGE_DEPTH + 1);
  localparam logic [NUM_LANES-1:0] ALL_LANES = '1;

  typedef enum logic [2:0] {
    ROUND_FRAME       = 3'd0,
    ROUND_PRBS        = 3'd1,
    ROUND_PRBS_START  = 3'd2,
    ROUND_MARKER      = 3'd3,
    ROUND_BOND        = 3'd4,
    ROUND_RESIZE_LAST = 3'd5,
    ROUND_RESIZE      = 3'd6,
    ROUND_UNBOND      = 3'd7
  } round_e;

  // Map a lanes code to its lanes
  function automatic logic [NUM_LANES-1:0] lane_mask(lanes_e lanes);
    unique case (lanes)
      LANES_1: return 4'b0001;
      LANES_2: return 4'b0011;
      default: return 4'b1111;
    endcase
  endfunction

  function automatic logic [STAGE_W-1:0] lane_count(lanes_e lanes);
    unique case (lanes)
      LANES_1: return STAGE_W'(1);
      LANES_2: return STAGE_W'(2);
      default: return STAGE_W'(4);
    endcase
  endfunction

  // Mode in force
  logic                             bonded_r;
  logic                             bonded_nxt;
  lanes_e                           lanes_r;
  logic                             prbs_r;
  logic                             prbs_nxt;
  logic        [     NUM_LANES-1:0] lane_on_r;
  logic                             resize_open_r;
  logic        [MARKER_COUNT_W-1:0] marker_count_r;
  logic        [   AM_PERIOD_W-1:0] since_marker_r;

  // Commands
  logic                             cmd_live;
  logic                             cmd_bond;
  logic                             cmd_resize;
  logic                             cmd_unbond;
  logic                             cmd_prbs_on;
  logic                             cmd_prbs_off;
  logic                             done_stage_r;
  logic                             done_r;

  // Staging
  block_t                           stage_r         [STAGE_DEPTH];
  block_t                           stage_nxt       [STAGE_DEPTH];
  logic        [       STAGE_W-1:0] stage_count_r;
  logic        [       STAGE_W-1:0] stage_count_nxt;
  logic        [       STAGE_W-1:0] take_count;
  logic                             frame_open_r;
  logic                             frame_open_nxt;
  logic                             accept;
  logic                             boundary;
  logic                             hold_boundary;
  logic                             ready_r;

  // Round choice
  round_e                           round;
  logic                             marker_due;
  logic        [     NUM_LANES-1:0] active_mask;
  logic        [     NUM_LANES-1:0] target_mask;
  logic        [     NUM_LANES-1:0] round_mask;
  logic        [     NUM_LANES-1:0] lane_free;
  logic                             round_free;
  logic                             on_free;
  logic                             go;
  logic                             round_marker;
  logic                             round_done;
  logic        [     NUM_LANES-1:0] prep;
  logic        [     NUM_LANES-1:0] prep_frame;
  logic        [     NUM_LANES-1:0] prep_marker;
  logic                             prep_prbs;
  logic                             marker_last;
  lanes_e                           marker_lanes;

  // Round outputs
  logic                             marker_stage_r;
  logic                             marker_round_r;
  bond_state_t                      state_r;

  // Decode the command
  // The command is held until its done pulse, two cycles after its last round
  // is chosen, so it is ignored while that pulse is on the way.
  assign cmd_live = i_cmd_valid && !done_stage_r && !done_r;
  assign cmd_bond = cmd_live && (i_cmd.cmd == CMD_BOND);
  assign cmd_resize = cmd_live && (i_cmd.cmd == CMD_RESIZE);
  assign cmd_unbond = cmd_live && (i_cmd.cmd == CMD_UNBOND);
  assign cmd_prbs_on = cmd_live && (i_cmd.cmd == CMD_PRBS_ON);
  assign cmd_prbs_off = cmd_live && (i_cmd.cmd == CMD_PRBS_OFF);

  // Find the frame boundary
  assign accept = i_valid && ready_r;
  assign boundary = !frame_open_r && (stage_count_r == '0) && !accept;
  assign marker_due = (since_marker_r >= i_am_period);
  assign active_mask = lane_mask(lanes_r);
  assign target_mask = lane_mask(i_cmd.lanes);

  // Choose the next round
  // A forced or last marker round also stands for a periodic one that is
  // due in the same round.
  always_comb begin
    if (!bonded_r) begin
      round = ROUND_BOND;
    end else if (cmd_resize && resize_open_r) begin
      round = ROUND_RESIZE;
    end else if (cmd_resize && boundary) begin
      round = ROUND_RESIZE_LAST;
    end else if (cmd_unbond && boundary) begin
      round = ROUND_UNBOND;
    end else if (marker_due) begin
      round = ROUND_MARKER;
    end else if (cmd_prbs_on && boundary) begin
      round = ROUND_PRBS_START;
    end else if (prbs_r && !cmd_prbs_off) begin
      round = ROUND_PRBS;
    end else begin
      round = ROUND_FRAME;
    end
  end

  always_comb begin
    unique case (round)
      ROUND_BOND, ROUND_RESIZE: round_mask = target_mask;
      ROUND_RESIZE_LAST: round_mask = active_mask | target_mask;
      default: round_mask = active_mask;
    endcase
  end

  // Offer the round once every lane concerned is free
  // Independent blocks still waiting hold CMD_BOND back, so that no
  // instance block or handover marker is left behind on a lane. Every lane
  // that is on must be free as well, because a lane that goes off in CMD_BOND
  // or CMD_RESIZE would otherwise still offer the block it holds.
  assign round_free = ((lane_free | ~round_mask) == ALL_LANES);
  assign on_free = ((lane_free | ~lane_on_r) == ALL_LANES);
  assign go = round_free && on_free && (bonded_r || (cmd_bond && (i_ind_valid == '0)));

  always_comb begin
    prep_frame   = '0;
    prep_marker  = '0;
    prep_prbs    = 1'b0;
    marker_last  = 1'b0;
    marker_lanes = lanes_r;
    round_marker = 1'b0;
    round_done   = 1'b0;
    unique case (round)
      ROUND_BOND, ROUND_RESIZE: begin
        prep_marker  = target_mask;
        marker_lanes = i_cmd.lanes;
        round_marker = 1'b1;
        round_done   = 1'b1;
      end
      ROUND_RESIZE_LAST: begin
        prep_marker  = active_mask;
        marker_last  = 1'b1;
        round_marker = 1'b1;
      end
      ROUND_UNBOND: begin
        prep_marker  = active_mask;
        marker_last  = 1'b1;
        round_marker = 1'b1;
        round_done   = 1'b1;
      end
      ROUND_MARKER: begin
        prep_marker  = active_mask;
        round_marker = 1'b1;
      end
      ROUND_PRBS_START: begin
        prep_prbs  = 1'b1;
        round_done = 1'b1;
      end
      ROUND_PRBS: begin
        prep_prbs = 1'b1;
      end
      default: begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          prep_frame[lane] = (STAGE_W'(lane) < take_count);
        end
        round_done = cmd_prbs_off;
      end
    endcase
  end

  assign prep = go ? round_mask : '0;

  // Update the mode in force
  always_comb begin
    bonded_nxt = bonded_r;
    prbs_nxt   = prbs_r;
    if (go) begin
      unique case (round)
        ROUND_BOND: bonded_nxt = 1'b1;
        ROUND_UNBOND: bonded_nxt = 1'b0;
        ROUND_PRBS_START: prbs_nxt = 1'b1;
        ROUND_FRAME: prbs_nxt = prbs_r && !cmd_prbs_off;
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bonded_r       <= 1'b0;
      lanes_r        <= LANES_1;
      prbs_r         <= 1'b0;
      lane_on_r      <= ALL_LANES;
      resize_open_r  <= 1'b0;
      marker_count_r <= '0;
      since_marker_r <= '0;
    end else begin
      bonded_r <= bonded_nxt;
      prbs_r   <= prbs_nxt;
      if (go) begin
        unique case (round)
          ROUND_BOND, ROUND_RESIZE: begin
            lanes_r       <= i_cmd.lanes;
            lane_on_r     <= target_mask;
            resize_open_r <= 1'b0;
          end
          ROUND_RESIZE_LAST: begin
            lane_on_r     <= active_mask | target_mask;
            resize_open_r <= 1'b1;
          end
          ROUND_UNBOND: begin
            lanes_r   <= LANES_1;
            lane_on_r <= ALL_LANES;
          end
          default: begin
          end
        endcase
        if (round_marker) begin
          marker_count_r <= marker_count_r + 1'b1;
          since_marker_r <= AM_PERIOD_W'(1);
        end else if (since_marker_r != '1) begin
          since_marker_r <= since_marker_r + 1'b1;
        end
      end
    end
  end

  // Stage the merged stream
  // Frames are taken only while one is open when a command waits for the
  // frame boundary, and none during PRBS mode.
  assign take_count = (stage_count_r < lane_count(lanes_r)) ? stage_count_r : lane_count(lanes_r);
  assign frame_open_nxt = accept ? !i_item.last : frame_open_r;
  assign hold_boundary = (cmd_resize || cmd_unbond || cmd_prbs_on) && !(go && round_done);

  always_comb begin
    stage_nxt = stage_r;
    stage_count_nxt = stage_count_r;
    if (go && round == ROUND_FRAME) begin
      for (int entry = 0; entry < STAGE_DEPTH; entry++) begin
        for (int shift = 1; shift <= STAGE_DEPTH; shift++) begin
          if (take_count == STAGE_W'(shift) && entry + shift < STAGE_DEPTH) begin
            stage_nxt[entry] = stage_r[entry+shift];
          end
        end
      end
      stage_count_nxt = stage_count_r - take_count;
    end
    if (accept) begin
      stage_nxt[stage_count_nxt[LANE_W-1:0]] = i_item.block;
      stage_count_nxt = stage_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_count_r <= '0;
      frame_open_r  <= 1'b0;
      ready_r       <= 1'b0;
    end else begin
      stage_count_r <= stage_count_nxt;
      frame_open_r <= frame_open_nxt;
      ready_r       <= bonded_nxt && (stage_count_nxt < STAGE_W'(STAGE_DEPTH))
          && !(prbs_nxt && !cmd_prbs_off) && !(hold_boundary && !frame_open_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r <= stage_nxt;
  end

  assign o_ready = ready_r;

  // Lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    tgr_agg_lane #(
        .LANE(lane)
    ) u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_bonded      (bonded_r),
        .i_bonded_nxt  (bonded_nxt),
        .o_free        (lane_free[lane]),
        .i_prep        (prep[lane]),
        .i_prep_frame  (prep_frame[lane]),
        .i_prep_marker (prep_marker[lane]),
        .i_prep_prbs   (prep_prbs),
        .i_prbs_restart(round == ROUND_PRBS_START),
        .i_frame_block (stage_r[lane]),
        .i_marker_last (marker_last),
        .i_marker_lanes(marker_lanes),
        .i_marker_count(marker_count_r),
        .i_ind_valid   (i_ind_valid[lane]),
        .i_ind         (i_ind[lane]),
        .o_ind_ready   (o_ind_ready[lane]),
        .o_lane_valid  (o_lane_valid[lane]),
        .o_lane_block  (o_lane_block[lane]),
        .i_lane_ready  (i_lane_ready[lane])
    );
  end

  // Report the round when it is offered
  // A round is offered two cycles after it is chosen, and the state and the
  // pulses follow it by the same delay.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_stage_r   <= 1'b0;
      done_r         <= 1'b0;
      marker_stage_r <= 1'b0;
      marker_round_r <= 1'b0;
      state_r        <= '{mode: '{prbs: 1'b0, lanes: LANES_1, bonded: 1'b0}, lane_on: ALL_LANES};
    end else begin
      done_stage_r        <= go && round_done;
      done_r              <= done_stage_r;
      marker_stage_r      <= go && round_marker;
      marker_round_r      <= marker_stage_r;
      state_r.mode.bonded <= bonded_r;
      state_r.mode.lanes  <= lanes_r;
      state_r.mode.prbs   <= prbs_r;
      state_r.lane_on     <= lane_on_r;
    end
  end

  assign o_cmd_done = done_r;
  assign o_marker_round = marker_round_r;
  assign o_state = state_r;

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_LANES-1:0] lane_valid_r;
  logic [NUM_LANES-1:0] rose;
  logic                 cmd_live_r;
  logic                 cmd_first;
  logic                 bond_chosen;
  logic                 bond_chosen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r  <= '0;
      cmd_live_r    <= 1'b0;
      bond_chosen_r <= 1'b0;
    end else begin
      lane_valid_r  <= o_lane_valid;
      cmd_live_r    <= cmd_live;
      bond_chosen_r <= bond_chosen;
    end
  end

  assign rose = o_lane_valid & ~lane_valid_r;
  assign cmd_first = cmd_live && !cmd_live_r;
  assign bond_chosen = go && !bonded_r;

  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && !o_ready |=> i_valid && $stable(
      i_item
  ))
  else $error("tgr_agg_bond: merged block changed while stalled");

  a_cmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_cmd_valid && !o_cmd_done |=> i_cmd_valid && $stable(
      i_cmd
  ))
  else $error("tgr_agg_bond: command changed before it was done");

  a_round_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_state.mode.bonded && (rose & o_state.lane_on) != '0
                   |-> (rose & o_state.lane_on) == o_state.lane_on)
  else $error("tgr_agg_bond: round not offered on every active lane at once");

  a_off_lanes_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_lane_valid & ~o_state.lane_on) == '0)
  else $error("tgr_agg_bond: lane that is off offered a block");

  // A block in the output or prepared register of a lane is offered in the
  // cycle the round of CMD_BOND is chosen or in the next.
  a_bond_lanes_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   bond_chosen || bond_chosen_r |-> o_lane_valid == '0)
  else $error("tgr_agg_bond: bonded mode entered while a lane held a block");

  a_stage_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_count_r <= STAGE_W'(STAGE_DEPTH))
  else $error("tgr_agg_bond: staging overrun");

  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept |-> stage_count_nxt <= STAGE_W'(STAGE_DEPTH))
  else $error("tgr_agg_bond: block accepted into full staging");

  a_cmd_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cmd_first |-> (i_cmd.cmd == CMD_BOND) == !bonded_r
                   && (i_cmd.cmd != CMD_PRBS_ON || !prbs_r)
                   && (i_cmd.cmd != CMD_PRBS_OFF || prbs_r)
                   && (!(i_cmd.cmd inside {CMD_RESIZE, CMD_UNBOND}) || !prbs_r))
  else $error("tgr_agg_bond: command %0d does not apply to the mode in force", i_cmd.cmd);

  a_marker_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   go && bonded_r && !round_marker |-> !marker_due)
  else $error("tgr_agg_bond: periodic marker round skipped");
`endif

endmodule
