// Bonded lane testbench types

package tb_agg_pkg;

  import tgr_agg_pkg::*;

  localparam logic [63:0] IDLE_PAYLOAD = {56'd0, BT_IDLE};
  localparam int ALIGN_DEPTH = 2 * MAX_SKEW + 1;

  // Frame as a receiver delivers it or a source sent it
  class tb_agg_frame;
    int source;
    bit bonded;
    bit aborted;
    int reason;
    int epoch;
    bit cut;
    bit exact_cut;
    bit losable;
    logic [BLOCK_W-1:0] blocks[$];
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned order;

    function automatic string text();
      string kind;
      logic [63:0] first;
      kind = aborted ? $sformatf("aborted frame (reason %0d)", reason) : cut ? "cut frame" : "frame";
      first = blocks.size() != 0 ? blocks[0][BLOCK_W-1:2] : 64'd0;
      return $sformatf("%s of source %0d on the %s lanes, %0d blocks, first %016h, cycles %0d to %0d",
                       kind, source, bonded ? "bonded" : "independent", blocks.size(), first,
                       first_cycle, last_cycle);
    endfunction
  endclass

  // What follows a notice of an instance reset on an independent lane
  typedef enum int {
    NOTICE_NEXT_BLOCK,
    NOTICE_NEXT_MARKER,
    NOTICE_NEXT_LAST_MARKER,
    NOTICE_NEXT_RESTART,
    NOTICE_NEXT_KINDS
  } notice_next_e;

  // One bonded round as the receiver read it
  typedef enum int {
    ROUND_FRAME,
    ROUND_IDLE,
    ROUND_MARKER,
    ROUND_PRBS
  } round_kind_e;

  typedef struct {
    longint unsigned offer_cycle;
    round_kind_e kind;
    int lanes;
    int frame_blocks;
    logic [NUM_LANES-1:0] measure;
  } round_log_t;

  // Scramble one payload, P[0] first, and advance the state
  // Callers pass a plain variable as the state, never an array element,
  // because Verilator 5.052 returned a wrong value in that case.
  function automatic logic [63:0] scramble(logic [63:0] payload, inout logic [SCRAMBLER_W-1:0] state);
    logic [63:0] out;
    for (int i = 0; i < 64; i++) begin
      out[i] = payload[i] ^ state[SCRAMBLER_TAP-1] ^ state[SCRAMBLER_W-1];
      state  = {state[SCRAMBLER_W-2:0], out[i]};
    end
    return out;
  endfunction

  // Descramble one payload, P[0] first, and advance the state
  function automatic logic [63:0] descramble(logic [63:0] raw,
                                             inout logic [SCRAMBLER_W-1:0] state);
    logic [63:0] out;
    for (int i = 0; i < 64; i++) begin
      out[i] = raw[i] ^ state[SCRAMBLER_TAP-1] ^ state[SCRAMBLER_W-1];
      state  = {state[SCRAMBLER_W-2:0], raw[i]};
    end
    return out;
  endfunction

  // Next 64 bits of a PRBS-31 generator, P[0] first
  function automatic logic [63:0] prbs_next(inout logic [PRBS_W-1:0] history);
    logic [63:0] out;
    for (int i = 0; i < 64; i++) begin
      out[i]  = history[PRBS_W-1] ^ history[PRBS_TAP-1];
      history = {history[PRBS_W-2:0], out[i]};
    end
    return out;
  endfunction

  // Build blocks
  function automatic logic [BLOCK_W-1:0] ctrl_block(logic [63:0] payload);
    return {payload, SYNC_CTRL};
  endfunction

  function automatic logic [BLOCK_W-1:0] data_block(logic [63:0] payload);
    return {payload, SYNC_DATA};
  endfunction

  function automatic logic [63:0] random_payload();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [BLOCK_W-1:0] make_header();
    logic [63:0] payload;
    payload = random_payload();
    payload[7:0] = BT_HEADER;
    payload[40:38] = 3'($urandom_range(1, 4));

    // Keep the random fine-time flags, which tgr_agg must pass unchanged
    payload[63:54] = '0;
    payload[HEADER_SOURCE_LSB+:SOURCE_W] = '0;
    return ctrl_block(payload);
  endfunction

  function automatic logic [BLOCK_W-1:0] make_trailer();
    logic [63:0] payload;
    payload = random_payload();
    payload[7:0] = BT_TRAILER;
    payload[63:31] = '0;
    return ctrl_block(payload);
  endfunction

  function automatic logic [BLOCK_W-1:0] make_service();
    logic [63:0] payload;
    payload = random_payload();
    payload[7:0] = BT_SERVICE;
    payload[15:8] = 8'($urandom_range(1, 2));
    return ctrl_block(payload);
  endfunction

  function automatic logic [BLOCK_W-1:0] make_idle();
    return ctrl_block(IDLE_PAYLOAD);
  endfunction

  // Classify payloads
  function automatic bit is_marker(logic [1:0] sync, logic [63:0] payload);
    return sync == SYNC_CTRL && payload[7:0] == BT_MARKER &&
        payload[MARKER_PATTERN_LSB+:MARKER_PATTERN_W] == MARKER_PATTERN && payload[15:13] == 0;
  endfunction

  function automatic bit is_idle(logic [1:0] sync, logic [63:0] payload);
    return sync == SYNC_CTRL && payload == IDLE_PAYLOAD;
  endfunction

  // A block the instance may send, with its reserved bits zero
  function automatic bit is_instance_block(logic [1:0] sync, logic [63:0] payload);
    if (sync == SYNC_DATA) return 1;
    if (sync != SYNC_CTRL) return 0;
    case (payload[7:0])
      BT_IDLE: return payload[63:8] == 0;
      BT_HEADER: return payload[63:54] == 0 && payload[HEADER_SOURCE_LSB+:SOURCE_W] == 0;
      BT_TRAILER: return payload[63:31] == 0;
      BT_SERVICE: return 1;
      default: return 0;
    endcase
  endfunction

  // A control block whose fixed bits look right without descrambling
  function automatic bit looks_unscrambled(logic [1:0] sync, logic [63:0] raw);
    if (sync != SYNC_CTRL) return 0;
    case (raw[7:0])
      BT_IDLE: return raw[63:8] == 0;
      BT_HEADER: return raw[63:54] == 0;
      BT_TRAILER: return raw[63:31] == 0;
      BT_MARKER: return raw[MARKER_PATTERN_LSB+:MARKER_PATTERN_W] == MARKER_PATTERN;
      BT_ABORT: return raw[63:12] == 0;
      default: return 0;
    endcase
  endfunction

  // Fine-time flags of a header, {GATE, SEND}
  localparam int HEADER_SEND_BIT = 52;
  localparam int HEADER_FLAGS_W = 2;

  function automatic bit is_header(logic [BLOCK_W-1:0] block);
    return block[1:0] == SYNC_CTRL && block[9:2] == BT_HEADER;
  endfunction

  function automatic logic [HEADER_FLAGS_W-1:0] header_flags(logic [BLOCK_W-1:0] block);
    logic [63:0] payload;
    payload = block[BLOCK_W-1:2];
    return payload[HEADER_SEND_BIT+:HEADER_FLAGS_W];
  endfunction

  // Clear the source field of a header or service block
  function automatic logic [BLOCK_W-1:0] clear_source(logic [BLOCK_W-1:0] block);
    logic [63:0] payload;
    payload = block[BLOCK_W-1:2];
    if (block[1:0] == SYNC_CTRL && payload[7:0] == BT_HEADER) begin
      payload[HEADER_SOURCE_LSB+:SOURCE_W] = '0;
    end
    if (block[1:0] == SYNC_CTRL && payload[7:0] == BT_SERVICE) begin
      payload[SERVICE_SOURCE_LSB+:SOURCE_W] = '0;
    end
    return {payload, block[1:0]};
  endfunction

  function automatic bit same_blocks(tb_agg_frame a, tb_agg_frame b);
    if (a.blocks.size() != b.blocks.size()) return 0;
    foreach (a.blocks[i]) begin
      if (a.blocks[i] !== b.blocks[i]) return 0;
    end
    return 1;
  endfunction

  // The blocks of a form the start of b
  function automatic bit is_prefix(tb_agg_frame a, tb_agg_frame b);
    if (a.blocks.size() > b.blocks.size()) return 0;
    foreach (a.blocks[i]) begin
      if (a.blocks[i] !== b.blocks[i]) return 0;
    end
    return 1;
  endfunction

  function automatic logic [1:0] lanes_code(int lanes);
    return lanes == 4 ? 2'd2 : lanes == 2 ? 2'd1 : 2'd0;
  endfunction

  function automatic int code_lanes(logic [1:0] code);
    return code == 2'd2 ? 4 : code == 2'd1 ? 2 : code == 2'd0 ? 1 : 0;
  endfunction

  // Frames and settings of one source model
  class tb_agg_source_ctl;
    int source;
    int gap_percent = 20;
    int inner_idle_percent = 10;
    int inner_service_percent = 20;
    int service_percent = 15;
    int data_min = 0;
    int data_max = 12;
    int req_delay_max = 4;
    int queue_target = 3;
    bit endless = 0;
    tb_agg_frame items[$];
    tb_agg_frame current;
    int current_index = 0;
    bit offering = 0;
    longint unsigned generated = 0;
    longint unsigned taken_blocks = 0;

    function new(int index);
      source = index;
    endfunction

    // Queue one random frame
    function automatic void add_frame();
      tb_agg_frame item;
      int data_count;
      item = new();
      item.source = source;
      if (int'($urandom_range(0, 99)) < service_percent) begin
        item.blocks.push_back(make_service());
      end else begin
        data_count = int'($urandom_range(data_min, data_max));
        item.blocks.push_back(make_header());
        for (int n = 0; n < data_count; n++) item.blocks.push_back(data_block(random_payload()));
        item.blocks.push_back(make_trailer());
      end
      items.push_back(item);
      generated++;
    endfunction

    // Queue a given block sequence, sent as one unit
    function automatic void add_blocks(logic [BLOCK_W-1:0] block_list[$]);
      tb_agg_frame item;
      item = new();
      item.source = source;
      foreach (block_list[i]) item.blocks.push_back(block_list[i]);
      items.push_back(item);
    endfunction

    function automatic void start_next();
      current = items.pop_front();
      current_index = 0;
    endfunction

    function automatic logic [BLOCK_W-1:0] next_block();
      return current.blocks[current_index];
    endfunction

    // A single service block waits next
    function automatic bit service_next();
      if (items.size() == 0) return 0;
      if (items[0].blocks.size() != 1) return 0;
      return items[0].blocks[0][1:0] == SYNC_CTRL && items[0].blocks[0][9:2] == BT_SERVICE;
    endfunction

    // Nothing left to send
    function automatic bit done();
      return items.size() == 0 && current == null && !offering;
    endfunction
  endclass

  tb_agg_source_ctl source_ctl[NUM_SOURCES];

  // Voted copies found in the design, and the one to flip at the next falling edge
  string flip_paths[$];
  int flip_widths[$];
  int flip_request = -1;

endpackage
