// Lane receiver and serializer model

module tb_lane_rx
  import tgr_pkg::*;
  import tb_pkg::*;
  import tb_scoreboard_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_lane_valid,
    input  logic [65:0] i_lane_block,
    input  logic        i_lane_raw,
    output logic        o_lane_ready
);

  localparam int SCRAMBLER_W = 58;
  localparam int PRBS_W = 31;

  // Stall control
  bit force_stall = 0;
  bit random_low = 0;
  int random_left = 0;

  // Receiver state
  bit prbs_allowed = 0;
  logic [SCRAMBLER_W-1:0] descrambler;
  bit expect_idle = 0;
  bit in_event = 0;
  bit in_prbs = 0;
  tb_lane_event current;
  bit stream[$];
  int data_blocks;

  // PRBS check, one history per generator convention
  logic [PRBS_W-1:0] prbs_history_new;
  logic [PRBS_W-1:0] prbs_history_old;
  bit prbs_ok_new;
  bit prbs_ok_old;
  longint unsigned prbs_bits;

  // Statistics
  longint unsigned blocks = 0;
  longint unsigned event_blocks = 0;
  longint unsigned idle_blocks = 0;
  longint unsigned service_blocks = 0;
  longint unsigned prbs_blocks = 0;
  longint unsigned prbs_segments = 0;
  longint unsigned prbs_exits = 0;
  longint unsigned first_blocks = 0;
  longint unsigned waiting_blocks = 0;
  longint unsigned waiting_event_blocks = 0;
  longint unsigned waiting_idles_inside = 0;
  longint unsigned waiting_idles_outside = 0;
  longint unsigned waiting_service_inside = 0;
  longint unsigned waiting_service_outside = 0;
  longint unsigned events_seen = 0;
  longint unsigned empty_hits = 0;
  longint unsigned cut_events = 0;
  bit measure = 0;

  // Timing state
  bit have_take = 0;
  longint unsigned last_take = 0;
  bit ready_since_take = 0;
  bit last_take_raw = 0;
  logic prev_valid = 0;
  logic prev_ready = 0;
  logic prev_rst_n = 0;
  logic [65:0] prev_block = '0;

  // Drive ready on a random stall schedule
  always @(negedge i_clk) begin
    if (random_left == 0) begin
      random_left = int'(urange(1, 40));
      random_low  = int'(urange(0, 99)) < stall_percent;
    end
    random_left--;
    o_lane_ready <= !(force_stall || random_low);
  end

  // Descramble one payload, P[0] first
  function automatic logic [63:0] descramble(logic [63:0] raw);
    logic [63:0] payload;
    for (int i = 0; i < 64; i++) begin
      payload[i]  = raw[i] ^ descrambler[38] ^ descrambler[57];
      descrambler = {descrambler[SCRAMBLER_W-2:0], raw[i]};
    end
    return payload;
  endfunction

  // Payload of a block without advancing the descrambler
  function automatic logic [63:0] peek_payload(logic [65:0] block, bit raw_block);
    logic [SCRAMBLER_W-1:0] state;
    logic [63:0] payload;
    if (raw_block) return block[65:2];
    state = descrambler;
    for (int i = 0; i < 64; i++) begin
      payload[i] = block[2+i] ^ state[38] ^ state[57];
      state = {state[SCRAMBLER_W-2:0], block[2+i]};
    end
    return payload;
  endfunction

  // Report the offered block to the model while it settles a register-file reset
  function automatic void report_offer();
    logic [63:0] payload;
    bit service;
    payload = peek_payload(i_lane_block, i_lane_raw);
    service = i_lane_valid && i_lane_block[1:0] == SYNC_CTRL && payload[7:0] == BT_SERVICE;
    scoreboard_h.model.lane_offer(i_lane_valid, service, payload[15:8], payload[31:16],
                                  payload[63:32]);
  endfunction

  // Check one PRBS-31 block against both conventions of an all-ones start
  function automatic void prbs_block(logic [63:0] raw);
    logic expected;
    if (!in_prbs) begin
      in_prbs = 1;
      prbs_history_new = '1;
      prbs_history_old = '1;
      prbs_ok_new = 1;
      prbs_ok_old = 1;
      prbs_bits = 0;
      prbs_segments++;
      info("lane entered PRBS mode");
    end
    for (int i = 0; i < 64; i++) begin
      expected = prbs_history_new[30] ^ prbs_history_new[27];
      if (raw[i] != expected) prbs_ok_new = 0;
      prbs_history_new = {prbs_history_new[PRBS_W-2:0], raw[i]};
      if (prbs_bits < PRBS_W) begin
        if (raw[i] != 1'b1) prbs_ok_old = 0;
      end else begin
        expected = prbs_history_old[30] ^ prbs_history_old[27];
        if (raw[i] != expected) prbs_ok_old = 0;
      end
      prbs_history_old = {prbs_history_old[PRBS_W-2:0], raw[i]};
      prbs_bits++;
    end
    check(prbs_ok_new || prbs_ok_old, $sformatf("PRBS-31 payload wrong after %0d bits", prbs_bits));
    prbs_blocks++;
  endfunction

  // Pull bits of the hit stream, most significant first
  function automatic logic [31:0] pull(ref int position, input int width);
    logic [31:0] value;
    value = 0;
    for (int i = 0; i < width; i++) begin
      if (position < stream.size()) value = {value[30:0], stream[position]};
      else value = {value[30:0], 1'b0};
      position++;
    end
    return value;
  endfunction

  // Decode a node of the tree code into {first child, second child}
  function automatic logic [1:0] pull_node(ref int position);
    if (pull(position, 1) == 0) return 2'b01;
    if (pull(position, 1) == 0) return 2'b10;
    return 2'b11;
  endfunction

  // Decode the hits of the current event
  function automatic void decode_hits();
    int position;
    int offset;
    logic [ADDR_W-1:0] addr;
    logic [1:0] root;
    logic [1:0] pairs;
    logic [1:0] pixels;
    logic [PIXELS-1:0] hitmap;
    logic [31:0] tot;
    logic [FINE_W-1:0] fine;
    rec_t rec;
    position = 0;
    for (int n = 0; n < current.hit_count; n++) begin
      offset = int'(pull(position, OFFSET_W));
      addr   = ADDR_W'(pull(position, ADDR_W));
      fine   = current.send ? FINE_W'(pull(position, FINE_W)) : '0;
      root   = 2'(pull(position, 2));
      hitmap = 0;

      // Walk the tree, lower half first
      // A root of 00 ends the code with an empty hitmap and no ToT.
      for (int half = 0; half < 2; half++) begin
        if (root[1-half]) begin
          pairs = pull_node(position);
          for (int pair = 0; pair < 2; pair++) begin
            if (pairs[1-pair]) begin
              pixels = pull_node(position);
              hitmap[4*half+2*pair] = pixels[1];
              hitmap[4*half+2*pair+1] = pixels[0];
            end
          end
        end
      end
      if (hitmap == 0) empty_hits++;

      // Read the ToT of hit pixels
      tot = 0;
      for (int i = 0; i < PIXELS; i++) begin
        if (hitmap[i]) tot[4*i+:4] = 4'(pull(position, TOT_W));
      end
      rec.fine = fine;
      rec.addr = addr;
      rec.hitmap = hitmap;
      rec.tot = tot;
      rec.stamp = 0;
      current.hits.push_back(make_key(offset, rec, current.send));
    end

    // Check the padding and the block count
    check(position <= stream.size(), $sformatf(
          "event L1ID %0d: %0d hits need %0d bits, got %0d",
          current.l1id,
          current.hit_count,
          position,
          stream.size()
          ));
    check(data_blocks == (position + 63) / 64, $sformatf(
          "event L1ID %0d: %0d data blocks for %0d bits", current.l1id, data_blocks, position));
    for (int i = position; i < stream.size(); i++) begin
      if (stream[i]) begin
        check(0, $sformatf("event L1ID %0d: padding not zero", current.l1id));
        break;
      end
    end
  endfunction

  // Handle one block taken by the serializer
  function automatic void take_block(logic [65:0] block, bit raw_block);
    logic [1:0] sync;
    logic [63:0] raw;
    logic [63:0] payload;
    bit is_event;
    bit is_idle;
    bit is_service;
    bit waiting;
    bit within_event;
    blocks++;
    sync = block[1:0];
    raw = block[65:2];
    is_event = 0;
    is_idle = 0;
    is_service = 0;
    within_event = in_event;
    waiting = in_event || scoreboard_h.model.data_waiting();
    check(sync == SYNC_DATA || sync == SYNC_CTRL, $sformatf("bad sync header %b", sync));

    // Take a raw block unscrambled, with no idle after a core reset
    if (raw_block) begin
      expect_idle = 0;
      in_prbs = 0;
      payload = raw;
    end else begin

      // PRBS blocks come only between events
      if (sync == SYNC_DATA && !in_event && !expect_idle && (in_prbs || prbs_allowed)) begin
        prbs_block(raw);
        void'(descramble(raw));
        return;
      end
      payload = descramble(raw);
    end
    if (in_prbs) begin
      in_prbs = 0;
      prbs_exits++;
      info($sformatf(
           "lane left PRBS mode after %0d bits, output matches new-bit %0d oldest-bit %0d",
           prbs_bits,
           prbs_ok_new,
           prbs_ok_old
           ));
      check(sync == SYNC_CTRL, "first block after PRBS mode is not a control block");
      idle_blocks++;
      return;
    end
    if (expect_idle) begin
      expect_idle = 0;
      first_blocks++;
      check(sync == SYNC_CTRL && payload == {56'd0, BT_IDLE}, $sformatf(
            "first block after core reset is not an idle (sync %b payload %016h)", sync, payload));
    end

    // Data block
    if (sync == SYNC_DATA) begin
      check(in_event, "data block outside an event");
      if (in_event) begin
        for (int i = 63; i >= 0; i--) stream.push_back(payload[i]);
        data_blocks++;
        is_event = 1;
      end
    end else begin
      case (payload[7:0])
        BT_IDLE: begin
          check(payload[63:8] == 0, $sformatf("idle with payload %016h", payload));
          idle_blocks++;
          is_idle = 1;
        end
        BT_HEADER: begin
          check(!in_event, "header inside an event");
          check(payload[63:54] == 0 && payload[51:50] == 0, $sformatf(
                "header with payload %016h", payload));
          current = new();
          current.tag = payload[12:8];
          current.bcid = payload[21:13];
          current.l1id = payload[37:22];
          current.window = int'(payload[40:38]);
          current.skipped = payload[41];
          current.lost = int'(payload[49:42]);
          current.send = payload[52];
          current.gate = payload[53];
          current.header_cycle = cycle;
          stream.delete();
          data_blocks = 0;
          in_event = 1;
          is_event = 1;
        end
        BT_TRAILER: begin
          check(in_event, "trailer outside an event");
          check(payload[63:31] == 0, $sformatf("trailer with payload %016h", payload));
          if (in_event) begin
            current.hit_count = int'(payload[23:8]);
            current.truncated = payload[24];
            current.corrected = payload[25];
            current.trailer_tag = payload[30:26];
            current.trailer_cycle = cycle;
            decode_hits();
            events_seen++;
            scoreboard_h.on_event(current);
            in_event = 0;
            is_event = 1;
          end
        end
        BT_SERVICE: begin
          scoreboard_h.on_service(payload[15:8], payload[31:16], payload[63:32]);
          service_blocks++;
          is_service = 1;
        end
        default: begin
          check(0, $sformatf("unknown block type %02h", payload[7:0]));
        end
      endcase
    end
    if (is_event) event_blocks++;

    // Efficiency while event data waits
    if (measure && waiting) begin
      waiting_blocks++;
      if (is_event) waiting_event_blocks++;
      if (is_idle && within_event) waiting_idles_inside++;
      if (is_idle && !within_event) waiting_idles_outside++;
      if (is_service && within_event) waiting_service_inside++;
      if (is_service && !within_event) waiting_service_outside++;
    end
  endfunction

  // Sample the lane
  always @(posedge i_clk) begin
    if (!i_rst_n) begin

      // Discard an event cut by the core reset and take the next idle from all ones
      if (in_event) begin
        cut_events++;
        info($sformatf(
             "core reset cuts event L1ID %0d after %0d data blocks", current.l1id, data_blocks));
      end
      descrambler = '1;
      expect_idle = 1;
      in_event = 0;
      in_prbs = 0;
      have_take = 0;
      stream.delete();
    end else begin

      // Check block spacing and holding, which raw mode does not pace
      if (i_lane_valid && have_take && !i_lane_raw) begin
        check(cycle - last_take >= BLOCK_CYCLES, $sformatf(
              "block offered %0d cycles after the previous one", cycle - last_take));
      end
      if (prev_rst_n && prev_valid && !prev_ready) begin
        check(i_lane_valid && i_lane_block == prev_block, "lane block changed while stalled");
      end
      if (have_take && cycle - last_take == BLOCK_CYCLES && ready_since_take && !last_take_raw &&
          !i_lane_raw) begin
        check(i_lane_valid, "no block at full rate with the lane ready");
      end
      ready_since_take = ready_since_take && o_lane_ready;

      // Report the offer before the take, so a held frame is known when it arrives
      report_offer();
      if (i_lane_valid && o_lane_ready) begin
        take_block(i_lane_block, i_lane_raw);
        have_take = 1;
        last_take = cycle;
        last_take_raw = i_lane_raw;
        ready_since_take = 1;
      end
    end
    prev_valid = i_lane_valid;
    prev_ready = o_lane_ready;
    prev_rst_n = i_rst_n;
    prev_block = i_lane_block;
  end

endmodule
