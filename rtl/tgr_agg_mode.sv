// Lane mode controller

module tgr_agg_mode
  import tgr_agg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Mode register and unit state
    input agg_mode_t                     i_mode,
    input logic        [NUM_SOURCES-1:0] i_src_raw,
    input logic        [NUM_SOURCES-1:0] i_fifo_empty,
    input logic                          i_merge_busy,
    input bond_state_t                   i_bond_state,

    // Routing of source blocks
    output logic       o_raw_req,
    output logic       o_raw_to_fifo,
    output scr_route_e o_scr_route,

    // Lane commands
    output logic      o_cmd_valid,
    output bond_cmd_t o_cmd,
    input  logic      i_cmd_done,

    // Status
    output agg_status_t o_status
);

  typedef enum logic [2:0] {
    ST_RECOVER = 3'd0,
    ST_RELEASE = 3'd1,
    ST_IDLE    = 3'd2,
    ST_WAIT    = 3'd3,
    ST_COMMAND = 3'd4
  } state_e;

  typedef enum logic [2:0] {
    STEP_NONE     = 3'd0,
    STEP_PRBS_OFF = 3'd1,
    STEP_LEAVE    = 3'd2,
    STEP_RESIZE   = 3'd3,
    STEP_ENTER    = 3'd4,
    STEP_PRBS_ON  = 3'd5
  } step_e;

  typedef struct packed {
    logic       raw_req;
    logic       raw_to_fifo;
    scr_route_e scr_route;
  } route_t;

  localparam agg_mode_t INDEPENDENT = '{prbs: 1'b0, lanes: LANES_1, bonded: 1'b0};

  // Controller state
  state_e state_r;
  state_e state_nxt;
  step_e step_r;
  step_e step_nxt;
  step_e step_choice;
  logic recovering_r;
  logic recovering_nxt;
  agg_mode_t mode_r;
  agg_mode_t mode_nxt;
  agg_mode_t mode_after_r;
  agg_mode_t mode_after_nxt;
  agg_mode_t mode_base;
  bond_cmd_t cmd_r;
  bond_cmd_t cmd_nxt;
  logic cmd_valid_r;
  logic cmd_valid_nxt;
  logic step_ready;
  logic phase_end;

  // Routing and status
  route_t route_r;
  route_t route_nxt;
  agg_status_t status_r;

  // Pick the first step toward the target
  function automatic step_e first_step(agg_mode_t in_force, agg_mode_t target);
    step_e step;
    if (in_force.prbs && (!target.prbs || !target.bonded || target.lanes != in_force.lanes)) begin
      step = STEP_PRBS_OFF;
    end else if (in_force.bonded && !target.bonded) begin
      step = STEP_LEAVE;
    end else if (in_force.bonded && target.lanes != in_force.lanes) begin
      step = STEP_RESIZE;
    end else if (!in_force.bonded && target.bonded) begin
      step = STEP_ENTER;
    end else if (in_force.bonded && target.prbs && !in_force.prbs) begin
      step = STEP_PRBS_ON;
    end else begin
      step = STEP_NONE;
    end
    return step;
  endfunction

  // Give the lane command of a step
  function automatic bond_cmd_t step_cmd(step_e step, lanes_e lanes, lanes_e target_lanes);
    bond_cmd_t cmd;
    cmd.lanes = lanes;
    unique case (step)
      STEP_PRBS_OFF: cmd.cmd = CMD_PRBS_OFF;
      STEP_LEAVE: cmd.cmd = CMD_UNBOND;
      STEP_RESIZE: begin
        cmd.cmd   = CMD_RESIZE;
        cmd.lanes = target_lanes;
      end
      STEP_ENTER: begin
        cmd.cmd   = CMD_BOND;
        cmd.lanes = target_lanes;
      end
      default: cmd.cmd = CMD_PRBS_ON;
    endcase
    return cmd;
  endfunction

  // Give the mode in force after a step
  function automatic agg_mode_t step_mode(step_e step, agg_mode_t in_force, lanes_e target_lanes);
    agg_mode_t mode;
    mode = in_force;
    unique case (step)
      STEP_PRBS_OFF: mode.prbs = 1'b0;
      STEP_LEAVE: mode = INDEPENDENT;
      STEP_RESIZE: mode.lanes = target_lanes;
      STEP_ENTER: mode = '{prbs: 1'b0, lanes: target_lanes, bonded: 1'b1};
      default: mode.prbs = 1'b1;
    endcase
    return mode;
  endfunction

  // Route source blocks in one phase
  function automatic route_t phase_route(state_e state, step_e step, logic bonded,
                                         logic recovering);
    route_t route;
    unique case (state)
      ST_RECOVER: route = '{raw_req: 1'b1, raw_to_fifo: 1'b0, scr_route: SCR_DROP};
      ST_RELEASE: route = '{raw_req: 1'b0, raw_to_fifo: 1'b0, scr_route: SCR_LANE};
      ST_IDLE: begin
        if (bonded) begin
          route = '{raw_req: 1'b1, raw_to_fifo: 1'b1, scr_route: SCR_HOLD};
        end else begin
          route = '{raw_req: 1'b0, raw_to_fifo: 1'b0, scr_route: SCR_LANE};
        end
      end
      default: begin
        if (step == STEP_ENTER) begin
          route = '{
              raw_req: 1'b1,
              raw_to_fifo: 1'b1,
              scr_route: recovering ? SCR_DROP : SCR_LANE
          };
        end else if (step == STEP_LEAVE) begin
          route = '{raw_req: 1'b0, raw_to_fifo: 1'b1, scr_route: SCR_HOLD};
        end else begin
          route = '{raw_req: 1'b1, raw_to_fifo: 1'b1, scr_route: SCR_HOLD};
        end
      end
    endcase
    return route;
  endfunction

  // Give the lanes that are on in a mode
  function automatic logic [NUM_LANES-1:0] lanes_on(logic bonded, lanes_e lanes_code);
    logic [NUM_LANES-1:0] lanes;
    if (!bonded || lanes_code == LANES_4) begin
      lanes = '1;
    end else if (lanes_code == LANES_2) begin
      lanes = NUM_LANES'(2'b11);
    end else begin
      lanes = NUM_LANES'(1'b1);
    end
    return lanes;
  endfunction

  // Check the condition that lets a step issue its command
  always_comb begin
    unique case (step_r)
      STEP_ENTER: step_ready = &i_src_raw;
      STEP_LEAVE: step_ready = !(|i_src_raw) && (&i_fifo_empty) && !i_merge_busy;
      default: step_ready = 1'b1;
    endcase
  end

  // Choose the next step from the mode that holds after this cycle
  // The choice reads the mode after the running command before its done
  // pulse arrives, so the pulse only selects and does not feed the compare.
  assign mode_base   = (state_r == ST_COMMAND) ? mode_after_r : mode_r;
  assign step_choice = first_step(mode_base, i_mode);

  // Advance the phase
  always_comb begin
    state_nxt      = state_r;
    step_nxt       = step_r;
    recovering_nxt = recovering_r;
    mode_nxt       = mode_r;
    mode_after_nxt = mode_after_r;
    cmd_nxt        = cmd_r;
    cmd_valid_nxt  = cmd_valid_r;
    phase_end      = 1'b0;

    unique case (state_r)
      ST_RECOVER: begin
        if (&i_src_raw) begin
          state_nxt = ST_RELEASE;
        end
      end
      ST_RELEASE: begin
        if (!(|i_src_raw)) begin
          phase_end = 1'b1;
        end
      end
      ST_IDLE: begin
        phase_end = 1'b1;
      end
      ST_WAIT: begin
        if (step_ready) begin
          state_nxt     = ST_COMMAND;
          cmd_valid_nxt = 1'b1;
        end
      end
      default: begin
        if (i_cmd_done) begin
          phase_end     = 1'b1;
          mode_nxt      = mode_after_r;
          cmd_valid_nxt = 1'b0;
        end
      end
    endcase

    // Start the next step or rest
    if (phase_end) begin
      recovering_nxt = 1'b0;
      if (step_choice == STEP_NONE) begin
        state_nxt = ST_IDLE;
        step_nxt  = STEP_NONE;
      end else begin
        state_nxt      = ST_WAIT;
        step_nxt       = step_choice;
        cmd_nxt        = step_cmd(step_choice, mode_base.lanes, i_mode.lanes);
        mode_after_nxt = step_mode(step_choice, mode_base, i_mode.lanes);
      end
    end
  end

  assign route_nxt = phase_route(state_nxt, step_nxt, mode_nxt.bonded, recovering_nxt);

  // Hold the controller state
  // In reset the recovery target follows MODE, so that the routing of the
  // first cycle after the reset already matches it. A source takes a block
  // into its independent stage even while the lane is not ready, so the
  // target cannot wait for a cycle after the reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= i_mode.bonded ? ST_WAIT : ST_RECOVER;
      step_r       <= i_mode.bonded ? STEP_ENTER : STEP_NONE;
      recovering_r <= 1'b1;
      mode_r       <= INDEPENDENT;
      mode_after_r <= step_mode(STEP_ENTER, INDEPENDENT, i_mode.lanes);
      cmd_r        <= step_cmd(STEP_ENTER, LANES_1, i_mode.lanes);
      cmd_valid_r  <= 1'b0;
      route_r      <= '{raw_req: 1'b1, raw_to_fifo: i_mode.bonded, scr_route: SCR_DROP};
    end else begin
      state_r      <= state_nxt;
      step_r       <= step_nxt;
      recovering_r <= recovering_nxt;
      mode_r       <= mode_nxt;
      mode_after_r <= mode_after_nxt;
      cmd_r        <= cmd_nxt;
      cmd_valid_r  <= cmd_valid_nxt;
      route_r      <= route_nxt;
    end
  end

  // Register the status fields
  // RAW and LANE_ON are sampled here, so they show the levels and the lanes
  // of the cycle before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '{mode: INDEPENDENT, change: 1'b1, raw: i_src_raw, lane_on: '1};
    end else begin
      status_r <= '{
          mode: mode_nxt,
          change: (state_nxt != ST_IDLE),
          raw: i_src_raw,
          lane_on: i_bond_state.lane_on
      };
    end
  end

  assign o_raw_req     = route_r.raw_req;
  assign o_raw_to_fifo = route_r.raw_to_fifo;
  assign o_scr_route   = route_r.scr_route;
  assign o_cmd_valid   = cmd_valid_r;
  assign o_cmd         = cmd_r;
  assign o_status      = status_r;

  // Assertions
`ifndef SYNTHESIS
  // Lane command handshake
  a_cmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cmd_valid && !i_cmd_done |=> o_cmd_valid && $stable(
      o_cmd
  ))
  else $error("tgr_agg_mode: lane command dropped or changed before done");

  a_done_with_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_done |-> o_cmd_valid)
  else $error("tgr_agg_mode: done without a lane command");

  a_cmd_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid && i_cmd_done |=> !o_cmd_valid)
  else $error("tgr_agg_mode: lane command issued in the cycle after done");

  a_cmd_in_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid == (state_r == ST_COMMAND))
  else $error("tgr_agg_mode: lane command outside the command phase");

  // Mode register within its range
  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_mode.lanes != 2'd3 && (!i_mode.prbs || i_mode.bonded))
  else $error("tgr_agg_mode: MODE out of range");

  // Raw request held in the recovery until every level shows raw
  a_recover_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   recovering_r && o_raw_req && !(&i_src_raw) |=> o_raw_req)
  else $error("tgr_agg_mode: raw request cleared before every level showed raw");

  // Recovery routing held to its target
  a_recover_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   recovering_r && state_r != ST_RELEASE |->
                   o_raw_req && o_scr_route == SCR_DROP &&
                   o_raw_to_fifo == (step_r == STEP_ENTER))
  else $error("tgr_agg_mode: recovery routing differs from its target");

  // Levels only move toward the request
  // The input stages show scrambled levels after a core reset, whatever the
  // request, so the first cycle after the reset is left out.
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_level
    a_level_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
        i_src_raw[source]
    ) && $past(
        i_rst_n
    ) |-> i_src_raw[source] == o_raw_req || i_src_raw[source] == $past(
        o_raw_req
    ))
    else $error("tgr_agg_mode: level %0d moved away from the request", source);
  end

  // Scrambled blocks reach a lane only while the lanes are independent
  a_scr_lane_independent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_scr_route == SCR_LANE |-> !mode_r.bonded)
  else $error("tgr_agg_mode: scrambled blocks routed to a bonded lane");

  // Bonded lanes see raw levels only, outside Leave
  a_bonded_raw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (mode_r.bonded && step_r != STEP_LEAVE) ||
                   (o_cmd_valid && o_cmd.cmd == CMD_BOND) |-> &i_src_raw)
  else $error("tgr_agg_mode: scrambled level while bonded");

  // Raw blocks take the independent path only in the recovery
  a_raw_independent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_raw_to_fifo && (|i_src_raw) |-> recovering_r)
  else $error("tgr_agg_mode: raw level with independent routing outside the recovery");

  a_leave_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cmd_valid && o_cmd.cmd == CMD_UNBOND |-> !(|i_src_raw) && (&i_fifo_empty))
  else $error("tgr_agg_mode: source blocks left behind the unbond command");

  // Status against the bond state
  a_status_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_status.change == (state_r != ST_IDLE))
  else $error("tgr_agg_mode: STATUS.CHANGE out of step with the controller");

  a_status_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_status.mode == mode_r)
  else $error("tgr_agg_mode: STATUS mode out of step with the controller");

  a_status_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!o_status.mode.prbs || o_status.mode.bonded) &&
                   (o_status.mode.bonded || o_status.mode.lanes == LANES_1))
  else $error("tgr_agg_mode: STATUS shows an impossible mode");

  a_bond_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_cmd_valid |->
                   i_bond_state.mode.bonded == mode_r.bonded &&
                   i_bond_state.mode.prbs == mode_r.prbs &&
                   (!mode_r.bonded || i_bond_state.mode.lanes == mode_r.lanes))
  else $error("tgr_agg_mode: bond state differs from the mode in force");

  a_bond_lanes_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_cmd_valid |->
                   i_bond_state.lane_on == lanes_on(
      mode_r.bonded, mode_r.lanes
  ))
  else $error("tgr_agg_mode: lanes on differ from the mode in force");
`endif

endmodule
