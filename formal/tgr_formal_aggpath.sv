// Merge and bond formal harness

module tgr_formal_aggpath
  import tgr_agg_pkg::*;
#(
    parameter int PART = 0,
    parameter int DEPTH = 4,
    parameter bit TAP = 0,
    parameter int LANES = -1,
    parameter int LEVELS = 32,
    parameter int RECORD_W = 0,
    parameter int COUNT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Instance streams
    input logic [NUM_SOURCES-1:0]                i_offer,
    input logic [NUM_SOURCES-1:0][          1:0] i_kind,
    input logic [NUM_SOURCES-1:0][PAYLOAD_W-1:0] i_payload,

    // Merged stream, when a part leaves out the merge or the bond
    input logic                i_merge_ready,
    input logic [SOURCE_W-1:0] i_frame_source,

    // Configuration, sampled in reset
    input logic [            1:0] i_lanes,
    input logic [            4:0] i_start_level,
    input logic [AM_PERIOD_W-1:0] i_am_period,
    input logic [   SOURCE_W-1:0] i_watch_source,

    // Marks of the watched blocks
    input logic i_mark,

    // Lanes
    input logic [NUM_LANES-1:0] i_lane_ready
);

  localparam int PART_CHAIN = 0;
  localparam int PART_MERGE = 1;
  localparam int PART_BOND = 2;
  localparam int RECORDS = NUM_SOURCES << RECORD_W;
  localparam int COLOR_LSB = PAYLOAD_W - 2;
  localparam logic [SRC_LEVEL_W-1:0] LEVEL_TOP = SRC_LEVEL_W'(LEVELS);
  localparam int SPAN_W = 3;
  localparam logic [SPAN_W-1:0] SPAN_MAX = '1;

  typedef enum logic [1:0] {
    COLOR_NONE   = 2'd0,
    COLOR_FIRST  = 2'd1,
    COLOR_SECOND = 2'd2
  } color_e;

  typedef enum logic [2:0] {
    KIND_IDLE    = 3'd0,
    KIND_HEADER  = 3'd1,
    KIND_DATA    = 3'd2,
    KIND_TRAILER = 3'd3,
    KIND_SERVICE = 3'd4,
    KIND_MARKER  = 3'd5,
    KIND_OTHER   = 3'd6
  } kind_e;

  // Name the kind of a block as a receiver reads it
  function automatic kind_e kind_of(block_t block);
    if (block.sync == SYNC_DATA) begin
      return KIND_DATA;
    end
    if (block.sync != SYNC_CTRL) begin
      return KIND_OTHER;
    end
    unique case (block.payload[TYPE_W-1:0])
      BT_IDLE: return KIND_IDLE;
      BT_HEADER: return KIND_HEADER;
      BT_TRAILER: return KIND_TRAILER;
      BT_SERVICE: return KIND_SERVICE;
      BT_MARKER: return KIND_MARKER;
      default: return KIND_OTHER;
    endcase
  endfunction

  // Read the source field of a header or service block
  function automatic logic [SOURCE_W-1:0] source_field(block_t block);
    if (kind_of(block) == KIND_SERVICE) begin
      return block.payload[SERVICE_SOURCE_LSB+:SOURCE_W];
    end
    return block.payload[HEADER_SOURCE_LSB+:SOURCE_W];
  endfunction

  // Compare a block that left with the block that came in
  // The source field is written on the way, so it is left out here.
  function automatic logic same_block(block_t seen, block_t sent);
    logic [PAYLOAD_W-1:0] mask;
    mask = '1;
    if (kind_of(sent) == KIND_HEADER) begin
      mask[HEADER_SOURCE_LSB+:SOURCE_W] = '0;
    end
    if (kind_of(sent) == KIND_SERVICE) begin
      mask[SERVICE_SOURCE_LSB+:SOURCE_W] = '0;
    end
    return (seen.sync == sent.sync) && ((seen.payload & mask) == (sent.payload & mask));
  endfunction

  // Undo the lane scrambler, P[0] first
  // Bit i of the payload was sent after bit 63 of the block before, so the
  // two payloads side by side give the last 58 bits for every bit.
  function automatic logic [PAYLOAD_W-1:0] descramble(logic [PAYLOAD_W-1:0] scrambled,
                                                      logic [PAYLOAD_W-1:0] previous);
    logic [2*PAYLOAD_W-1:0] stream;
    logic [  PAYLOAD_W-1:0] plain;
    stream = {scrambled, previous};
    for (int bit_index = 0; bit_index < PAYLOAD_W; bit_index++) begin
      plain[bit_index] = stream[PAYLOAD_W+bit_index] ^
          stream[PAYLOAD_W+bit_index-SCRAMBLER_TAP] ^
          stream[PAYLOAD_W+bit_index-SCRAMBLER_W];
    end
    return plain;
  endfunction

  // Configuration
  logic         [            1:0] lanes_code;
  logic         [SRC_LEVEL_W-1:0] start_level;
  lanes_e                         lanes_r;
  logic         [  NUM_LANES-1:0] active_r;
  logic         [SRC_LEVEL_W-1:0] start_level_r;
  logic         [AM_PERIOD_W-1:0] am_period_r;
  logic         [   SOURCE_W-1:0] watch_source_r;

  // Marked blocks
  logic                           first_marked_r;
  logic                           second_marked_r;
  logic         [NUM_SOURCES-1:0] mark_load;
  block_t                         mark_block          [NUM_SOURCES];
  block_t                         first_block_r;
  logic                           pair_done;

  // Instance streams and source FIFOs
  logic         [NUM_SOURCES-1:0] src_ready;
  logic         [NUM_SOURCES-1:0] full_seen_r;
  logic         [NUM_SOURCES-1:0] record_push;
  block_t                         record_block        [NUM_SOURCES];

  // Merged stream
  logic                           merge_valid;
  frame_block_t                   merge_item;
  logic                           merge_ready;
  logic                           merge_take;
  kind_e                          merge_kind;
  logic         [   SOURCE_W-1:0] merge_source;
  logic                           merge_open_r;
  logic         [   SOURCE_W-1:0] merge_frame_r;
  logic                           merge_stall_r;
  frame_block_t                   merge_item_r;
  logic                           merge_first_out_r;
  logic                           merge_second_out_r;
  logic                           merge_first_left;
  logic                           merge_second_left;

  // Lanes
  logic                           marker_round;
  logic         [  NUM_LANES-1:0] lane_valid;
  logic         [    BLOCK_W-1:0] lane_block          [  NUM_LANES];
  logic         [  NUM_LANES-1:0] lane_take;
  block_t                         lane_plain          [  NUM_LANES];
  block_t                         lane_descrambled    [  NUM_LANES];
  block_t                         lane_tap_r          [  NUM_LANES];
  logic         [  PAYLOAD_W-1:0] lane_previous_r     [  NUM_LANES];

  // Receiver
  logic         [  NUM_LANES-1:0] round_have_r;
  block_t                         round_block_r       [  NUM_LANES];
  logic         [  NUM_LANES-1:0] round_have;
  logic                           round_complete;
  block_t                         round_block         [  NUM_LANES];
  logic         [  NUM_LANES-1:0] round_frame_block;
  logic         [   SOURCE_W-1:0] round_source        [  NUM_LANES];
  logic                           lane_open_r;
  logic                           lane_open_nxt;
  logic         [   SOURCE_W-1:0] lane_frame_r;
  logic         [   SOURCE_W-1:0] lane_frame_nxt;
  logic                           lane_first_out_r;
  logic                           lane_first_out_nxt;
  logic                           lane_second_out_r;
  logic                           lane_second_out_nxt;
  logic                           lane_first_left;
  logic         [     SPAN_W-1:0] span_r;
  logic         [     SPAN_W-1:0] span_nxt;
  logic         [     SPAN_W-1:0] span_closed;

  // Properties
  logic                           merge_frames_ok;
  logic                           merge_hold_ok;
  logic                           merge_pair_ok;
  logic                           lane_frames_ok;
  logic                           lane_pair_ok;
  logic                           lane_rounds_ok;
  logic         [  NUM_LANES-1:0] lane_scrambled;
  logic                           merge_order_ok;
  logic                           lane_order_ok;
  logic                           counts_ok;

  // Read the mark of a block
  function automatic logic [1:0] color_of(block_t block);
    return block.payload[COLOR_LSB+:2];
  endfunction

  // Build the block of a stream from its kind and mark
  // Payload bits 62 and 63 carry the mark, which no unit reads, so they are
  // clear in every block that is not marked.
  function automatic block_t stream_block(kind_e kind, logic [PAYLOAD_W-1:0] payload,
                                          color_e color);
    block_t block;
    block.sync = (kind == KIND_DATA) ? SYNC_DATA : SYNC_CTRL;
    block.payload = payload;
    block.payload[COLOR_LSB+:2] = color;
    unique case (kind)
      KIND_IDLE: block.payload = PAYLOAD_W'(BT_IDLE);
      KIND_HEADER: block.payload[TYPE_W-1:0] = BT_HEADER;
      KIND_TRAILER: block.payload[TYPE_W-1:0] = BT_TRAILER;
      KIND_SERVICE: block.payload[TYPE_W-1:0] = BT_SERVICE;
      default: begin
      end
    endcase
    return block;
  endfunction

  // Give the mark of the next block of the watched source
  function automatic color_e next_color(logic mark, logic [SOURCE_W-1:0] source, kind_e kind);
    if (!mark || (source != watch_source_r) || (kind == KIND_IDLE)) begin
      return COLOR_NONE;
    end
    if (!first_marked_r) begin
      return COLOR_FIRST;
    end
    return second_marked_r ? COLOR_NONE : COLOR_SECOND;
  endfunction

  // Sample the configuration in reset
  // A LANES parameter of 0 to 2 fixes the lanes code, and code 3, which is
  // not defined, stands for four lanes here.
  assign lanes_code  = (LANES < 0) ? i_lanes : 2'(LANES);
  assign start_level = SRC_LEVEL_W'(i_start_level) + SRC_LEVEL_W'(START_LEVEL_MIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lanes_r <= lanes_code[1] ? LANES_4 : (lanes_code[0] ? LANES_2 : LANES_1);
      active_r <= lanes_code[1] ? 4'b1111 : (lanes_code[0] ? 4'b0011 : 4'b0001);
      start_level_r <= (start_level > LEVEL_TOP) ? LEVEL_TOP : start_level;
      am_period_r    <= (i_am_period < AM_PERIOD_W'(AM_PERIOD_MIN)) ?
          AM_PERIOD_W'(AM_PERIOD_MIN) : i_am_period;
      watch_source_r <= i_watch_source;
    end
  end

  if (PART != PART_BOND) begin : g_sources
    logic         [NUM_SOURCES-1:0] offer_valid_r;
    kind_e                          offer_kind_r  [NUM_SOURCES];
    block_t                         offer_block_r [NUM_SOURCES];
    logic         [NUM_SOURCES-1:0] stream_open_r;
    logic         [NUM_SOURCES-1:0] take_in;
    logic         [NUM_SOURCES-1:0] head_valid;
    frame_block_t                   head          [NUM_SOURCES];
    logic         [NUM_SOURCES-1:0] pop;
    logic         [NUM_SOURCES-1:0] frame_ready;
    logic         [NUM_SOURCES-1:0] fifo_empty;
    logic         [NUM_SOURCES-1:0] proto_error;
    logic         [NUM_SOURCES-1:0] ind_valid;
    ind_block_t                     ind           [NUM_SOURCES];
    logic                           merge_busy;
    logic         [NUM_SOURCES-1:0] frame_sent;
    logic                           abort_sent;

    // Offer legal frames on every instance stream
    // An offered block is held until it is taken. Kind 0 is an idle, kinds 1
    // and 2 open a frame or carry data, and kind 3 closes the frame or sends
    // a service block outside one.
    for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_stream
      logic   load;
      logic   next_open;
      kind_e  next_kind;
      color_e color;
      block_t next_block;

      assign take_in[source] = offer_valid_r[source] && src_ready[source];
      assign load = !offer_valid_r[source] || take_in[source];
      assign record_push[source] = take_in[source] && (offer_kind_r[source] != KIND_IDLE);
      assign record_block[source] = offer_block_r[source];

      always_comb begin
        next_open = stream_open_r[source];
        if (take_in[source] && (offer_kind_r[source] == KIND_HEADER)) begin
          next_open = 1'b1;
        end
        if (take_in[source] && (offer_kind_r[source] == KIND_TRAILER)) begin
          next_open = 1'b0;
        end
        unique case (i_kind[source])
          2'd0: next_kind = KIND_IDLE;
          2'd3: next_kind = next_open ? KIND_TRAILER : KIND_SERVICE;
          default: next_kind = next_open ? KIND_DATA : KIND_HEADER;
        endcase
      end

      assign color = next_color(i_mark && i_offer[source], SOURCE_W'(source), next_kind);
      assign next_block = stream_block(next_kind, i_payload[source], color);
      assign mark_load[source] = load && (color != COLOR_NONE);
      assign mark_block[source] = next_block;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          offer_valid_r[source] <= 1'b0;
          stream_open_r[source] <= 1'b0;
        end else begin
          stream_open_r[source] <= next_open;
          if (load) begin
            offer_valid_r[source] <= i_offer[source];
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (load) begin
          offer_kind_r[source]  <= next_kind;
          offer_block_r[source] <= next_block;
        end
      end

      // Units under proof
      tgr_agg_src #(
          .SOURCE(source),
          .DEPTH (DEPTH)
      ) u_src (
          .i_clk        (i_clk),
          .i_rst_n      (i_rst_n),
          .i_src_rst_n  (1'b1),
          .i_valid      (offer_valid_r[source]),
          .i_block      (offer_block_r[source]),
          .o_ready      (src_ready[source]),
          .i_raw        (1'b1),
          .i_raw_to_fifo(1'b1),
          .i_scr_route  (SCR_HOLD),
          .i_start_level(start_level_r),
          .o_head_valid (head_valid[source]),
          .o_head       (head[source]),
          .i_pop        (pop[source]),
          .o_frame_ready(frame_ready[source]),
          .o_empty      (fifo_empty[source]),
          .o_ind_valid  (ind_valid[source]),
          .o_ind        (ind[source]),
          .i_ind_ready  (1'b0),
          .o_proto_error(proto_error[source])
      );
    end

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
  end else begin : g_sources
    logic                        valid_r;
    frame_block_t                item_r;
    logic                        open_r;
    logic         [SOURCE_W-1:0] source_r;
    logic                        load;
    kind_e                       next_kind;
    logic         [SOURCE_W-1:0] next_source;
    color_e                      color;
    block_t                      next_block;

    // Offer a legal merged stream
    // Frames of any source follow each other whole, and an item is held
    // until it is taken, as the merge guarantees.
    assign load = !valid_r || merge_ready;
    assign next_kind = (i_kind[0] == 2'd3) ? (open_r ? KIND_TRAILER : KIND_SERVICE) :
        (open_r ? KIND_DATA : KIND_HEADER);
    assign next_source = open_r ? source_r : i_frame_source;
    assign color = next_color(i_mark && i_offer[0], next_source, next_kind);

    always_comb begin
      next_block = stream_block(next_kind, i_payload[0], color);
      if (next_kind == KIND_HEADER) begin
        next_block.payload[HEADER_SOURCE_LSB+:SOURCE_W] = next_source;
      end
      if (next_kind == KIND_SERVICE) begin
        next_block.payload[SERVICE_SOURCE_LSB+:SOURCE_W] = next_source;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= 1'b0;
        open_r  <= 1'b0;
      end else if (load) begin
        valid_r <= i_offer[0];
        if (i_offer[0] && (next_kind == KIND_HEADER)) begin
          open_r   <= 1'b1;
          source_r <= next_source;
        end
        if (i_offer[0] && (next_kind == KIND_TRAILER)) begin
          open_r <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (load) begin
        item_r.source   <= next_source;
        item_r.last     <= (next_kind == KIND_TRAILER) || (next_kind == KIND_SERVICE);
        item_r.is_abort <= 1'b0;
        item_r.block    <= next_block;
      end
    end

    assign merge_valid = valid_r;
    assign merge_item  = item_r;
    assign src_ready   = '1;

    for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_record
      assign record_push[source]  = merge_take && (merge_item.source == SOURCE_W'(source));
      assign record_block[source] = merge_item.block;
      assign mark_load[source]    = (source == 0) && load && (color != COLOR_NONE);
      assign mark_block[source]   = next_block;
    end
  end

  // Note the marked blocks
  // A new pair is marked once the second block of the last pair has left.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pair_done) begin
      first_marked_r  <= 1'b0;
      second_marked_r <= 1'b0;
    end else if (mark_load != '0) begin
      first_marked_r  <= 1'b1;
      second_marked_r <= first_marked_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (mark_load[source] && !first_marked_r) begin
        first_block_r <= mark_block[source];
      end
    end
  end

  if (PART != PART_MERGE) begin : g_bond
    logic                        cmd_valid;
    bond_cmd_t                   cmd;
    logic                        cmd_done;
    logic                        bonded_r;
    bond_state_t                 bond_state;
    ind_block_t                  no_ind     [NUM_LANES];
    logic        [NUM_LANES-1:0] ind_ready;

    // Bond once at the sampled number of lanes
    // The command is held from reset until its done pulse.
    assign cmd_valid = !bonded_r;
    assign cmd.cmd   = CMD_BOND;
    assign cmd.lanes = lanes_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bonded_r <= 1'b0;
      end else if (cmd_done) begin
        bonded_r <= 1'b1;
      end
    end

    always_comb begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        no_ind[lane] = '0;
      end
    end

    tgr_agg_bond u_bond (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_valid       (merge_valid),
        .i_item        (merge_item),
        .o_ready       (merge_ready),
        .i_ind_valid   ('0),
        .i_ind         (no_ind),
        .o_ind_ready   (ind_ready),
        .i_cmd_valid   (cmd_valid),
        .i_cmd         (cmd),
        .o_cmd_done    (cmd_done),
        .i_am_period   (am_period_r),
        .o_state       (bond_state),
        .o_marker_round(marker_round),
        .o_lane_valid  (lane_valid),
        .o_lane_block  (lane_block),
        .i_lane_ready  (i_lane_ready)
    );

    // Tap each block as it enters the lane output register
    // The tap is taken before the scrambler, by hierarchical name.
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_tap
      always_ff @(posedge i_clk) begin
        if (u_bond.g_lane[lane].u_lane.load) begin
          lane_tap_r[lane].payload <= u_bond.g_lane[lane].u_lane.load_payload;
          lane_tap_r[lane].sync    <= u_bond.g_lane[lane].u_lane.load_sync;
        end
      end
    end
  end else begin : g_bond
    assign merge_ready  = i_merge_ready;
    assign marker_round = 1'b0;
    assign lane_valid   = '0;

    always_comb begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_block[lane] = '0;
        lane_tap_r[lane] = '0;
      end
    end
  end

  // Follow the frames on the merged stream
  assign merge_take = merge_valid && merge_ready;
  assign merge_kind = kind_of(merge_item.block);
  assign merge_source = ((merge_kind == KIND_HEADER) || (merge_kind == KIND_SERVICE)) ?
      source_field(
      merge_item.block
  ) : merge_frame_r;

  always_comb begin
    unique case (merge_kind)
      KIND_HEADER, KIND_SERVICE: merge_frames_ok = !merge_open_r;
      KIND_DATA, KIND_TRAILER: merge_frames_ok = merge_open_r;
      default: merge_frames_ok = 1'b0;
    endcase
    merge_frames_ok = !merge_take || (merge_frames_ok && (merge_item.source == merge_source) &&
        (merge_item.last == ((merge_kind == KIND_TRAILER) || (merge_kind == KIND_SERVICE))) &&
        !merge_item.is_abort);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_open_r  <= 1'b0;
      merge_frame_r <= '0;
    end else if (merge_take) begin
      if (merge_kind == KIND_HEADER) begin
        merge_open_r  <= 1'b1;
        merge_frame_r <= merge_source;
      end
      if (merge_kind == KIND_TRAILER) begin
        merge_open_r <= 1'b0;
      end
    end
  end

  // Check that a stalled item is held
  always_ff @(posedge i_clk) begin
    merge_stall_r <= i_rst_n && merge_valid && !merge_ready;
    merge_item_r  <= merge_item;
  end

  assign merge_hold_ok = !merge_stall_r || (merge_valid && (merge_item == merge_item_r));

  // Check the marked pair on the merged stream
  // The stream of the bond part is made here, so only the parts with the
  // source FIFOs check it.
  assign merge_first_left = merge_take && (color_of(merge_item.block) == COLOR_FIRST);
  assign merge_second_left = merge_take && (color_of(merge_item.block) == COLOR_SECOND);

  always_comb begin
    merge_pair_ok = 1'b1;
    if (merge_take && (color_of(merge_item.block) != COLOR_NONE)) begin
      merge_pair_ok = (merge_source == watch_source_r);
    end
    if (merge_first_left) begin
      merge_pair_ok = merge_pair_ok && !merge_first_out_r &&
          same_block(merge_item.block, first_block_r);
    end
    if (merge_second_left) begin
      merge_pair_ok = merge_pair_ok && merge_first_out_r && !merge_second_out_r;
    end
    if (merge_take && (color_of(merge_item.block) == 2'd3)) begin
      merge_pair_ok = 1'b0;
    end
    if (PART == PART_BOND) begin
      merge_pair_ok = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pair_done) begin
      merge_first_out_r  <= 1'b0;
      merge_second_out_r <= 1'b0;
    end else begin
      merge_first_out_r  <= merge_first_out_r || merge_first_left;
      merge_second_out_r <= merge_second_out_r || merge_second_left;
    end
  end

  // Note a full FIFO of each source
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_seen_r <= '0;
    end else begin
      full_seen_r <= full_seen_r | ~src_ready;
    end
  end

  // Undo the scrambler of every lane
  // Each lane starts from all ones after reset and keeps the last payload
  // taken from it.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign lane_take[lane] = lane_valid[lane] && i_lane_ready[lane];
    assign lane_descrambled[lane].payload = descramble(
        lane_block[lane][BLOCK_W-1:2], lane_previous_r[lane]
    );
    assign lane_descrambled[lane].sync = lane_block[lane][1:0];
    assign lane_plain[lane] = TAP ? lane_tap_r[lane] : lane_descrambled[lane];
    assign lane_scrambled[lane] = !lane_take[lane] || (lane_descrambled[lane] == lane_tap_r[lane]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_previous_r[lane] <= '1;
      end else if (lane_take[lane]) begin
        lane_previous_r[lane] <= lane_block[lane][BLOCK_W-1:2];
      end
    end
  end

  // Gather a round from the active lanes
  // A lane may take its block of a round before the others, so each block
  // waits here until every active lane has taken its own.
  assign round_have = (round_have_r | lane_take) & active_r;
  assign round_complete = (round_have == active_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_have_r <= '0;
    end else begin
      round_have_r <= round_complete ? '0 : round_have;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_take[lane]) begin
        round_block_r[lane] <= lane_plain[lane];
      end
    end
  end

  // Check that every lane stays inside its round and off lanes stay idle
  always_comb begin
    lane_rounds_ok = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_take[lane] && round_have_r[lane]) begin
        lane_rounds_ok = 1'b0;
      end
      if (lane_take[lane] && !active_r[lane] && (kind_of(lane_plain[lane]) != KIND_IDLE)) begin
        lane_rounds_ok = 1'b0;
      end
    end
  end

  // Read a complete round in lane order
  // Idles and markers are dropped. Data blocks and trailers belong to the
  // frame whose header came last.
  always_comb begin
    kind_e kind;
    logic  in_round;
    lane_open_nxt = lane_open_r;
    lane_frame_nxt = lane_frame_r;
    lane_first_out_nxt = lane_first_out_r;
    lane_second_out_nxt = lane_second_out_r;
    span_nxt = span_r;
    span_closed = '0;
    lane_frames_ok = 1'b1;
    lane_pair_ok = 1'b1;
    lane_first_left = 1'b0;
    in_round = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      round_block[lane] = round_have_r[lane] ? round_block_r[lane] : lane_plain[lane];
      kind = kind_of(round_block[lane]);
      round_source[lane] = lane_frame_nxt;
      round_frame_block[lane] = 1'b0;
      if (round_complete && active_r[lane]) begin
        unique case (kind)
          KIND_IDLE, KIND_MARKER: begin
          end
          KIND_HEADER: begin
            lane_frames_ok = lane_frames_ok && !lane_open_nxt;
            round_source[lane] = source_field(round_block[lane]);
            lane_open_nxt = 1'b1;
            lane_frame_nxt = round_source[lane];
            span_nxt = SPAN_W'(1);
            in_round = 1'b1;
            round_frame_block[lane] = 1'b1;
          end
          KIND_SERVICE: begin
            lane_frames_ok = lane_frames_ok && !lane_open_nxt;
            round_source[lane] = source_field(round_block[lane]);
            round_frame_block[lane] = 1'b1;
          end
          KIND_DATA, KIND_TRAILER: begin
            lane_frames_ok = lane_frames_ok && lane_open_nxt;
            if (!in_round && (span_nxt != SPAN_MAX)) begin
              span_nxt = span_nxt + 1'b1;
            end
            in_round = 1'b1;
            if (kind == KIND_TRAILER) begin
              lane_open_nxt = 1'b0;
              span_closed   = span_nxt;
            end
            round_frame_block[lane] = 1'b1;
          end
          default: lane_frames_ok = 1'b0;
        endcase
      end

      // Check the marked pair in lane order
      if (round_frame_block[lane]) begin
        unique case (color_of(
            round_block[lane]
        ))
          COLOR_FIRST: begin
            lane_pair_ok = lane_pair_ok && (round_source[lane] == watch_source_r) &&
                !lane_first_out_nxt && same_block(round_block[lane], first_block_r);
            lane_first_out_nxt = 1'b1;
            lane_first_left = 1'b1;
          end
          COLOR_SECOND: begin
            lane_pair_ok = lane_pair_ok && (round_source[lane] == watch_source_r) &&
                lane_first_out_nxt && !lane_second_out_nxt;
            lane_second_out_nxt = 1'b1;
          end
          COLOR_NONE: begin
          end
          default: lane_pair_ok = 1'b0;
        endcase
      end
    end
  end

  assign pair_done = (PART == PART_MERGE) ? merge_second_left :
      (lane_second_out_nxt && !lane_second_out_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_open_r  <= 1'b0;
      lane_frame_r <= '0;
      span_r       <= '0;
    end else begin
      lane_open_r  <= lane_open_nxt;
      lane_frame_r <= lane_frame_nxt;
      span_r       <= span_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pair_done) begin
      lane_first_out_r  <= 1'b0;
      lane_second_out_r <= 1'b0;
    end else begin
      lane_first_out_r  <= lane_first_out_nxt;
      lane_second_out_r <= lane_second_out_nxt;
    end
  end

  // Keep every block in simulation
  // With RECORD_W above zero each block of each source is recorded as it
  // enters, and every block that leaves is checked against its record.
  if (RECORD_W != 0) begin : g_scoreboard
    logic   [COUNT_W-1:0] in_count_r     [NUM_SOURCES];
    logic   [COUNT_W-1:0] merge_count_r  [NUM_SOURCES];
    logic   [COUNT_W-1:0] lane_count_r   [NUM_SOURCES];
    logic   [COUNT_W-1:0] lane_count_nxt [NUM_SOURCES];
    logic   [COUNT_W-1:0] merge_position;
    block_t               record_r       [    RECORDS];

    function automatic int slot(logic [SOURCE_W-1:0] source, logic [COUNT_W-1:0] position);
      return int'({source, position[RECORD_W-1:0]});
    endfunction

    assign merge_position = merge_count_r[merge_item.source];
    assign merge_order_ok = !merge_take || (PART == PART_BOND) ||
        ((merge_position < in_count_r[merge_item.source]) &&
         same_block(
        merge_item.block, record_r[slot(merge_item.source, merge_position)]
    ));

    always_comb begin
      logic [COUNT_W-1:0] position;
      lane_count_nxt = lane_count_r;
      lane_order_ok  = 1'b1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (round_frame_block[lane]) begin
          position = lane_count_nxt[round_source[lane]];
          lane_order_ok = lane_order_ok && (position < in_count_r[round_source[lane]]) &&
              same_block(round_block[lane], record_r[slot(round_source[lane], position)]);
          lane_count_nxt[round_source[lane]] = position + 1'b1;
        end
      end
    end

    always_comb begin
      counts_ok = 1'b1;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if ((merge_count_r[source] > in_count_r[source]) ||
            (lane_count_r[source] > merge_count_r[source])) begin
          counts_ok = 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (!i_rst_n) begin
          in_count_r[source]    <= '0;
          merge_count_r[source] <= '0;
        end else begin
          in_count_r[source] <= in_count_r[source] + COUNT_W'(record_push[source]);
          if (merge_take && (merge_item.source == SOURCE_W'(source))) begin
            merge_count_r[source] <= merge_position + 1'b1;
          end
        end
        if (record_push[source]) begin
          record_r[slot(SOURCE_W'(source), in_count_r[source])] <= record_block[source];
        end
      end
      if (!i_rst_n) begin
        for (int source = 0; source < NUM_SOURCES; source++) begin
          lane_count_r[source] <= '0;
        end
      end else begin
        lane_count_r <= lane_count_nxt;
      end
    end
  end else begin : g_scoreboard
    assign merge_order_ok = 1'b1;
    assign lane_order_ok  = 1'b1;
    assign counts_ok      = 1'b1;
  end

  // Assertions
`ifdef FORMAL
  logic init_r = 1'b1;

  // Reset in the first cycle only
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
  end

`ifdef CHECK_FRAMES
  always_comb begin
    if (i_rst_n) begin
      assert (merge_frames_ok);
      assert (merge_hold_ok);
      assert (lane_frames_ok);
      assert (lane_rounds_ok);
      assert (&lane_scrambled);
    end
  end
`endif

`ifdef CHECK_ORDER
  always_comb begin
    if (i_rst_n) begin
      assert (merge_pair_ok);
      assert (lane_pair_ok);
    end
  end
`endif

`ifdef CHECK_COVERS
  if (PART != PART_BOND) begin : g_source_covers
    always_comb begin
      if (i_rst_n) begin
        f_fifo_full : cover (!src_ready[watch_source_r]);
        f_merge_full_out : cover (merge_first_left && full_seen_r[watch_source_r]);
        f_merge_pair : cover (merge_second_left && full_seen_r[watch_source_r]);
      end
    end
  end

  if (PART == PART_CHAIN) begin : g_chain_covers
    always_comb begin
      if (i_rst_n) begin
        f_lane_full_out : cover (lane_first_left && full_seen_r[watch_source_r]);
      end
    end
  end

  if (PART == PART_BOND) begin : g_bond_covers
    always_comb begin
      if (i_rst_n) begin
        f_lane_pair : cover (pair_done);
        f_span_one_lane : cover ((lanes_r == LANES_1) && (span_closed >= SPAN_W'(2)));
        f_span_two_lanes : cover ((lanes_r == LANES_2) && (span_closed >= SPAN_W'(2)));
        f_span_four_lanes : cover ((lanes_r == LANES_4) && (span_closed >= SPAN_W'(2)));
      end
    end
  end
`endif

`ifdef CHECK_DEEP_COVERS
  always_comb begin
    if (i_rst_n) begin
      f_span_three : cover (span_closed >= SPAN_W'(3));
    end
  end
`endif

`else
  a_merge_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_take |-> merge_frames_ok)
  else $error("tgr_formal_aggpath: frames interleaved on the merged stream");

  a_merge_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   merge_valid && !merge_ready |=> merge_valid && $stable(
      merge_item
  ))
  else $error("tgr_formal_aggpath: merged item changed while stalled");

  a_merge_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_take |-> merge_pair_ok)
  else $error("tgr_formal_aggpath: marked block out of order on the merged stream");

  a_lane_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_complete |-> lane_frames_ok)
  else $error("tgr_formal_aggpath: frames interleaved on the lanes");

  a_lane_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_complete |-> lane_pair_ok)
  else $error("tgr_formal_aggpath: marked block out of order on the lanes");

  a_lane_rounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_take != '0 |-> lane_rounds_ok)
  else $error("tgr_formal_aggpath: lane left its round or off lane not idle");

  a_lane_scrambled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_take != '0 |-> &lane_scrambled)
  else $error("tgr_formal_aggpath: lane block does not descramble to its tap");

  // Every block of every source, in simulation only
  a_merge_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_take |-> merge_order_ok)
  else
    $error(
        "tgr_formal_aggpath: block of source %0d out of order on the merged stream",
        merge_item.source
    );

  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_complete |-> lane_order_ok)
  else $error("tgr_formal_aggpath: block out of order on the lanes");

  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counts_ok)
  else $error("tgr_formal_aggpath: more blocks left than came in");
`endif

endmodule
