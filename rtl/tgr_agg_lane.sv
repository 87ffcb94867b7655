// One lane of the bonded lane group

module tgr_agg_lane
  import tgr_agg_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Mode in force
    input logic i_bonded,
    input logic i_bonded_nxt,

    // Round blocks
    output logic                        o_free,
    input  logic                        i_prep,
    input  logic                        i_prep_frame,
    input  logic                        i_prep_marker,
    input  logic                        i_prep_prbs,
    input  logic                        i_prbs_restart,
    input  block_t                      i_frame_block,
    input  logic                        i_marker_last,
    input  lanes_e                      i_marker_lanes,
    input  logic   [MARKER_COUNT_W-1:0] i_marker_count,

    // Independent path
    input  logic       i_ind_valid,
    input  ind_block_t i_ind,
    output logic       o_ind_ready,

    // Lane
    output logic               o_lane_valid,
    output logic [BLOCK_W-1:0] o_lane_block,
    input  logic               i_lane_ready
);

  localparam int GAP_W = $clog2(BLOCK_CYCLES);
  localparam logic [GAP_W-1:0] GAP_TAKEN = GAP_W'(BLOCK_CYCLES - 1);
  localparam logic [GAP_W-1:0] GAP_PREP = GAP_W'(2);
  localparam logic [PAYLOAD_W-1:0] IDLE_PAYLOAD = {{(PAYLOAD_W - TYPE_W) {1'b0}}, BT_IDLE};

  typedef struct packed {
    logic [PAYLOAD_W-1:0] payload;
    logic [PRBS_W-1:0]    state;
  } prbs_t;

  // Scramble one payload, P[0] first
  // The history holds the last scrambled bits, most recent in bit 0.
  function automatic logic [PAYLOAD_W-1:0] scramble(logic [PAYLOAD_W-1:0] payload,
                                                    logic [SCRAMBLER_W-1:0] state);
    logic [  PAYLOAD_W-1:0] result;
    logic [SCRAMBLER_W-1:0] history;
    history = state;
    for (int bit_index = 0; bit_index < PAYLOAD_W; bit_index++) begin
      result[bit_index] = payload[bit_index] ^ history[SCRAMBLER_TAP-1] ^ history[SCRAMBLER_W-1];
      history = {history[SCRAMBLER_W-2:0], result[bit_index]};
    end
    return result;
  endfunction

  // Take the last payload bits sent into a scrambler history
  function automatic logic [SCRAMBLER_W-1:0] history_of(logic [PAYLOAD_W-1:0] payload);
    logic [SCRAMBLER_W-1:0] history;
    for (int bit_index = 0; bit_index < SCRAMBLER_W; bit_index++) begin
      history[bit_index] = payload[PAYLOAD_W-1-bit_index];
    end
    return history;
  endfunction

  // Run the PRBS-31 generator for one payload, P[0] first
  function automatic prbs_t prbs_payload(logic [PRBS_W-1:0] state);
    prbs_t result;
    logic [PRBS_W-1:0] history;
    history = state;
    for (int bit_index = 0; bit_index < PAYLOAD_W; bit_index++) begin
      result.payload[bit_index] = history[PRBS_W-1] ^ history[PRBS_TAP-1];
      history = {history[PRBS_W-2:0], result.payload[bit_index]};
    end
    result.state = history;
    return result;
  endfunction

  // Lay out a marker of this lane
  function automatic logic [PAYLOAD_W-1:0] marker_payload(lanes_e lanes, logic last,
                                                          logic [MARKER_COUNT_W-1:0] count);
    logic [PAYLOAD_W-1:0] payload;
    payload = '0;
    payload[TYPE_W-1:0] = BT_MARKER;
    payload[MARKER_LANE_LSB+:LANE_W] = LANE_W'(LANE);
    payload[MARKER_LANES_LSB+:2] = lanes;
    payload[MARKER_LAST_BIT] = last;
    payload[MARKER_COUNT_LSB+:MARKER_COUNT_W] = count;
    payload[MARKER_PATTERN_LSB+:MARKER_PATTERN_W] = MARKER_PATTERN;
    return payload;
  endfunction

  // Block timing
  logic                    take;
  logic  [      GAP_W-1:0] gap_r;
  logic                    slot;

  // Block preparation
  logic                    first_idle_r;
  logic                    handover_r;
  logic                    first_prep;
  logic                    handover_prep;
  logic                    prep;
  logic                    prep_pending_r;
  logic  [  PAYLOAD_W-1:0] prep_payload;
  logic  [            1:0] prep_sync;
  logic                    prep_plain;
  logic                    prep_closing;
  logic  [  PAYLOAD_W-1:0] prep_payload_r;
  logic  [            1:0] prep_sync_r;
  logic                    prep_plain_r;
  logic                    prep_closing_r;
  prbs_t                   prbs_next;
  logic  [     PRBS_W-1:0] prbs_r;

  // Independent path
  logic                    ind_ready_r;
  logic                    ind_take;

  // Scrambler and output register
  logic                    load;
  logic  [  PAYLOAD_W-1:0] load_payload;
  logic  [            1:0] load_sync;
  logic                    load_scramble;
  logic  [  PAYLOAD_W-1:0] sent_payload;
  logic  [SCRAMBLER_W-1:0] scrambler_r;
  logic                    valid_r;
  logic  [    BLOCK_W-1:0] block_r;

  // Count the cycles since the last take
  assign take = valid_r && i_lane_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
    end else if (take) begin
      gap_r <= GAP_TAKEN;
    end else if (gap_r != '0) begin
      gap_r <= gap_r - 1'b1;
    end
  end

  // Find a free slot
  // A block prepared in a slot reaches the output register in the next
  // cycle, so the slot opens two cycles before the earliest offer.
  assign ind_take = ind_ready_r && i_ind_valid;
  assign slot = !valid_r && (gap_r <= GAP_PREP) && !prep_pending_r && !ind_take;

  // Decide the blocks the lane sends on its own
  // A handover marker goes in front of a scrambled instance block whenever
  // the lane history may differ from the instance history.
  assign first_prep = slot && first_idle_r;
  assign handover_prep = slot && !first_idle_r && !i_bonded && handover_r && i_ind_valid
      && !i_ind.raw;
  assign o_free = slot && !first_idle_r && !handover_prep;
  assign prep = first_prep || handover_prep || i_prep;

  // Start the generator from all ones on entry
  assign prbs_next = prbs_payload(i_prbs_restart ? '1 : prbs_r);

  // Lay out the prepared block
  always_comb begin
    prep_payload = IDLE_PAYLOAD;
    prep_sync    = SYNC_CTRL;
    prep_plain   = 1'b0;
    prep_closing = 1'b0;
    if (first_prep) begin
      prep_payload = IDLE_PAYLOAD;
    end else if (handover_prep) begin
      prep_payload = marker_payload(LANES_4, 1'b1, i_marker_count);
      prep_closing = 1'b1;
    end else if (i_prep_marker) begin
      prep_payload = marker_payload(i_marker_lanes, i_marker_last, i_marker_count);
      prep_closing = i_marker_last;
    end else if (i_prep_prbs) begin
      prep_payload = prbs_next.payload;
      prep_sync    = SYNC_DATA;
      prep_plain   = 1'b1;
    end else if (i_prep_frame) begin
      prep_payload = i_frame_block.payload;
      prep_sync    = i_frame_block.sync;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_idle_r   <= 1'b1;
      prep_pending_r <= 1'b0;
    end else begin
      prep_pending_r <= prep;
      if (first_prep) begin
        first_idle_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (prep) begin
      prep_payload_r <= prep_payload;
      prep_sync_r    <= prep_sync;
      prep_plain_r   <= prep_plain;
      prep_closing_r <= prep_closing;
    end
    if (prep && prep_plain) begin
      prbs_r <= prbs_next.state;
    end
  end

  // Open the independent path one cycle ahead
  // A waiting raw block passes while the handover flag is set, because only
  // a scrambled block needs the marker in front of it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ind_ready_r <= 1'b0;
    end else begin
      ind_ready_r <= !i_bonded_nxt && !first_idle_r && slot && !prep
          && (!handover_r || (i_ind_valid && i_ind.raw));
    end
  end

  assign o_ind_ready = ind_ready_r;

  // Scramble the block that enters the output register
  assign load = prep_pending_r || ind_take;
  assign load_payload = ind_take ? i_ind.block.payload : prep_payload_r;
  assign load_sync = ind_take ? i_ind.block.sync : prep_sync_r;
  assign load_scramble = ind_take ? i_ind.raw : !prep_plain_r;
  assign sent_payload = load_scramble ? scramble(load_payload, scrambler_r) : load_payload;

  // Offer the block and keep the last payload bits sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= 1'b0;
      scrambler_r <= '1;
      handover_r  <= 1'b1;
    end else begin
      if (load) begin
        valid_r     <= 1'b1;
        scrambler_r <= history_of(sent_payload);
        handover_r  <= ind_take ? i_ind.raw : !prep_closing_r;
      end else if (take) begin
        valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      block_r <= {sent_payload, load_sync};
    end
  end

  // Drive the lane
  // The valid is gated by the reset itself, so no block is offered in the
  // first cycle of a reset either.
  assign o_lane_valid = valid_r && i_rst_n;
  assign o_lane_block = block_r;

  // Assertions
`ifndef SYNTHESIS
  logic                   sent_any_r;
  logic                   plain_allowed_r;
  logic [  PAYLOAD_W-1:0] plain_payload_r;
  logic [SCRAMBLER_W-1:0] history_before_r;

  // Descramble one payload serially, as a receiver does
  function automatic logic [PAYLOAD_W-1:0] descramble(logic [PAYLOAD_W-1:0] payload,
                                                      logic [SCRAMBLER_W-1:0] state);
    logic [  PAYLOAD_W-1:0] result;
    logic [SCRAMBLER_W-1:0] history;
    history = state;
    for (int bit_index = 0; bit_index < PAYLOAD_W; bit_index++) begin
      result[bit_index] = payload[bit_index] ^ history[SCRAMBLER_TAP-1] ^ history[SCRAMBLER_W-1];
      history = {history[SCRAMBLER_W-2:0], payload[bit_index]};
    end
    return result;
  endfunction

  // Record what each offered block was made from
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_any_r <= 1'b0;
    end else if (load) begin
      sent_any_r       <= 1'b1;
      plain_allowed_r  <= ind_take ? !i_ind.raw : prep_plain_r;
      plain_payload_r  <= load_payload;
      history_before_r <= scrambler_r;
    end
  end

  a_block_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lane_valid && !i_lane_ready |=> o_lane_valid && $stable(
      o_lane_block
  ))
  else $error("tgr_agg_lane %0d: block changed while stalled", LANE);

  a_block_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take |=> !o_lane_valid [* (BLOCK_CYCLES - 1)])
  else $error("tgr_agg_lane %0d: block offered within six cycles of a take", LANE);

  a_scrambled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lane_valid && !plain_allowed_r |-> descramble(
      o_lane_block[BLOCK_W-1:2], history_before_r
  ) == plain_payload_r)
  else $error("tgr_agg_lane %0d: block left the lane unscrambled", LANE);

  a_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lane_valid && plain_allowed_r |-> o_lane_block[BLOCK_W-1:2] == plain_payload_r)
  else $error("tgr_agg_lane %0d: PRBS or instance block changed", LANE);

  a_scrambler_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_any_r |-> scrambler_r == history_of(
      o_lane_block[BLOCK_W-1:2]
  ))
  else $error("tgr_agg_lane %0d: scrambler state is not the last payload bits sent", LANE);

  a_reset_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sent_any_r |-> scrambler_r == '1)
  else $error("tgr_agg_lane %0d: scrambler left all ones before the first block", LANE);

  a_prep_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_prep |-> o_free)
  else $error("tgr_agg_lane %0d: round block prepared outside a free slot", LANE);

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(prep_pending_r && ind_take))
  else $error("tgr_agg_lane %0d: two blocks loaded in one cycle", LANE);

  a_load_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !valid_r)
  else $error("tgr_agg_lane %0d: block loaded over an offered block", LANE);

  a_handover_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ind_take && !i_ind.raw |-> !handover_r)
  else $error("tgr_agg_lane %0d: instance block sent without a handover marker", LANE);

  a_ind_independent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ind_take |-> !i_bonded)
  else $error("tgr_agg_lane %0d: independent block taken in bonded mode", LANE);
`endif

endmodule
