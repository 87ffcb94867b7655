// 64b/66b lane framer

module tgr_lane
  import tgr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lane words
    input  logic       i_word_valid,
    input  lane_word_t i_word,
    output logic       o_word_ready,

    // Mode and service frames
    input  logic     i_prbs,
    input  logic     i_svc_valid,
    input  service_t i_svc,
    output logic     o_svc_ready,

    // Blocks
    output logic        o_lane_valid,
    output logic [65:0] o_lane_block,
    input  logic        i_lane_ready,
    output logic        o_prbs_active,
    output logic        o_block_tick
);

  localparam int GAP_W = $clog2(BLOCK_CYCLES);
  localparam logic [GAP_W-1:0] GAP_PICK = GAP_W'(2);
  localparam logic [GAP_W-1:0] GAP_FRAME = GAP_W'(1);
  localparam logic [GAP_W-1:0] GAP_TAKEN = GAP_W'(BLOCK_CYCLES - 1);
  localparam int SPACING_W = $clog2(SERVICE_SPACING);
  localparam logic [SPACING_W-1:0] SPACING_DONE = SPACING_W'(SERVICE_SPACING - 1);
  localparam int SCRAMBLER_W = 58;
  localparam int SCRAMBLER_TAP = 39;
  localparam int PRBS_W = 31;
  localparam int PRBS_TAP = 28;

  typedef struct packed {
    logic [63:0] payload;
    logic [SCRAMBLER_W-1:0] state;
  } scrambled_t;

  typedef struct packed {
    logic [63:0] payload;
    logic [PRBS_W-1:0] state;
  } prbs_t;

  // Scramble one payload, P[0] first
  // The state holds the last scrambled bits, most recent in bit 0.
  function automatic scrambled_t scramble(logic [63:0] payload, logic [SCRAMBLER_W-1:0] state);
    scrambled_t result;
    logic [SCRAMBLER_W-1:0] history;
    history = state;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      result.payload[bit_index] = payload[bit_index] ^ history[SCRAMBLER_TAP-1]
          ^ history[SCRAMBLER_W-1];
      history = {history[SCRAMBLER_W-2:0], result.payload[bit_index]};
    end
    result.state = history;
    return result;
  endfunction

  // Run the PRBS-31 generator for one payload, P[0] first
  // Every payload bit is a new sequence bit, so the all-ones seed itself is
  // never sent.
  function automatic prbs_t prbs_payload(logic [PRBS_W-1:0] state);
    prbs_t result;
    logic [PRBS_W-1:0] history;
    history = state;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      result.payload[bit_index] = history[PRBS_W-1] ^ history[PRBS_TAP-1];
      history = {history[PRBS_W-2:0], result.payload[bit_index]};
    end
    result.state = history;
    return result;
  endfunction

  typedef enum logic [1:0] {
    PICK_IDLE = 2'd0,
    PICK_WORD = 2'd1,
    PICK_SERVICE = 2'd2,
    PICK_PRBS = 2'd3
  } pick_e;

  // Block timing
  logic [GAP_W-1:0] gap_r;
  logic take;
  logic pick_en;
  logic frame_en;

  // Mode and block choice
  logic prbs_mode_r;
  logic prbs_mode;
  logic in_event_r;
  logic first_idle_r;
  logic [SPACING_W-1:0] spacing_r;
  logic force_idle;
  logic svc_due;
  pick_e pick;
  prbs_t prbs_next;
  logic [PRBS_W-1:0] prbs_r;

  // Framing
  logic [63:0] payload_r;
  logic [63:0] payload;
  logic [1:0] sync_r;
  logic [1:0] sync;
  logic scramble_r;
  scrambled_t scrambled;
  logic [SCRAMBLER_W-1:0] scrambler_r;
  logic valid_r;
  logic [65:0] block_r;

  // Count the cycles between blocks
  assign take = o_lane_valid && i_lane_ready;
  assign pick_en = i_rst_n && (gap_r == GAP_PICK);
  assign frame_en = (gap_r == GAP_FRAME);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= GAP_PICK;
    end else if (take) begin
      gap_r <= GAP_TAKEN;
    end else if (gap_r != '0) begin
      gap_r <= gap_r - 1'b1;
    end
  end

  // Choose the source of the next block
  // The mode follows the request only outside an event, so an event that has
  // started is finished before PRBS blocks go out. The idle after a reset
  // also goes out ahead of PRBS blocks.
  assign prbs_mode = !first_idle_r && (in_event_r ? prbs_mode_r : i_prbs);
  assign force_idle = first_idle_r || (prbs_mode_r && !prbs_mode);
  assign svc_due = (spacing_r == SPACING_DONE);
  assign o_svc_ready = pick_en && !prbs_mode && !force_idle && (svc_due || !i_word_valid);
  assign o_word_ready = pick_en && !prbs_mode && !force_idle && !(svc_due && i_svc_valid);

  always_comb begin
    if (prbs_mode) begin
      pick = PICK_PRBS;
    end else if (o_svc_ready && i_svc_valid) begin
      pick = PICK_SERVICE;
    end else if (o_word_ready && i_word_valid) begin
      pick = PICK_WORD;
    end else begin
      pick = PICK_IDLE;
    end
  end

  // Start the generator from all ones on entry
  assign prbs_next = prbs_payload(prbs_mode_r ? prbs_r : '1);

  // Lay out the payload
  always_comb begin
    payload = {56'd0, BT_IDLE};
    sync    = SYNC_CTRL;
    unique case (pick)
      PICK_PRBS: begin
        payload = prbs_next.payload;
        sync    = SYNC_DATA;
      end
      PICK_SERVICE: begin
        payload = {i_svc.value, i_svc.addr, i_svc.kind, BT_SERVICE};
      end
      PICK_WORD: begin
        payload = i_word.payload;
        sync    = i_word.ctrl ? SYNC_CTRL : SYNC_DATA;
      end
      default: begin
      end
    endcase
  end

  // Update the mode, event and spacing state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prbs_mode_r  <= 1'b0;
      in_event_r   <= 1'b0;
      first_idle_r <= 1'b1;
      spacing_r    <= SPACING_DONE;
    end else if (pick_en) begin
      prbs_mode_r  <= prbs_mode;
      first_idle_r <= 1'b0;
      if (pick == PICK_WORD && i_word.ctrl) begin
        if (i_word.payload[7:0] == BT_HEADER) begin
          in_event_r <= 1'b1;
        end else if (i_word.payload[7:0] == BT_TRAILER) begin
          in_event_r <= 1'b0;
        end
      end
      if (pick == PICK_SERVICE) begin
        spacing_r <= '0;
      end else if (!svc_due) begin
        spacing_r <= spacing_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_en) begin
      payload_r  <= payload;
      sync_r     <= sync;
      scramble_r <= (pick != PICK_PRBS);
      if (pick == PICK_PRBS) begin
        prbs_r <= prbs_next.state;
      end
    end
  end

  // Scramble and offer the block
  assign scrambled = scramble(payload_r, scrambler_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrambler_r <= '1;
      valid_r     <= 1'b0;
    end else begin
      if (take) begin
        valid_r <= 1'b0;
      end else if (frame_en) begin
        valid_r <= 1'b1;
      end
      if (frame_en && scramble_r) begin
        scrambler_r <= scrambled.state;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (frame_en) begin
      block_r <= {scramble_r ? scrambled.payload : payload_r, sync_r};
    end
  end

  // Drive the lane
  // The valid is gated by the reset itself, so no block is offered in the
  // first cycle of a reset either.
  assign o_lane_valid  = valid_r && i_rst_n;
  assign o_lane_block  = block_r;
  assign o_block_tick  = take;
  assign o_prbs_active = prbs_mode_r;

  // Assertions
`ifndef SYNTHESIS
  a_block_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lane_valid && !i_lane_ready |=> o_lane_valid && $stable(
      o_lane_block
  ))
  else $error("tgr_lane: block changed while stalled");

  a_block_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lane_valid |-> gap_r == '0)
  else $error("tgr_lane: block offered too early");

  a_frame_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_en |-> !valid_r)
  else $error("tgr_lane: block framed over an offered block");

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(o_word_ready && i_word_valid && o_svc_ready && i_svc_valid))
  else $error("tgr_lane: word and service frame taken together");

  a_prbs_outside_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prbs_mode_r |-> !in_event_r)
  else $error("tgr_lane: PRBS mode inside an event");
`endif

endmodule
