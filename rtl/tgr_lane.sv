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
    input  logic     i_raw,
    input  logic     i_svc_valid,
    input  service_t i_svc,
    output logic     o_svc_ready,

    // Blocks
    output logic        o_lane_valid,
    output logic [65:0] o_lane_block,
    input  logic        i_lane_ready,
    output logic        o_prbs_active,
    output logic        o_raw_active,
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
  logic slot_tick;
  logic gap_restart;
  logic pick_en;
  logic frame_en;

  // Raw mode
  logic raw_req_r;
  logic raw_r;
  logic raw_enter;
  logic raw_leave;
  logic raw_open;
  logic raw_pick;
  logic raw_direct;
  logic raw_hold;
  logic skid_r;
  logic skid_move;
  logic out_free;

  // Mode and block choice
  logic prbs_mode_r;
  logic prbs_mode;
  logic paced_pick;
  logic pick_open;
  logic svc_shut;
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
  // In raw mode the counter keeps running as the monitor slot timer. A slot
  // ends where a paced block would have been taken, so MON_PERIOD keeps the
  // same time base in both modes.
  assign take = o_lane_valid && i_lane_ready;
  assign slot_tick = raw_r && (gap_r == '0) && i_lane_ready;
  assign gap_restart = raw_r ? (slot_tick || raw_leave) : take;
  assign pick_en = i_rst_n && !raw_r && (gap_r == GAP_PICK);
  assign frame_en = !raw_r && (gap_r == GAP_FRAME);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= GAP_PICK;
    end else if (gap_restart) begin
      gap_r <= GAP_TAKEN;
    end else if (gap_r != '0) begin
      gap_r <= gap_r - 1'b1;
    end
  end

  // Follow the raw request between frames
  // The request is registered before it steers the pick, so that the input
  // reaches no ready of the sources. Raw mode is entered in a paced pick slot
  // and left once the last raw block has been taken.
  always_ff @(posedge i_clk) begin
    raw_req_r <= i_raw;
  end

  assign out_free = !valid_r || take;
  assign raw_enter = pick_en && !in_event_r && raw_req_r;
  assign raw_leave = raw_r && !raw_req_r && !in_event_r && !skid_r && out_free;
  assign raw_open = i_rst_n && raw_r && (in_event_r || raw_req_r) && !(skid_r && valid_r);
  assign paced_pick = pick_en && !raw_enter;

  // Choose the source of the next block
  // The mode follows the request only outside an event, so an event that has
  // started is finished before PRBS blocks go out. The idle after a reset or
  // after raw mode also goes out ahead of PRBS blocks.
  assign prbs_mode = !raw_r && !first_idle_r && (in_event_r ? prbs_mode_r : i_prbs);
  assign force_idle = first_idle_r || (prbs_mode_r && !prbs_mode);
  assign svc_due = (spacing_r == SPACING_DONE);
  assign pick_open = (paced_pick && !prbs_mode && !force_idle) || raw_open;
  // Keep service frames out of raw events
  // A raw stream goes to a frame checker that takes a service block inside
  // an event as an error, so in raw mode the event words win until the
  // trailer.
  assign svc_shut = raw_r && in_event_r;
  assign o_svc_ready = pick_open && !svc_shut && (svc_due || !i_word_valid);
  assign o_word_ready = pick_open && !(svc_due && i_svc_valid && !svc_shut);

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

  // Place a raw block in the output or the skid stage
  // A raw pick goes straight to the output register when it is free, so the
  // lane sends a block every cycle. The skid stage takes the pick while the
  // output is held, and the pick stops only when both are full.
  assign raw_pick   = raw_open && (pick != PICK_IDLE);
  assign raw_direct = raw_pick && !skid_r && out_free;
  assign raw_hold   = raw_pick && (skid_r || !out_free);
  assign skid_move  = skid_r && out_free;

  // Update the mode, event and spacing state
  // In reset the lane mode follows the request, so the requested mode holds
  // from the first cycle after the reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_r        <= i_raw;
      skid_r       <= 1'b0;
      prbs_mode_r  <= 1'b0;
      in_event_r   <= 1'b0;
      first_idle_r <= 1'b1;
      spacing_r    <= SPACING_DONE;
    end else begin
      if (raw_enter) begin
        raw_r       <= 1'b1;
        prbs_mode_r <= 1'b0;
      end else if (raw_leave) begin
        raw_r        <= 1'b0;
        first_idle_r <= 1'b1;
      end
      if (raw_hold) begin
        skid_r <= 1'b1;
      end else if (skid_move) begin
        skid_r <= 1'b0;
      end
      if (paced_pick) begin
        prbs_mode_r  <= prbs_mode;
        first_idle_r <= 1'b0;
      end
      if (paced_pick || raw_pick) begin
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
  end

  // Load the pick stage
  // A raw block in this stage has scramble_r low, so it moves to the output
  // unscrambled.
  always_ff @(posedge i_clk) begin
    if (paced_pick) begin
      payload_r  <= payload;
      sync_r     <= sync;
      scramble_r <= (pick != PICK_PRBS);
      if (pick == PICK_PRBS) begin
        prbs_r <= prbs_next.state;
      end
    end else if (raw_hold) begin
      payload_r  <= payload;
      sync_r     <= sync;
      scramble_r <= 1'b0;
    end
  end

  // Scramble and offer the block
  assign scrambled = scramble(payload_r, scrambler_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrambler_r <= '1;
      valid_r     <= 1'b0;
    end else begin
      if (frame_en || skid_move || raw_direct) begin
        valid_r <= 1'b1;
      end else if (take) begin
        valid_r <= 1'b0;
      end
      if (frame_en && scramble_r) begin
        scrambler_r <= scrambled.state;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (frame_en || skid_move) begin
      block_r <= {scramble_r ? scrambled.payload : payload_r, sync_r};
    end else if (raw_direct) begin
      block_r <= {payload, sync};
    end
  end

  // Drive the lane
  // The valid is gated by the reset itself, so no block is offered in the
  // first cycle of a reset either. The mode level shows the request during
  // the reset for the same reason.
  assign o_lane_valid  = valid_r && i_rst_n;
  assign o_lane_block  = block_r;
  assign o_block_tick  = raw_r ? slot_tick : take;
  assign o_prbs_active = prbs_mode_r;
  assign o_raw_active  = i_rst_n ? raw_r : i_raw;

  // Assertions
`ifndef SYNTHESIS
  a_block_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lane_valid && !i_lane_ready |=> o_lane_valid && $stable(
      o_lane_block
  ))
  else $error("tgr_lane: block changed while stalled");

  a_block_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lane_valid && !raw_r |-> gap_r == '0)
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

  a_raw_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_raw_active == i_raw)
  else $error("tgr_lane: mode level differs from the request in reset");

  a_raw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lane_valid && !i_lane_ready |=> $stable(
      o_raw_active
  ))
  else $error("tgr_lane: mode level changed under an offered block");

  a_raw_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) raw_enter || raw_leave |-> !in_event_r)
  else $error("tgr_lane: mode level changed inside an event");

  a_raw_no_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lane_valid && o_raw_active |-> !(o_lane_block[1:0] == SYNC_CTRL
                   && o_lane_block[9:2] == BT_IDLE))
  else $error("tgr_lane: idle offered in raw mode");

  a_raw_no_prbs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) raw_r |-> !prbs_mode_r)
  else $error("tgr_lane: PRBS mode in force in raw mode");

  logic [65:0] word_block;
  assign word_block = {i_word.payload, i_word.ctrl ? SYNC_CTRL : SYNC_DATA};

  a_raw_word_direct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   raw_direct && pick == PICK_WORD |=> o_lane_block == $past(
      word_block
  ))
  else $error("tgr_lane: raw word not sent as taken");

  a_raw_word_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   raw_hold && pick == PICK_WORD |=> !scramble_r && payload_r == $past(
      i_word.payload
  ))
  else $error("tgr_lane: raw word not held as taken");

  a_raw_skid_unscrambled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_r |-> !scramble_r)
  else $error("tgr_lane: scrambled block in the skid stage");

  a_raw_scrambler_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) raw_r |=> $stable(scrambler_r))
  else $error("tgr_lane: scrambler advanced in raw mode");

  a_raw_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) raw_hold |-> !skid_r || skid_move)
  else $error("tgr_lane: raw block written over the skid stage");

  a_raw_exit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) raw_leave |=> first_idle_r && !raw_r)
  else $error("tgr_lane: no idle due after raw mode");

  a_first_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   paced_pick && first_idle_r |-> pick == PICK_IDLE)
  else $error("tgr_lane: first block after a reset or raw mode is not an idle");
`endif

endmodule
