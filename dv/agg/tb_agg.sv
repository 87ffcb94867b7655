// Unit testbench of tgr_agg

// Keep the test tasks out of line so that the initial block does not grow into
// one C++ function. The IMPURE warning on their use of testbench signals is
// waived.
/* verilator lint_off IMPURE */

module tb_agg;

  import tgr_agg_pkg::*;
  import tb_agg_pkg::*;
  import tb_pkg::check;
  import tb_pkg::info;
  import tb_pkg::cycle;
  import tb_pkg::test_name;

  localparam int WATCHDOG_CYCLES = 30000;
  localparam int MODE_TIMEOUT = 20000;
  localparam int DRAIN_TIMEOUT = 60000;
  localparam int INDEPENDENT_LATENCY = 2;
  localparam int INPUT_STAGE_BLOCKS = 2;
  // The input stage takes a scrambled block only when it is empty
  localparam int SCRAMBLED_STAGE_BLOCKS = 1;

  // Clock and resets
  logic clk = 0;
  logic agg_rst_n = 0;
  logic presetn = 0;
  logic [NUM_SOURCES-1:0] src_rst_n = '0;

  always #1 clk = ~clk;

  // Source ports
  logic [NUM_SOURCES-1:0] src_valid;
  logic [NUM_SOURCES-1:0][BLOCK_W-1:0] src_block;
  logic [NUM_SOURCES-1:0][BLOCK_W-1:0] src_plain;
  logic [NUM_SOURCES-1:0] src_ready;
  logic [NUM_SOURCES-1:0] src_raw;
  logic raw_req;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // Lanes
  logic [NUM_LANES-1:0] lane_valid;
  logic [NUM_LANES-1:0][BLOCK_W-1:0] lane_block;
  logic [NUM_LANES-1:0] lane_ready;

  // Blocks are unpacked arrays at the design ports
  logic [BLOCK_W-1:0] dut_src_block[NUM_SOURCES];
  logic [BLOCK_W-1:0] dut_lane_block[NUM_LANES];

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_src_blocks
    assign dut_src_block[s] = src_block[s];
  end

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane_blocks
    assign lane_block[k] = dut_lane_block[k];
  end

  tgr_agg u_dut (
      .i_clk       (clk),
      .i_rst_n     (agg_rst_n),
      .i_presetn   (presetn),
      .i_src_rst_n (src_rst_n),
      .i_src_valid (src_valid),
      .i_src_block (dut_src_block),
      .o_src_ready (src_ready),
      .i_src_raw   (src_raw),
      .o_raw_req   (raw_req),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_pprot     (pprot),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_lane_valid(lane_valid),
      .o_lane_block(dut_lane_block),
      .i_lane_ready(lane_ready)
  );

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_src
    tb_agg_source #(
        .SOURCE(s)
    ) u_src (
        .i_clk    (clk),
        .i_rst_n  (src_rst_n[s]),
        .i_raw_req(raw_req),
        .o_valid  (src_valid[s]),
        .o_block  (src_block[s]),
        .o_plain  (src_plain[s]),
        .i_ready  (src_ready[s]),
        .o_raw    (src_raw[s])
    );
  end

  tb_bond_rx #(
      .NAME("rx")
  ) u_rx (
      .i_clk       (clk),
      .i_rst_n     (agg_rst_n),
      .i_src_rst_n (src_rst_n),
      .i_src_valid (src_valid),
      .i_src_ready (src_ready),
      .i_src_block (src_block),
      .i_src_raw   (src_raw),
      .i_lane_valid(lane_valid),
      .i_lane_block(lane_block),
      .o_lane_ready(lane_ready)
  );

  tb_apb_bfm u_apb (
      .i_clk    (clk),
      .i_presetn(presetn),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_pready (pready),
      .i_prdata (prdata),
      .i_pslverr(pslverr)
  );

  // Count cycles between falling edges so every sampling process sees one value
  always @(negedge clk) cycle++;

  // Register file shadow and expected counters
  logic [MODE_W-1:0] mode_shadow = '0;
  longint unsigned proto_expect[NUM_SOURCES];
  longint unsigned proto_uncertain[NUM_SOURCES];
  longint unsigned proto_edge[NUM_SOURCES];
  longint unsigned proto_edge_count[NUM_SOURCES];
  longint unsigned aborts_expect = 0;
  longint unsigned frames_base[NUM_SOURCES];
  longint unsigned aborts_base = 0;
  longint unsigned marker_base = 0;

  // Core reset started a set number of cycles after a protocol error
  int reset_after_error = -1;
  longint unsigned reset_at = 0;
  int reset_left = 0;

  // Expected frames per source, in the order their last block was taken
  tb_agg_frame expect_q[NUM_SOURCES][$];
  bit fifo_open[NUM_SOURCES];
  tb_agg_frame fifo_frame[NUM_SOURCES];
  bit lane_open[NUM_SOURCES];
  tb_agg_frame lane_frame[NUM_SOURCES];
  bit lossy[NUM_SOURCES];
  bit raw_to_lane = 0;
  bit raw_req_fell = 0;
  int agg_epoch = 0;
  longint unsigned matched = 0;
  longint unsigned lost = 0;
  longint unsigned src_resets[NUM_SOURCES];
  longint unsigned agg_resets = 0;
  longint unsigned last_delivery = 0;

  // Raw blocks bound for an independent lane, held as the input stage holds them
  // A raw block has left the two-entry stage once two later raw blocks were
  // taken, or once a scrambled block was taken, which the stage takes only
  // when empty. A test that aims an instance reset names in stage_drop the
  // newest raw blocks that the reset drops, and the event it cuts must then
  // arrive exactly.
  bit stage_model = 0;
  logic [BLOCK_W-1:0] raw_stage[NUM_SOURCES][$];
  logic [BLOCK_W-1:0] stage_drop[NUM_SOURCES][$];
  bit stage_aimed[NUM_SOURCES] = '{0, 0, 0, 0};
  longint unsigned exact_cuts = 0;

  // Scrambled blocks routed to each independent lane, for the bit-exact check
  bit exact_check = 0;
  bit exact_on[NUM_LANES];
  logic [BLOCK_W-1:0] exact_q[NUM_LANES][$];
  longint unsigned exact_cycle_q[NUM_LANES][$];
  longint unsigned exact_blocks = 0;
  longint unsigned exact_late = 0;
  longint unsigned exact_on_time = 0;
  longint unsigned exact_latency_max = 0;
  longint unsigned exact_latency_min = 64'hFFFF_FFFF;
  longint unsigned exact_group_checks = 0;
  bit lane_have_take[NUM_LANES];
  longint unsigned lane_last_take[NUM_LANES];

  // Lane monitor of the testbench, independent of the receiver
  logic [SCRAMBLER_W-1:0] monitor_state[NUM_LANES];
  bit expect_reset_idle[NUM_LANES];
  longint unsigned markers_taken[NUM_LANES];
  longint unsigned last_markers_taken[NUM_LANES];
  longint unsigned reset_idles_seen = 0;
  longint unsigned headers_taken[NUM_SOURCES] = '{0, 0, 0, 0};
  longint unsigned lane_offer[NUM_LANES];
  bit lane_prev_valid[NUM_LANES];
  bit lane_prev_ready[NUM_LANES];
  bit new_offer[NUM_LANES];
  logic [63:0] offered[NUM_LANES];
  bit group_seen = 0;
  int group_seen_lanes = 0;
  int last_group_lanes = 0;
  longint unsigned last_round_cycle = 0;
  bit lane0_after_last = 0;
  longint unsigned came_on_idle[NUM_LANES];
  int came_on_checks = 0;

  // Cycles in which a source waited on a full FIFO
  bit waiting_at[longint unsigned];
  bit record_waiting = 0;

  // Settings and state of the run
  longint unsigned cycle_limit = 64'd3_000_000;
  bit agg_rst_prev = 1;
  logic [NUM_SOURCES-1:0] src_rst_prev = '1;
  bit first_after_agg_reset = 0;
  bit first_after_src_reset[NUM_SOURCES];
  int first_takes_agg = 0;
  int first_takes_src = 0;
  bit finishing = 0;

  initial begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      proto_expect[s] = 0;
      proto_uncertain[s] = 0;
      proto_edge[s] = 0;
      proto_edge_count[s] = 0;
      frames_base[s] = 0;
      fifo_open[s] = 0;
      lane_open[s] = 0;
      lossy[s] = 1;
      src_resets[s] = 0;
      first_after_src_reset[s] = 0;
    end
    for (int k = 0; k < NUM_LANES; k++) begin
      exact_on[k] = 0;
      lane_have_take[k] = 0;
      lane_last_take[k] = 0;
      monitor_state[k] = '1;
      expect_reset_idle[k] = 0;
      markers_taken[k] = 0;
      last_markers_taken[k] = 0;
      lane_offer[k] = 0;
      lane_prev_valid[k] = 0;
      lane_prev_ready[k] = 0;
      new_offer[k] = 0;
      came_on_idle[k] = 0;
    end
  end

  // Expected frames

  function automatic tb_agg_frame open_frame(int source, bit bonded,
                                             logic [BLOCK_W-1:0] block);
    tb_agg_frame item;
    item = new();
    item.source = source;
    item.bonded = bonded;
    item.epoch = agg_epoch;
    item.first_cycle = cycle;
    item.blocks.push_back(block);
    return item;
  endfunction

  function automatic void push_expect(tb_agg_frame item);
    item.last_cycle = cycle;
    expect_q[item.source].push_back(item);
  endfunction

  // Cut the open frames of a source
  function automatic void cut_open(int source);
    if (fifo_open[source]) begin
      fifo_frame[source].cut = 1;
      fifo_frame[source].losable = 1;
      push_expect(fifo_frame[source]);
      fifo_open[source] = 0;
    end
    if (lane_open[source]) begin
      lane_frame[source].cut = 1;
      lane_frame[source].losable = 1;
      push_expect(lane_frame[source]);
      lane_open[source] = 0;
    end
  endfunction

  // Frame check of a source FIFO, written from the specification
  function automatic void fifo_abort(int source);
    fifo_frame[source].aborted = 1;
    fifo_frame[source].reason = int'(ABORT_PROTOCOL);
    push_expect(fifo_frame[source]);
    fifo_open[source] = 0;
    aborts_expect++;
  endfunction

  function automatic void fifo_block(int source, logic [BLOCK_W-1:0] block);
    logic [63:0] payload;
    longint unsigned errors_before;
    payload = block[BLOCK_W-1:2];
    errors_before = proto_expect[source];
    fifo_check(source, block);
    if (proto_expect[source] != errors_before) begin
      proto_edge[source] = cycle;
      proto_edge_count[source] = proto_expect[source] - errors_before;
      if (reset_after_error >= 0) begin
        reset_at = cycle + longint'(reset_after_error);
        reset_after_error = -1;
      end
    end
    if (tb_pkg::verbose && proto_expect[source] != errors_before) begin
      info($sformatf("source %0d: protocol error on block %b/%016h", source, block[1:0], payload));
    end
  endfunction

  function automatic void fifo_check(int source, logic [BLOCK_W-1:0] block);
    logic [63:0] payload;
    payload = block[BLOCK_W-1:2];
    if (block[1:0] == SYNC_DATA) begin
      if (fifo_open[source]) fifo_frame[source].blocks.push_back(block);
      else proto_expect[source]++;
      return;
    end
    case (payload[7:0])
      BT_IDLE: ;
      BT_HEADER: begin
        if (fifo_open[source]) begin
          proto_expect[source]++;
          fifo_abort(source);
        end else begin
          fifo_frame[source] = open_frame(source, 1, block);
          fifo_open[source]  = 1;
        end
      end
      BT_TRAILER: begin
        if (fifo_open[source]) begin
          fifo_frame[source].blocks.push_back(block);
          push_expect(fifo_frame[source]);
          fifo_open[source] = 0;
        end else begin
          proto_expect[source]++;
        end
      end
      BT_SERVICE: begin
        if (fifo_open[source]) begin
          proto_expect[source]++;
          fifo_abort(source);
        end else begin
          push_expect(open_frame(source, 1, block));
        end
      end
      default: begin
        proto_expect[source]++;
        if (fifo_open[source]) fifo_abort(source);
      end
    endcase
  endfunction

  // Instance lane decoding of blocks sent on an independent lane
  function automatic void lane_block_in(int source, logic [BLOCK_W-1:0] block);
    logic [63:0] payload;
    payload = block[BLOCK_W-1:2];
    if (block[1:0] == SYNC_DATA) begin
      if (lane_open[source]) lane_frame[source].blocks.push_back(block);
      return;
    end
    case (payload[7:0])
      BT_HEADER: begin
        if (lane_open[source]) begin
          lane_frame[source].cut = 1;
          lane_frame[source].losable = 1;
          push_expect(lane_frame[source]);
        end
        lane_frame[source] = open_frame(source, 0, block);
        lane_open[source]  = 1;
      end
      BT_TRAILER: begin
        if (lane_open[source]) begin
          lane_frame[source].blocks.push_back(block);
          push_expect(lane_frame[source]);
          lane_open[source] = 0;
        end
      end
      BT_SERVICE: push_expect(open_frame(source, 0, block));
      default: ;
    endcase
  endfunction

  // Hand the raw blocks that have left the input stage to the lane decoder
  function automatic void stage_raw(int source, logic [BLOCK_W-1:0] plain);
    raw_stage[source].push_back(plain);
    if (raw_stage[source].size() > INPUT_STAGE_BLOCKS) begin
      lane_block_in(source, raw_stage[source].pop_front());
    end
  endfunction

  function automatic void stage_flush(int source);
    while (raw_stage[source].size() != 0) lane_block_in(source, raw_stage[source].pop_front());
  endfunction

  // Instance reset: the raw head may leave in the first cycle, the rest is dropped
  function automatic void stage_reset(int source);
    int keep;
    if (!stage_aimed[source]) begin
      stage_flush(source);
      return;
    end
    keep = raw_stage[source].size() - stage_drop[source].size();
    check(keep >= 0, $sformatf("source %0d: %0d raw blocks to drop at the reset, %0d in the stage model",
                               source, stage_drop[source].size(), raw_stage[source].size()));
    foreach (stage_drop[source][i]) begin
      if (keep < 0) break;
      check(raw_stage[source][keep+i] == stage_drop[source][i], $sformatf(
            "source %0d: raw block %0d dropped at the reset is %016h, the stage model holds %016h",
            source, i, stage_drop[source][i][BLOCK_W-1:2], raw_stage[source][keep+i][BLOCK_W-1:2]));
    end
    for (int i = 0; i < keep; i++) lane_block_in(source, raw_stage[source][i]);
    raw_stage[source].delete();
    stage_drop[source].delete();
    stage_aimed[source] = 0;

    // The event that the notice cuts holds exactly the blocks sent ahead of it
    if (lane_open[source]) begin
      lane_frame[source].cut = 1;
      lane_frame[source].exact_cut = 1;
      push_expect(lane_frame[source]);
      lane_open[source] = 0;
    end
  endfunction

  // Route one accepted source block as the specification does
  function automatic void accept(int source, logic [BLOCK_W-1:0] plain, logic [BLOCK_W-1:0] sent,
                                 logic raw);
    if (raw) begin
      if (raw_to_lane && stage_model) stage_raw(source, plain);
      else if (raw_to_lane) lane_block_in(source, plain);
      else fifo_block(source, plain);
      return;
    end
    if (stage_model) stage_flush(source);
    if (!lossy[source]) begin
      lane_block_in(source, plain);
      if (exact_check) begin
        exact_q[source].push_back(sent);
        exact_cycle_q[source].push_back(cycle);
      end
    end
  endfunction

  // Frames of a source that a reset may remove
  function automatic void mark_losable(int source, bit fifo_only);
    foreach (expect_q[source][i]) begin
      if (!fifo_only || expect_q[source][i].bonded) expect_q[source][i].losable = 1;
    end
  endfunction

  // Watch the source ports and the resets
  always @(posedge clk) begin
    if (!agg_rst_n) begin
      if (agg_rst_prev) begin
        agg_epoch++;
        agg_resets++;
        for (int s = 0; s < NUM_SOURCES; s++) begin
          stage_flush(s);
          cut_open(s);
          mark_losable(s, 0);
          lossy[s] = 1;
          if (proto_edge[s] + 1 == cycle) proto_uncertain[s] += proto_edge_count[s];
        end
        for (int k = 0; k < NUM_LANES; k++) begin
          exact_on[k] = 0;
          exact_q[k].delete();
          exact_cycle_q[k].delete();
          lane_have_take[k] = 0;
        end
      end
    end else if (!agg_rst_prev) begin
      raw_to_lane = !mode_shadow[MODE_BONDED_BIT];
      raw_req_fell = 0;
      first_after_agg_reset = 1;
      for (int k = 0; k < NUM_LANES; k++) expect_reset_idle[k] = 1;
    end else begin
      first_after_agg_reset = 0;
    end
    if (agg_rst_n && !raw_req) raw_req_fell = 1;
    if (agg_rst_n && raw_req && raw_req_fell) raw_to_lane = 0;

    for (int s = 0; s < NUM_SOURCES; s++) begin
      first_after_src_reset[s] = src_rst_n[s] && !src_rst_prev[s];
      if (!src_rst_n[s] && src_rst_prev[s]) begin
        src_resets[s]++;
        if (stage_model) stage_reset(s);
        cut_open(s);
        mark_losable(s, 1);
      end
      if (agg_rst_n && lossy[s] && src_raw[s]) lossy[s] = 0;

      // A transfer in the first cycle after a reset is taken
      if (src_valid[s] && src_rst_n[s] && agg_rst_n) begin
        if (first_after_agg_reset && (!src_raw[s] || mode_shadow[MODE_BONDED_BIT])) begin
          first_takes_agg++;
          check(src_ready[s], $sformatf(
                "source %0d: block not taken in the first cycle after the core reset of tgr_agg",
                s));
        end
        if (first_after_src_reset[s] && src_raw[s] && !raw_to_lane) begin
          first_takes_src++;
          check(src_ready[s], $sformatf(
                "source %0d: block not taken in the first cycle after its core reset", s));
        end
      end
      if (agg_rst_n && src_rst_n[s] && src_valid[s] && src_ready[s]) begin
        accept(s, src_plain[s], src_block[s], src_raw[s]);
      end
      if (record_waiting && src_valid[s] && !src_ready[s] && src_raw[s]) waiting_at[cycle] = 1;
    end
    agg_rst_prev = agg_rst_n;
    src_rst_prev = src_rst_n;

    // Core reset a set number of cycles after a protocol error
    if (reset_at != 0 && cycle >= reset_at) begin
      info($sformatf("core reset of tgr_agg %0d cycles after a block in error was taken",
                     cycle - proto_edge[0] + 1));
      agg_rst_n <= 0;
      reset_at = 0;
      reset_left = 3;
    end else if (reset_left != 0) begin
      reset_left--;
      if (reset_left == 0) agg_rst_n <= 1;
    end
  end

  // Lane monitor

  always @(posedge clk) begin
    logic [63:0] payload;
    logic [SCRAMBLER_W-1:0] state;
    for (int k = 0; k < NUM_LANES; k++) begin
      new_offer[k] = 0;
      if (lane_valid[k] && !(lane_prev_valid[k] && !lane_prev_ready[k])) begin
        lane_offer[k] = cycle;
        new_offer[k] = agg_rst_n;
        state = monitor_state[k];
        offered[k] = descramble(lane_block[k][BLOCK_W-1:2], state);
      end
      lane_prev_valid[k] = lane_valid[k];
      lane_prev_ready[k] = lane_ready[k];
      if (agg_rst_n && lane_valid[k] && lane_ready[k]) begin
        state = monitor_state[k];
        payload = descramble(lane_block[k][BLOCK_W-1:2], state);
        monitor_state[k] = state;

        // First block after the core reset of tgr_agg
        if (expect_reset_idle[k]) begin
          expect_reset_idle[k] = 0;
          reset_idles_seen++;
          check(lane_block[k][1:0] == SYNC_CTRL && lane_block[k][BLOCK_W-1:2] == reset_idle_wire(),
                $sformatf(
                "lane %0d: first block after the core reset is %b/%016h, not the idle scrambled from all ones",
                k, lane_block[k][1:0], lane_block[k][BLOCK_W-1:2]));
        end
        if (lane_block[k][1:0] == SYNC_CTRL && payload[7:0] == BT_HEADER) begin
          headers_taken[payload[HEADER_SOURCE_LSB+:SOURCE_W]]++;
        end
        if (is_marker(lane_block[k][1:0], payload)) begin
          markers_taken[k]++;
          if (payload[MARKER_LAST_BIT]) last_markers_taken[k]++;
        end

        // Bit-exact independent lane between a last marker and the next group
        if (exact_check) begin
          if (is_marker(lane_block[k][1:0], payload)) begin
            if (payload[MARKER_LAST_BIT]) begin
              exact_on[k] = 1;
            end else if (exact_on[k]) begin
              exact_on[k] = 0;
              group_flush_check(k);
            end
          end else if (exact_on[k]) begin
            exact_compare(k);
          end
        end
        lane_have_take[k] = 1;
        lane_last_take[k] = cycle;
      end
    end
    check_lane_states();
  end

  // Compare a lane block with the next scrambled block of its instance
  // A block taken in cycle t is due on the lane in cycle t + 2, or as soon
  // as the block timing lets the lane offer again after its previous take.
  function automatic void exact_compare(int k);
    longint unsigned taken_cycle;
    longint unsigned due;
    if (exact_q[k].size() == 0) begin
      check(0, $sformatf("lane %0d: block %016h with no block of instance %0d taken", k,
                         lane_block[k][BLOCK_W-1:2], k));
      return;
    end
    check(lane_block[k] == exact_q[k][0], $sformatf(
          "lane %0d: block %b/%016h, instance %0d sent %b/%016h", k, lane_block[k][1:0],
          lane_block[k][BLOCK_W-1:2], k, exact_q[k][0][1:0], exact_q[k][0][BLOCK_W-1:2]));
    void'(exact_q[k].pop_front());
    taken_cycle = exact_cycle_q[k].pop_front();
    if (lane_offer[k] - taken_cycle > exact_latency_max) begin
      exact_latency_max = lane_offer[k] - taken_cycle;
    end
    if (lane_offer[k] - taken_cycle < exact_latency_min) begin
      exact_latency_min = lane_offer[k] - taken_cycle;
    end
    due = taken_cycle + INDEPENDENT_LATENCY;
    if (lane_offer[k] == due) exact_on_time++;
    if (lane_have_take[k] && lane_last_take[k] + BLOCK_CYCLES > due) begin
      due = lane_last_take[k] + BLOCK_CYCLES;
    end
    if (lane_offer[k] != due) begin
      exact_late++;
      if (tb_pkg::verbose || exact_late <= 5) begin
        info($sformatf("lane %0d: block taken in cycle %0d offered in cycle %0d, due in cycle %0d",
                       k, taken_cycle, lane_offer[k], due));
      end
    end
    exact_blocks++;
  endfunction

  // Every scrambled block taken before a group starts has been sent
  function automatic void group_flush_check(int k);
    exact_group_checks++;
    for (int j = 0; j < NUM_LANES; j++) begin
      check(exact_q[j].size() == 0, $sformatf(
            "lane %0d joins a group while %0d scrambled blocks of instance %0d are unsent", k,
            exact_q[j].size(), j));
    end
  endfunction

  // Lanes that are off offer nothing, and a lane that comes on sends an idle
  // in the last marker round of the old group
  function automatic void check_lane_states();
    bit last_round;
    logic [63:0] payload;
    last_round = 0;
    if (!agg_rst_n) begin
      group_seen = 0;
      lane0_after_last = 0;
    end else if (new_offer[0]) begin
      payload = offered[0];
      if (is_marker(lane_block[0][1:0], payload) && !payload[MARKER_LAST_BIT]) begin
        if (lane0_after_last && code_lanes(payload[11:10]) > last_group_lanes) begin
          for (int k = last_group_lanes; k < code_lanes(payload[11:10]); k++) begin
            came_on_checks++;
            check(came_on_idle[k] == last_round_cycle, $sformatf(
                  "lane %0d joins a group of %0d lanes without an idle in the last marker round",
                  k, code_lanes(payload[11:10])));
          end
        end
        group_seen = 1;
        group_seen_lanes = code_lanes(payload[11:10]);
      end else if (is_marker(lane_block[0][1:0], payload) && group_seen) begin
        last_round = 1;
        group_seen = 0;
        last_group_lanes = group_seen_lanes;
        last_round_cycle = cycle;
      end
      lane0_after_last = last_round;
    end
    for (int k = 1; k < NUM_LANES; k++) begin
      if (!new_offer[k]) continue;
      if (group_seen && k >= group_seen_lanes) begin
        check(0, $sformatf("lane %0d offers a block while bonded on %0d lanes", k,
                           group_seen_lanes));
      end
      if (last_round && k >= last_group_lanes) begin
        check(is_idle(lane_block[k][1:0], offered[k]), $sformatf(
              "lane %0d offers %016h with the last marker round of %0d lanes, not an idle", k,
              offered[k], last_group_lanes));
        came_on_idle[k] = cycle;
      end
    end
  endfunction

  // Idle scrambled from the all-ones state
  function automatic logic [63:0] reset_idle_wire();
    logic [SCRAMBLER_W-1:0] state;
    state = '1;
    return scramble(IDLE_PAYLOAD, state);
  endfunction

  // Scoreboard

  // Event frames delivered whole, by path and fine-time flags of the header
  longint unsigned flag_frames[2][1<<HEADER_FLAGS_W];

  initial begin
    foreach (flag_frames[b, f]) flag_frames[b][f] = 0;
  end

  function automatic void count_flags(tb_agg_frame got);
    if (got.blocks.size() == 0 || !is_header(got.blocks[0])) return;
    flag_frames[got.bonded][header_flags(got.blocks[0])]++;
  endfunction

  // Two frames that differ only in the fine-time flags of their headers
  function automatic bit only_flags_differ(tb_agg_frame got, tb_agg_frame want);
    logic [BLOCK_W-1:0] mask;
    if (got.blocks.size() != want.blocks.size() || got.blocks.size() == 0) return 0;
    if (!is_header(got.blocks[0]) || !is_header(want.blocks[0])) return 0;
    if (header_flags(got.blocks[0]) == header_flags(want.blocks[0])) return 0;
    mask = '1;
    mask[2+HEADER_SEND_BIT+:HEADER_FLAGS_W] = '0;
    if ((got.blocks[0] & mask) !== (want.blocks[0] & mask)) return 0;
    for (int i = 1; i < got.blocks.size(); i++) begin
      if (got.blocks[i] !== want.blocks[i]) return 0;
    end
    return 1;
  endfunction

  // Check that a path carried headers with every pattern of the flags
  function automatic void check_flag_patterns(bit bonded);
    for (int f = 0; f < (1 << HEADER_FLAGS_W); f++) begin
      check(flag_frames[bonded][f] > 0, $sformatf(
            "no event frame with SEND %0d GATE %0d delivered on the %s lanes", f % 2, f / 2,
            bonded ? "bonded" : "independent"));
    end
  endfunction

  function automatic void match(int source, tb_agg_frame got);
    tb_agg_frame want;
    last_delivery = cycle;
    forever begin
      if (expect_q[source].size() == 0) begin
        check(0, $sformatf("source %0d: %s received, none expected", source, got.text()));
        return;
      end
      want = expect_q[source][0];

      // Event cut on its independent lane by a core reset of its source
      if (got.cut) begin
        if (want.cut && !got.bonded && !want.bonded && got.blocks.size() != 0 &&
            (want.exact_cut ? same_blocks(got, want) : is_prefix(got, want))) begin
          check(1, "");
          if (want.exact_cut) exact_cuts++;
          void'(expect_q[source].pop_front());
          lost++;
          return;
        end
      end

      // Frame closed by an abort
      if (got.aborted) begin
        if (got.reason == int'(ABORT_PROTOCOL) && want.aborted && same_blocks(got, want)) begin
          check(1, "");
          void'(expect_q[source].pop_front());
          matched++;
          return;
        end
        if (got.reason == int'(ABORT_SOURCE_RESET) && want.losable && got.blocks.size() != 0 &&
            is_prefix(got, want)) begin
          check(1, "");
          void'(expect_q[source].pop_front());
          lost++;
          return;
        end
      end else if (!want.aborted && !want.cut && same_blocks(got, want)) begin
        check(got.bonded == want.bonded, $sformatf(
              "source %0d: frame sent toward the %s lanes arrived on the %s lanes", source,
              want.bonded ? "bonded" : "independent", got.bonded ? "bonded" : "independent"));
        check(got.epoch == want.epoch, $sformatf(
              "source %0d: frame taken before a core reset of tgr_agg delivered after it", source));
        void'(expect_q[source].pop_front());
        matched++;
        count_flags(got);
        return;
      end

      // A frame that a reset removed
      if (want.losable) begin
        void'(expect_q[source].pop_front());
        lost++;
        continue;
      end
      if (only_flags_differ(got, want)) begin
        check(0, $sformatf("source %0d: header %016h arrived with the fine-time flags of %016h",
                           source, want.blocks[0][BLOCK_W-1:2], got.blocks[0][BLOCK_W-1:2]));
      end
      check(0, $sformatf("source %0d: %s received, expected %s", source, got.text(),
                         want.text()));
      void'(expect_q[source].pop_front());
      return;
    end
  endfunction

  always @(negedge clk) begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      while (u_rx.frames[s].size() != 0) match(s, u_rx.frames[s].pop_front());
    end
  end

  // Expected frames that must still arrive
  function automatic int strict_pending();
    int count;
    count = 0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      foreach (expect_q[s][i]) begin
        if (!expect_q[s][i].losable) count++;
      end
    end
    return count;
  endfunction

  // Watchdog and end of test

  function automatic void finish_test();
    if (finishing) return;
    finishing = 1;
    u_rx.report();
    info($sformatf("%0d frames matched, %0d removed by resets, %0d bit-exact lane blocks",
                   matched, lost, exact_blocks));
    info($sformatf(
         "event frames by header SEND/GATE 0/0, 1/0, 0/1, 1/1: bonded %0d %0d %0d %0d, independent %0d %0d %0d %0d",
         flag_frames[1][0],
         flag_frames[1][1],
         flag_frames[1][2],
         flag_frames[1][3],
         flag_frames[0][0],
         flag_frames[0][1],
         flag_frames[0][2],
         flag_frames[0][3]
         ));
    $display("%s: %0d passed, %0d failed", test_name, tb_pkg::checks_passed,
             tb_pkg::checks_failed);
    if (tb_pkg::checks_failed > 0) $fatal(1, "%s failed", test_name);
    $finish;
  endfunction

  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      check(0, $sformatf("cycle limit %0d reached", cycle_limit));
      finish_test();
    end
    if (strict_pending() == 0 || u_rx.force_stall != '0) last_delivery = cycle;
    if (cycle - last_delivery > WATCHDOG_CYCLES) begin
      check(0, $sformatf("watchdog: no frame received for %0d cycles with %0d frames due",
                         cycle - last_delivery, strict_pending()));
      finish_test();
    end
  end

  // The register file answers nothing while in reset
  always @(posedge clk) begin
    if (!presetn && pready) check(0, "o_pready high while i_presetn is low");
  end

  // Register access

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, bit expect_error = 0,
                           logic [3:0] strobe = 4'hF);
    bit error;
    u_apb.write_strobe(addr, data, strobe, error);
    check(error == expect_error, $sformatf("write of %08h to 0x%03h (strobe %h): PSLVERR %0d, expected %0d",
                                           data, addr, strobe, error, expect_error));
    if (!error && addr == AGG_REG_MODE) mode_shadow = data[MODE_W-1:0];
    if (!error && addr == AGG_REG_AM_PERIOD) begin
      u_rx.am_period = int'(data);
      u_rx.am_period_changed = 1;
    end
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
    bit error;
    u_apb.read(addr, data, error);
    check(error == expect_error, $sformatf("read of 0x%03h: PSLVERR %0d, expected %0d", addr,
                                           error, expect_error));
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    reg_read(addr, data);
    check(data == value, $sformatf("%s (0x%03h) reads %08h, expected %08h", what, addr, data,
                                   value));
  endtask

  function automatic logic [MODE_W-1:0] mode_value(bit bonded, int lanes, bit prbs);
    return {prbs, lanes_code(lanes), bonded};
  endfunction

  task automatic set_mode(bit bonded, int lanes, bit prbs = 0);
    string text;
    text = bonded ? $sformatf("bonded on %0d lanes", lanes) : "independent";
    if (prbs) text = {text, " with PRBS"};
    info($sformatf("MODE %s", text));
    reg_write(AGG_REG_MODE, 32'(mode_value(bonded, lanes, prbs)));
  endtask

  // Poll STATUS until the mode in force matches and no step runs
  task automatic wait_mode(bit bonded, int lanes, bit prbs = 0, int limit = MODE_TIMEOUT);
    logic [31:0] status;
    logic [31:0] want;
    longint unsigned start;
    start = cycle;
    want = 0;
    want[STATUS_BONDED_BIT] = bonded;
    want[STATUS_LANES_LSB+:2] = bonded ? lanes_code(lanes) : 2'd0;
    want[STATUS_PRBS_BIT] = prbs;
    want[STATUS_LANE_ON_LSB+:NUM_LANES] = bonded ? 4'((1 << lanes) - 1) : 4'hF;
    forever begin
      reg_read(AGG_REG_STATUS, status);
      status[STATUS_RAW_LSB+:NUM_SOURCES] = '0;
      if (status == want) break;
      if (cycle - start > longint'(limit)) begin
        check(0, $sformatf("STATUS reads %08h after %0d cycles, expected %08h", status,
                           cycle - start, want));
        break;
      end
      repeat (20) @(negedge clk);
    end
    info($sformatf("mode in force after %0d cycles, STATUS %08h", cycle - start, status));
  endtask

  // Stimulus helpers

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic void traffic(bit on);
    for (int s = 0; s < NUM_SOURCES; s++) source_ctl[s].endless = on;
  endfunction

  function automatic void source_setup(int gap, int data_min, int data_max, int service);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      source_ctl[s].gap_percent = gap;
      source_ctl[s].data_min = data_min;
      source_ctl[s].data_max = data_max;
      source_ctl[s].service_percent = service;
    end
  endfunction

  function automatic bit sources_done();
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (!source_ctl[s].done()) return 0;
    end
    return 1;
  endfunction

  // Stop the sources and wait until every frame has arrived
  task automatic drain(string what);
    longint unsigned start;
    start = cycle;
    traffic(0);
    while (!sources_done() && cycle - start < DRAIN_TIMEOUT) @(negedge clk);
    check(sources_done(), $sformatf("%s: sources still sending after %0d cycles", what,
                                    cycle - start));
    while (strict_pending() != 0 && cycle - start < DRAIN_TIMEOUT) @(negedge clk);
    check(strict_pending() == 0, $sformatf("%s: %0d frames never arrived", what,
                                           strict_pending()));

    // Let the blocks behind the last frame through the lane skew
    repeat ((MAX_SKEW + 2) * BLOCK_CYCLES + 50) @(negedge clk);
    info($sformatf("%s drained in %0d cycles, %0d frames matched so far", what, cycle - start,
                   matched));
  endtask

  // List what never arrived
  function automatic void leftovers();
    int shown;
    shown = 0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      foreach (expect_q[s][i]) begin
        if (!expect_q[s][i].losable) begin
          if (shown < 10) check(0, $sformatf("never received: %s", expect_q[s][i].text()));
          shown++;
        end else begin
          lost++;
        end
      end
      expect_q[s].delete();
    end
  endfunction

  // Resets, driven after a rising edge
  task automatic pulse_agg_reset(int length);
    info($sformatf("core reset of tgr_agg for %0d cycles", length));
    @(posedge clk);
    agg_rst_n <= 0;
    repeat (length) @(posedge clk);
    agg_rst_n <= 1;
  endtask

  task automatic pulse_src_reset(int source, int length);
    info($sformatf("core reset of source %0d for %0d cycles", source, length));
    @(posedge clk);
    src_rst_n[source] <= 0;
    repeat (length) @(posedge clk);
    src_rst_n[source] <= 1;
  endtask

  // Marker rounds offered in a window of cycles
  function automatic int markers_between(longint unsigned after, longint unsigned upto);
    int count;
    count = 0;
    foreach (u_rx.marker_offers[i]) begin
      if (u_rx.marker_offers[i] > after && u_rx.marker_offers[i] <= upto) count++;
    end
    return count;
  endfunction

  // Compare the counters with the receiver and the source model
  // A counter shows an event a few cycles late, so marker rounds offered
  // within three cycles of the read or of the last clear may count or not.
  task automatic check_counters(string what, bit exact_frames = 1);
    logic [31:0] value;
    longint unsigned read_cycle;
    longint unsigned frames;
    int sure;
    int near;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      frames = u_rx.bonded_frames[s] - frames_base[s];
      reg_read(AGG_REG_FRAMES0 + 12'(4 * s), value);
      if (exact_frames) begin
        check(value == 32'(frames), $sformatf("%s: FRAMES%0d reads %0d, the bonded lanes carried %0d",
                                              what, s, value, frames));
      end else begin
        check(value >= 32'(frames), $sformatf(
              "%s: FRAMES%0d reads %0d, below the %0d frames received", what, s, value, frames));
      end
      reg_read(AGG_REG_PROTO_ERRORS0 + 12'(4 * s), value);
      check(value <= 32'(proto_expect[s]) && value + 32'(proto_uncertain[s]) >= 32'(proto_expect[s]),
            $sformatf({"%s: PROTO_ERRORS%0d reads %0d, the frame check of the sent blocks gives %0d",
                       " (%0d of them on blocks taken in the last cycle before a core reset)"}, what,
                      s, value, proto_expect[s], proto_uncertain[s]));
    end
    reg_read(AGG_REG_ABORTS, value);
    check(value == 32'(u_rx.aborts - aborts_base), $sformatf(
          "%s: ABORTS reads %0d, the lanes carried %0d", what, value, u_rx.aborts - aborts_base));
    read_cycle = cycle;
    reg_read(AGG_REG_MARKER_ROUNDS, value);
    if (exact_frames) begin
      while (u_rx.horizon() <= read_cycle + 3 && cycle - read_cycle < 5000) @(negedge clk);
      sure = markers_between(marker_base + 3, read_cycle - 3);
      near = markers_between(marker_base - 3, marker_base + 3) +
          markers_between(read_cycle - 3, read_cycle + 3);
      check(value >= 32'(sure) && value <= 32'(sure + near), $sformatf(
            "%s: MARKER_ROUNDS reads %0d, the lanes carried %0d and %0d more near the read or the clear",
            what, value, sure, near));
    end
    info($sformatf("%s: counters read", what));
  endtask

  // Start the expected counters again after COUNTER_CLEAR or a register reset
  function automatic void counters_cleared(longint unsigned at);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      proto_expect[s] = 0;
      proto_uncertain[s] = 0;
      frames_base[s] = u_rx.bonded_frames[s];
    end
    aborts_base = u_rx.aborts;
    marker_base = at;
  endfunction

  // Reset everything and start the receiver
  task automatic start(bit bonded, int lanes, bit with_traffic = 0);
    @(posedge clk);
    presetn <= 0;
    agg_rst_n <= 0;
    src_rst_n <= '0;
    repeat (4) @(posedge clk);
    presetn <= 1;
    src_rst_n <= '1;
    repeat (4) @(negedge clk);
    if (bonded) set_mode(1, lanes);
    traffic(with_traffic);
    pulse_agg_reset(2);
    wait_mode(bonded, lanes);
  endtask

  `include "tb_agg_tests.svh"
  `include "tb_agg_stage.svh"
  `include "tb_agg_raw_head.svh"

  initial begin
    tb_pkg::read_plusargs();
    u_rx.reseed(tb_pkg::seed);
    u_rx.verbose = tb_pkg::verbose;
    if ($value$plusargs("cycle_limit=%d", cycle_limit)) begin
    end
    info($sformatf("seed %0d", tb_pkg::seed));
    case (test_name)
      "agg_bonded": test_bonded();
      "agg_independent": test_independent();
      "agg_mode_change": test_mode_change();
      "agg_proto_errors": test_proto_errors();
      "agg_source_reset": test_source_reset();
      "agg_core_reset": test_core_reset();
      "agg_regs": test_regs();
      "agg_fairness": test_fairness();
      "agg_efficiency": test_efficiency();
      "agg_reset_count": test_reset_count();
      "agg_stage_reset_independent": test_stage_reset_independent();
      "agg_stage_reset_bonded": test_stage_reset_bonded();
      "agg_stage_ready": test_stage_ready();
      "agg_stage_mode_change": test_stage_mode_change();
      "agg_stage_leave_reset": test_stage_leave_reset();
      "agg_stage_raw_head": test_stage_raw_head();
      default: check(0, $sformatf("unknown test %s", test_name));
    endcase
    leftovers();
    check(u_rx.errors == 0, $sformatf("receiver reported %0d errors", u_rx.errors));
    finish_test();
  end

endmodule
