// Lane aggregator top

module tgr_agg
  import tgr_agg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_presetn,

    // Instance lanes
    input  logic [NUM_SOURCES-1:0] i_src_rst_n,
    input  logic [NUM_SOURCES-1:0] i_src_valid,
    input  logic [    BLOCK_W-1:0] i_src_block[NUM_SOURCES],
    output logic [NUM_SOURCES-1:0] o_src_ready,
    input  logic [NUM_SOURCES-1:0] i_src_raw,
    output logic                   o_raw_req,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [AGG_ADDR_W-1:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [          31:0] o_prdata,
    output logic                  o_pslverr,

    // Lanes
    output logic [NUM_LANES-1:0] o_lane_valid,
    output logic [  BLOCK_W-1:0] o_lane_block[NUM_LANES],
    input  logic [NUM_LANES-1:0] i_lane_ready
);

  // Handshakes seen by the units
  logic         [NUM_SOURCES-1:0] src_valid;
  logic         [NUM_SOURCES-1:0] src_ready;
  logic         [  NUM_LANES-1:0] lane_valid;
  logic         [  NUM_LANES-1:0] lane_ready;

  // Staged blocks and levels
  logic         [NUM_SOURCES-1:0] stage_valid;
  block_t                         stage_block  [NUM_SOURCES];
  logic         [NUM_SOURCES-1:0] stage_ready;
  logic         [NUM_SOURCES-1:0] stage_raw;

  // FIFO heads
  logic         [NUM_SOURCES-1:0] head_valid;
  frame_block_t                   head         [NUM_SOURCES];
  logic         [NUM_SOURCES-1:0] pop;
  logic         [NUM_SOURCES-1:0] frame_ready;
  logic         [NUM_SOURCES-1:0] fifo_empty;
  logic         [NUM_SOURCES-1:0] proto_error;

  // Independent paths
  logic         [NUM_SOURCES-1:0] ind_valid;
  ind_block_t                     ind          [NUM_SOURCES];
  logic         [NUM_SOURCES-1:0] ind_ready;

  // Merged stream
  logic                           merge_valid;
  frame_block_t                   merge_item;
  logic                           merge_ready;
  logic                           merge_busy;
  logic         [NUM_SOURCES-1:0] frame_sent;
  logic                           abort_sent;

  // Mode control
  logic                           raw_req;
  logic                           raw_to_fifo;
  scr_route_e                     scr_route;
  logic                           cmd_valid;
  bond_cmd_t                      cmd;
  logic                           cmd_done;
  bond_state_t                    bond_state;
  logic                           marker_round;

  // Register file
  agg_config_t                    config_value;
  agg_status_t                    status;
  agg_inc_t                       inc;

  // Close the ports during the core reset
  // The units reset synchronously, so the handshakes are also cut on the way
  // in. No unit then sees a transfer in the first cycle of a reset.
  assign src_valid    = i_src_valid & {NUM_SOURCES{i_rst_n}};
  assign o_src_ready  = src_ready & {NUM_SOURCES{i_rst_n}};
  assign lane_ready   = i_lane_ready & {NUM_LANES{i_rst_n}};
  assign o_lane_valid = lane_valid & {NUM_LANES{i_rst_n}};
  assign o_raw_req    = raw_req || !i_rst_n;

  // Register the blocks and levels of each source
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_in
    tgr_agg_in u_in (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_src_rst_n(i_src_rst_n[source]),
        .i_valid    (src_valid[source]),
        .i_block    (i_src_block[source]),
        .o_ready    (src_ready[source]),
        .i_raw      (i_src_raw[source]),
        .o_valid    (stage_valid[source]),
        .o_block    (stage_block[source]),
        .i_ready    (stage_ready[source]),
        .o_raw      (stage_raw[source])
    );
  end

  // Queue the blocks of each source
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_src
    tgr_agg_src #(
        .SOURCE(source)
    ) u_src (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_src_rst_n  (i_src_rst_n[source]),
        .i_valid      (stage_valid[source]),
        .i_block      (stage_block[source]),
        .o_ready      (stage_ready[source]),
        .i_raw        (stage_raw[source]),
        .i_raw_to_fifo(raw_to_fifo),
        .i_scr_route  (scr_route),
        .i_start_level(config_value.start_level),
        .o_head_valid (head_valid[source]),
        .o_head       (head[source]),
        .i_pop        (pop[source]),
        .o_frame_ready(frame_ready[source]),
        .o_empty      (fifo_empty[source]),
        .o_ind_valid  (ind_valid[source]),
        .o_ind        (ind[source]),
        .i_ind_ready  (ind_ready[source]),
        .o_proto_error(proto_error[source])
    );
  end

  // Merge the frames
  tgr_agg_merge u_merge (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_head_valid (head_valid),
      .i_head       (head),
      .o_pop        (pop),
      .i_frame_ready(frame_ready),
      .o_valid      (merge_valid),
      .o_item       (merge_item),
      .i_ready      (merge_ready),
      .o_busy       (merge_busy),
      .o_frame_sent (frame_sent),
      .o_abort_sent (abort_sent)
  );

  // Drive the lanes
  tgr_agg_bond u_bond (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (merge_valid),
      .i_item        (merge_item),
      .o_ready       (merge_ready),
      .i_ind_valid   (ind_valid),
      .i_ind         (ind),
      .o_ind_ready   (ind_ready),
      .i_cmd_valid   (cmd_valid),
      .i_cmd         (cmd),
      .o_cmd_done    (cmd_done),
      .i_am_period   (config_value.am_period),
      .o_state       (bond_state),
      .o_marker_round(marker_round),
      .o_lane_valid  (lane_valid),
      .o_lane_block  (o_lane_block),
      .i_lane_ready  (lane_ready)
  );

  // Control the mode
  tgr_agg_mode u_mode (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mode       (config_value.mode),
      .i_src_raw    (stage_raw),
      .i_fifo_empty (fifo_empty),
      .i_merge_busy (merge_busy),
      .i_bond_state (bond_state),
      .o_raw_req    (raw_req),
      .o_raw_to_fifo(raw_to_fifo),
      .o_scr_route  (scr_route),
      .o_cmd_valid  (cmd_valid),
      .o_cmd        (cmd),
      .i_cmd_done   (cmd_done),
      .o_status     (status)
  );

  // Collect the counter increments
  // Pulses of the core units are dropped in the core reset, when the units
  // may still show the state of the cycle before.
  always_comb begin
    inc = '0;
    if (i_rst_n) begin
      inc.frame_sent   = frame_sent;
      inc.proto_error  = proto_error;
      inc.abort_sent   = abort_sent;
      inc.marker_round = marker_round;
    end
  end

  // Hold the registers
  tgr_agg_csr u_csr (
      .i_clk    (i_clk),
      .i_presetn(i_presetn),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .i_paddr  (i_paddr),
      .i_pwdata (i_pwdata),
      .i_pstrb  (i_pstrb),
      .i_pprot  (i_pprot),
      .o_pready (o_pready),
      .o_prdata (o_prdata),
      .o_pslverr(o_pslverr),
      .o_config (config_value),
      .i_status (status),
      .i_inc    (inc)
  );

  // Assertions
`ifndef SYNTHESIS
  // Ports closed in the core reset
  a_src_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_src_ready == '0)
  else $error("tgr_agg: source ready in the core reset");

  a_lane_valid_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_lane_valid == '0)
  else $error("tgr_agg: lane block offered in the core reset");

  a_raw_req_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_raw_req)
  else $error("tgr_agg: raw request clear in the core reset");

  // Lane blocks held until taken
  // The checks inside generate loops keep their own copy of the cycle before,
  // because Verilator 5.052 gives $past of a signal declared inside a loop
  // the value of the first iteration.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_check
    logic stalled_r;
    logic [BLOCK_W-1:0] block_r;

    always_ff @(posedge i_clk) begin
      stalled_r <= i_rst_n && o_lane_valid[lane] && !i_lane_ready[lane];
      block_r   <= o_lane_block[lane];
    end

    a_lane_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     stalled_r |-> o_lane_valid[lane] && o_lane_block[lane] == block_r)
    else $error("tgr_agg: lane %0d block changed while stalled", lane);
  end

  // Source routing at the input stage outputs
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_src_check
    logic port_take;
    logic take;
    logic to_lane;
    logic to_fifo;
    logic lane_take_r;
    logic scr_take_r;
    logic [BLOCK_W-1:0] block_r;
    logic early_r;
    logic early_lane_r;
    logic early_scr_r;
    logic [BLOCK_W-1:0] port_block_r;
    logic [BLOCK_W-1:0] early_block_r;

    assign port_take = i_src_valid[source] && o_src_ready[source];
    assign take      = stage_valid[source] && stage_ready[source];
    assign to_fifo   = stage_raw[source] && raw_to_fifo;
    assign to_lane   = stage_raw[source] ? !raw_to_fifo : (scr_route == SCR_LANE);

    always_ff @(posedge i_clk) begin
      lane_take_r <= i_rst_n && take && to_lane;
      scr_take_r  <= i_rst_n && take && to_lane && !stage_raw[source];
      block_r     <= stage_block[source];
    end

    // Follow a block taken into an empty stage to its lane register
    always_ff @(posedge i_clk) begin
      early_r       <= i_rst_n && i_src_rst_n[source] && port_take && !stage_valid[source];
      early_lane_r  <= i_rst_n && early_r && take && to_lane;
      early_scr_r   <= i_rst_n && early_r && take && to_lane && !stage_raw[source];
      port_block_r  <= i_src_block[source];
      early_block_r <= port_block_r;
    end

    // Scrambled blocks wait while the lanes are bonded
    a_scr_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     stage_valid[source] && !stage_raw[source] && scr_route == SCR_HOLD |->
                     !stage_ready[source])
    else $error("tgr_agg: scrambled block of source %0d taken while held", source);

    // Blocks bound for a lane go into its output register in the cycle they
    // leave the input stage, unchanged and with the raw mark of their level
    a_lane_block :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     take && to_lane |-> ind_valid[source] && ind_ready[source] &&
                     ind[source].block == stage_block[source])
    else $error("tgr_agg: block of source %0d changed on its way to the lane", source);

    a_lane_mark :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ind_valid[source] |-> ind[source].raw == stage_raw[source])
    else $error("tgr_agg: block of source %0d sent to its lane with the wrong raw mark", source);

    a_lane_own_take :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ind_valid[source] && ind_ready[source] |-> take && to_lane)
    else $error("tgr_agg: lane took a block that source %0d did not hand over", source);

    // One register stage from the input stage to the lane
    a_lane_stage :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_take_r |-> o_lane_valid[source])
    else
      $error(
          "tgr_agg: block of source %0d not offered in the cycle after it left its stage", source
      );

    a_lane_unchanged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     scr_take_r |-> o_lane_block[source] == block_r)
    else $error("tgr_agg: scrambled block of source %0d changed on its lane", source);

    // A block taken into an empty stage is offered in the second cycle after
    // its transfer when the lane register is free
    a_lane_next_cycle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) early_lane_r |-> o_lane_valid[source])
    else
      $error(
          "tgr_agg: block of source %0d not offered in the second cycle after its transfer", source
      );

    a_lane_early_block :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     early_scr_r |-> o_lane_block[source] == early_block_r)
    else
      $error("tgr_agg: scrambled block of source %0d not the one taken two cycles before", source);

    // Blocks bound for a FIFO never enter the independent path
    a_fifo_not_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take && to_fifo |-> !ind_valid[source])
    else $error("tgr_agg: FIFO-bound block of source %0d on the independent path", source);
  end
`endif

endmodule
