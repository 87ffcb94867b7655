// Source FIFO unit testbench

module tb_agg_src;
  import tgr_agg_pkg::*;

  localparam int SOURCE = 2;
  localparam logic [SOURCE_W-1:0] SOURCE_ID = SOURCE_W'(SOURCE);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic src_rst_n = 1'b1;
  logic valid = 1'b0;
  block_t block = '0;
  logic ready;
  logic raw = 1'b1;
  logic raw_to_fifo = 1'b1;
  scr_route_e scr_route = SCR_HOLD;
  logic [SRC_LEVEL_W-1:0] start_level = SRC_LEVEL_W'(START_LEVEL_RESET);
  logic head_valid;
  frame_block_t head;
  logic pop = 1'b0;
  logic frame_ready;
  logic empty;
  logic ind_valid;
  ind_block_t ind;
  logic ind_ready = 1'b0;
  logic proto_error;

  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;

  // Stimulus knobs
  int valid_percent = 100;
  int pop_percent = 100;
  int ind_ready_percent = 100;
  int pop_credit = -1;

  // Blocks waiting to be offered
  block_t pending[$];

  // Reference model of the source
  frame_block_t model_fifo[$];
  bit model_open = 0;
  bit model_started = 0;
  bit model_error = 0;
  bit model_frame_ready = 0;
  bit offer_taken = 0;

  // Tallies
  int frames_out = 0;
  int blocks_out = 0;
  int protocol_aborts = 0;
  int reset_aborts = 0;
  int errors_seen = 0;
  int ind_blocks = 0;
  int reset_lane_blocks = 0;
  int dropped = 0;
  int full_stalls = 0;
  int cut_through_frames = 0;

  tgr_agg_src #(
      .SOURCE(SOURCE)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_src_rst_n  (src_rst_n),
      .i_valid      (valid),
      .i_block      (block),
      .o_ready      (ready),
      .i_raw        (raw),
      .i_raw_to_fifo(raw_to_fifo),
      .i_scr_route  (scr_route),
      .i_start_level(start_level),
      .o_head_valid (head_valid),
      .o_head       (head),
      .i_pop        (pop),
      .o_frame_ready(frame_ready),
      .o_empty      (empty),
      .o_ind_valid  (ind_valid),
      .o_ind        (ind),
      .i_ind_ready  (ind_ready),
      .o_proto_error(proto_error)
  );

  always #5 clk = !clk;

  // Record one check
  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_agg_src: FAIL at cycle %0d: %s", cycle, message);
      $display("tb_agg_src:   model holds %0d, open %0d, started %0d, start level %0d",
               model_fifo.size(), model_open, model_started, start_level);
    end
  endfunction

  // Build blocks
  function automatic block_t control_block(logic [7:0] block_type, logic [63:8] fields);
    block_t result;
    result.sync = SYNC_CTRL;
    result.payload = {fields, block_type};
    return result;
  endfunction

  function automatic block_t data_block();
    block_t result;
    result.sync = SYNC_DATA;
    result.payload = {$urandom, $urandom};
    return result;
  endfunction

  function automatic block_t header_block();
    logic [63:8] fields;
    fields = 56'({$urandom, $urandom});
    fields[63:50] = '0;
    // Some headers carry junk in the source field, which must be overwritten
    if ($urandom_range(0, 7) == 0) begin
      fields[51:50] = 2'($urandom);
    end
    return control_block(BT_HEADER, fields);
  endfunction

  function automatic block_t trailer_block();
    logic [63:8] fields;
    fields = 56'({$urandom, $urandom});
    fields[63:31] = '0;
    return control_block(BT_TRAILER, fields);
  endfunction

  function automatic block_t service_block();
    logic [63:8] fields;
    fields = 56'({$urandom, $urandom});
    fields[15:8] = 8'($urandom_range(1, 2));
    if ($urandom_range(0, 7) == 0) begin
      fields[15:14] = 2'($urandom);
    end
    return control_block(BT_SERVICE, fields);
  endfunction

  function automatic block_t idle_block();
    return control_block(BT_IDLE, '0);
  endfunction

  function automatic block_t bad_block();
    block_t result;
    int kind;
    kind = $urandom_range(0, 3);
    result.payload = {$urandom, $urandom};
    unique case (kind)
      0: result.sync = 2'b00;
      1: result.sync = 2'b11;
      2: begin
        result.sync = SYNC_CTRL;
        result.payload[7:0] = BT_MARKER;
      end
      default: begin
        result.sync = SYNC_CTRL;
        result.payload[7:0] = BT_ABORT;
      end
    endcase
    return result;
  endfunction

  // Queue one event frame
  function automatic void add_frame(int data_count);
    pending.push_back(header_block());
    for (int n = 0; n < data_count; n++) begin
      pending.push_back(data_block());
    end
    pending.push_back(trailer_block());
  endfunction

  // Queue random traffic, with protocol errors when asked
  function automatic void add_traffic(int frames, int error_percent, int max_data);
    int kind;
    for (int n = 0; n < frames; n++) begin
      kind = $urandom_range(0, 5);
      if ($urandom_range(0, 99) < error_percent) begin
        unique case (kind)
          0: pending.push_back(header_block());
          1: pending.push_back(trailer_block());
          2: pending.push_back(data_block());
          3: pending.push_back(service_block());
          4: pending.push_back(idle_block());
          default: pending.push_back(bad_block());
        endcase
      end else if ($urandom_range(0, 4) == 0) begin
        pending.push_back(service_block());
      end else begin
        add_frame($urandom_range(0, max_data));
      end
      if ($urandom_range(0, 9) == 0) begin
        pending.push_back(idle_block());
      end
    end
  endfunction

  // Model: abort block of this source
  function automatic frame_block_t abort_block(logic [1:0] reason);
    frame_block_t result;
    result = '0;
    result.source = SOURCE_ID;
    result.last = 1'b1;
    result.is_abort = 1'b1;
    result.block.sync = SYNC_CTRL;
    result.block.payload[7:0] = BT_ABORT;
    result.block.payload[9:8] = SOURCE_ID;
    result.block.payload[11:10] = reason;
    return result;
  endfunction

  // Model: frame check and source field at the FIFO write
  function automatic void model_write(block_t offered);
    frame_block_t entry;
    bit error;
    logic [7:0] block_type;
    entry = '0;
    entry.source = SOURCE_ID;
    entry.block = offered;
    block_type = offered.payload[7:0];
    error = 0;
    if (offered.sync == SYNC_DATA) begin
      if (model_open) model_fifo.push_back(entry);
      else error = 1;
    end else if (offered.sync != SYNC_CTRL) begin
      error = 1;
    end else if (block_type == BT_IDLE) begin
      dropped++;
    end else if (block_type == BT_HEADER) begin
      if (model_open) begin
        error = 1;
      end else begin
        entry.block.payload[51:50] = SOURCE_ID;
        model_fifo.push_back(entry);
        model_open = 1;
      end
    end else if (block_type == BT_TRAILER) begin
      if (model_open) begin
        entry.last = 1'b1;
        model_fifo.push_back(entry);
        model_open = 0;
      end else begin
        error = 1;
      end
    end else if (block_type == BT_SERVICE) begin
      if (model_open) begin
        error = 1;
      end else begin
        entry.last = 1'b1;
        entry.block.payload[15:14] = SOURCE_ID;
        model_fifo.push_back(entry);
      end
    end else begin
      error = 1;
    end
    if (error) begin
      model_error = 1;
      if (model_open) begin
        model_fifo.push_back(abort_block(ABORT_PROTOCOL));
        model_open = 0;
      end
    end
  endfunction

  // Model: oldest unstarted frame complete or at the start level
  function automatic bit model_ready_now();
    int index;
    index = 0;
    if (model_started) begin
      while (index < model_fifo.size() && !model_fifo[index].last) index++;
      if (index == model_fifo.size()) return 0;
      index++;
    end
    if (index >= model_fifo.size()) return 0;
    for (int n = index; n < model_fifo.size(); n++) begin
      if (model_fifo[n].last) return 1;
    end
    return (model_fifo.size() - index) >= int'(start_level);
  endfunction

  // Model: block routed to the lane
  function automatic bit model_to_lane();
    return raw ? !raw_to_fifo : (scr_route == SCR_LANE);
  endfunction

  // Model: ready offered to the instance
  // A block bound for the lane passes straight through, so the lane ready
  // decides, in a source reset too. Only the FIFO is closed by it.
  function automatic bit model_ready();
    if (!rst_n) return 0;
    if (raw) return raw_to_fifo ? (src_rst_n && model_fifo.size() < SRC_DEPTH) : ind_ready;
    unique case (scr_route)
      SCR_LANE: return ind_ready;
      SCR_DROP: return 1;
      default:  return 0;
    endcase
  endfunction

  // Compare the registered outputs with the model
  function automatic void check_outputs();
    check(head_valid == (model_fifo.size() != 0), $sformatf(
          "head valid %0d, model holds %0d blocks", head_valid, model_fifo.size()));
    check(empty == (model_fifo.size() == 0), "empty flag");
    if (head_valid && model_fifo.size() != 0) begin
      check(head == model_fifo[0], $sformatf("head %h, model %h", head, model_fifo[0]));
    end
    check(frame_ready == model_frame_ready, $sformatf(
          "frame ready %0d, model %0d", frame_ready, model_frame_ready));
  endfunction

  // Compare the outputs decoded from the offered block
  function automatic void check_passed_through();
    bit expect_ind;
    expect_ind = valid && model_to_lane();
    check(ind_valid == expect_ind, $sformatf("independent valid %0d, model %0d", ind_valid,
                                             expect_ind));
    if (ind_valid && expect_ind) begin
      check(ind.block == block && ind.raw == raw, $sformatf(
            "independent block %h, offered %h with raw %0d", ind, block, raw));
    end
  endfunction

  // Run one cycle: outputs checked, inputs driven, model advanced
  task automatic step();
    bit take;
    bit popped;
    bit was_started;
    bit cut_through;
    frame_block_t popped_block;
    @(negedge clk);
    cycle++;
    check_outputs();
    if (failed > 40) begin
      $display("tb_agg_src: stopping after %0d failures", failed);
      $display("tb_agg_src: %0d passed, %0d failed", passed, failed);
      $finish;
    end

    // Drive the instance
    if (offer_taken) begin
      valid = 1'b0;
    end
    if (!valid && pending.size() != 0 && (src_rst_n || model_to_lane()) &&
        $urandom_range(0, 99) < valid_percent) begin
      valid = 1'b1;
      block = pending[0];
    end
    if (!src_rst_n && !model_to_lane()) begin
      valid = 1'b0;
    end

    // Drive the merge and the lane stage
    pop = 1'b0;
    if (head_valid && pop_credit != 0 && $urandom_range(0, 99) < pop_percent) begin
      pop = 1'b1;
      if (pop_credit > 0) pop_credit--;
    end
    ind_ready = ($urandom_range(0, 99) < ind_ready_percent);
    #1;

    check(ready == model_ready(), $sformatf("ready %0d, model %0d", ready, model_ready()));
    check_passed_through();
    take = valid && model_ready();
    if (valid && !model_ready() && raw && raw_to_fifo && rst_n && src_rst_n) full_stalls++;

    // Advance the model by the coming edge
    model_error = 0;
    if (!rst_n) begin
      model_fifo.delete();
      model_open = 0;
      model_started = 0;
      model_frame_ready = 0;
    end else begin
      popped = pop && model_fifo.size() != 0;
      was_started = model_started;
      if (popped) begin
        popped_block  = model_fifo.pop_front();
        model_started = !popped_block.last;
        blocks_out++;
        if (popped_block.last) frames_out++;
        if (!was_started && !popped_block.last) begin
          cut_through = 1;
          foreach (model_fifo[n]) if (model_fifo[n].last) cut_through = 0;
          if (cut_through) cut_through_frames++;
        end
        if (popped_block.is_abort) begin
          if (popped_block.block.payload[11:10] == ABORT_PROTOCOL) protocol_aborts++;
          else reset_aborts++;
        end
      end
      if (!src_rst_n) begin
        model_fifo.delete();
        model_open = 0;
        if (model_started) model_fifo.push_back(abort_block(ABORT_SOURCE_RESET));
      end
      if (take && !src_rst_n) begin
        check(model_to_lane() && ind_valid && ind_ready, "block taken in a source reset");
        ind_blocks++;
        reset_lane_blocks++;
      end else if (take) begin
        if (model_to_lane()) begin
          check(ind_valid && ind_ready, "lane block taken without the lane");
          ind_blocks++;
        end else if (raw) begin
          model_write(block);
          if (model_error) errors_seen++;
        end else begin
          dropped++;
        end
      end
      model_frame_ready = model_ready_now();
    end
    check(proto_error == model_error, $sformatf("protocol error pulse %0d, model %0d",
                                                proto_error, model_error));
    if (take) begin
      void'(pending.pop_front());
    end
    offer_taken = take;

    // Let the caller change the inputs only after the edge
    @(posedge clk);
    #1;
  endtask

  task automatic run(int cycles);
    for (int n = 0; n < cycles; n++) step();
  endtask

  // Run until every queued block has been offered and taken
  task automatic drain_input();
    int guard;
    guard = 0;
    while ((pending.size() != 0 || valid) && guard < 100000) begin
      step();
      guard++;
    end
    check(guard < 100000, "input drained");
  endtask

  // Run until the FIFO is empty
  task automatic drain_fifo();
    int guard;
    guard = 0;
    pop_credit = -1;
    pop_percent = 100;
    while ((model_fifo.size() != 0 || head_valid) && guard < 1000) begin
      step();
      guard++;
    end
    run(2);
    check(guard < 1000, "FIFO drained");
  endtask

  task automatic core_reset();
    rst_n = 1'b0;
    run(3);
    rst_n = 1'b1;
    run(1);
  endtask

  // Frames in, frames out
  task automatic test_frames();
    $display("tb_agg_src: conforming frames under random stalls");
    raw = 1'b1;
    raw_to_fifo = 1'b1;
    for (int round = 0; round < 8; round++) begin
      valid_percent = $urandom_range(30, 100);
      pop_percent   = $urandom_range(20, 100);
      start_level   = SRC_LEVEL_W'($urandom_range(START_LEVEL_MIN, START_LEVEL_MAX));
      add_traffic(40, 0, 45);
      drain_input();
    end
    drain_fifo();
    check(errors_seen == 0, "no protocol error in conforming frames");
    $display("tb_agg_src: %0d frames, %0d blocks out, %0d full stalls", frames_out, blocks_out,
             full_stalls);
  endtask

  // START_LEVEL
  task automatic test_start_level();
    $display("tb_agg_src: start level");
    core_reset();
    raw = 1'b1;
    raw_to_fifo = 1'b1;
    valid_percent = 100;
    pop_credit = 0;
    start_level = SRC_LEVEL_W'(4);
    pending.push_back(header_block());
    pending.push_back(data_block());
    pending.push_back(data_block());
    drain_input();
    run(2);
    check(!frame_ready, "three blocks below a start level of 4");
    pending.push_back(data_block());
    drain_input();
    run(1);
    check(frame_ready, "four blocks at a start level of 4");

    // Start the open frame, then finish it behind a short frame
    pop_credit = 1;
    run(2);
    check(!frame_ready, "open frame started by the merge");
    pending.push_back(data_block());
    pending.push_back(trailer_block());
    pending.push_back(header_block());
    pending.push_back(data_block());
    drain_input();
    run(2);
    check(!frame_ready, "second frame of two blocks below the start level");
    pending.push_back(trailer_block());
    drain_input();
    run(1);
    check(frame_ready, "second frame complete");

    // Lower the level under an open frame
    pending.push_back(service_block());
    pending.push_back(header_block());
    pending.push_back(data_block());
    drain_input();
    pop_credit = 8;
    run(10);
    check(frame_ready, "service frame ready behind the two popped frames");
    pop_credit = 1;
    run(2);
    check(!frame_ready, "open frame of two blocks below the level");
    start_level = SRC_LEVEL_W'(2);
    run(2);
    check(frame_ready, "open frame of two blocks at a lowered level");

    // Fill the FIFO with one open frame at a level of 32
    pending.push_back(trailer_block());
    drain_input();
    drain_fifo();
    pop_credit  = 0;
    start_level = SRC_LEVEL_W'(SRC_DEPTH);
    pending.push_back(header_block());
    for (int n = 0; n < SRC_DEPTH + 4; n++) pending.push_back(data_block());
    pending.push_back(trailer_block());
    run(SRC_DEPTH - 1);
    check(!frame_ready && ready, "31 blocks below a level of 32");
    run(1);
    check(frame_ready && !ready, "full FIFO of one open frame at a level of 32");
    pop_credit = -1;
    drain_input();
    drain_fifo();
    start_level = SRC_LEVEL_W'(START_LEVEL_RESET);
  endtask

  // Protocol errors and aborts
  task automatic test_errors();
    int errors_before;
    block_t bad;
    $display("tb_agg_src: protocol errors");
    core_reset();
    raw = 1'b1;
    raw_to_fifo = 1'b1;
    valid_percent = 100;
    pop_credit = 0;
    errors_before = errors_seen;
    pending.push_back(header_block());
    pending.push_back(data_block());
    pending.push_back(idle_block());
    pending.push_back(header_block());
    pending.push_back(data_block());
    pending.push_back(trailer_block());
    pending.push_back(service_block());
    pending.push_back(header_block());
    pending.push_back(service_block());
    pending.push_back(header_block());
    pending.push_back(control_block(BT_MARKER, '0));
    pending.push_back(header_block());
    bad = control_block(BT_TRAILER, '0);
    bad.sync = 2'b11;
    pending.push_back(bad);
    drain_input();
    run(2);
    check(errors_seen - errors_before == 6, $sformatf(
          "%0d protocol errors, expected 6", errors_seen - errors_before));
    check(model_fifo.size() == 10, $sformatf("%0d blocks held, expected 10", model_fifo.size()));
    drain_fifo();
    check(protocol_aborts == 4, $sformatf("%0d protocol aborts, expected 4", protocol_aborts));

    $display("tb_agg_src: random protocol errors under random stalls");
    for (int round = 0; round < 6; round++) begin
      valid_percent = $urandom_range(30, 100);
      pop_percent   = $urandom_range(20, 100);
      start_level   = SRC_LEVEL_W'($urandom_range(START_LEVEL_MIN, START_LEVEL_MAX));
      add_traffic(60, 25, 40);
      drain_input();
    end
    drain_fifo();
    $display("tb_agg_src: %0d protocol errors, %0d protocol aborts", errors_seen, protocol_aborts);
  endtask

  // Source reset
  task automatic test_source_reset();
    $display("tb_agg_src: source reset");
    core_reset();
    raw = 1'b1;
    raw_to_fifo = 1'b1;
    valid_percent = 100;
    start_level = SRC_LEVEL_W'(1);

    // Started frame
    pop_credit = 0;
    add_frame(4);
    drain_input();
    pop_credit = 2;
    run(3);
    src_rst_n  = 1'b0;
    pop_credit = 0;
    run(3);
    check(
        head_valid && head.is_abort && head.last && head.block.payload[11:10] == ABORT_SOURCE_RESET,
        "reset abort of a started frame");
    check(!ready && !frame_ready, "no ready and no frame ready in a source reset");
    pop_credit = 1;
    run(2);
    check(!head_valid && empty, "FIFO empty after the reset abort");
    src_rst_n = 1'b1;
    run(2);

    // Unstarted frame
    pop_credit = 0;
    add_frame(2);
    pending.push_back(service_block());
    drain_input();
    src_rst_n = 1'b0;
    run(2);
    check(!head_valid && empty, "unstarted frame removed without a trace");
    src_rst_n = 1'b1;
    run(1);

    // Last block popped in the first reset cycle
    add_frame(1);
    drain_input();
    pop_credit = 2;
    run(3);
    pop_credit = 1;
    src_rst_n  = 1'b0;
    run(3);
    check(!head_valid, "no abort after the last block was popped");
    src_rst_n = 1'b1;
    run(1);

    // First block popped in the first reset cycle
    pop_credit = 0;
    add_frame(3);
    drain_input();
    pop_credit = 1;
    src_rst_n  = 1'b0;
    run(2);
    check(head_valid && head.is_abort, "pop in the first reset cycle counts as popped");
    pop_credit = 1;
    run(2);
    src_rst_n = 1'b1;
    run(1);

    // Started frame whose trailer waits in the FIFO
    pop_credit = 0;
    add_frame(2);
    pending.push_back(service_block());
    drain_input();
    pop_credit = 1;
    run(2);
    src_rst_n = 1'b0;
    run(1);
    src_rst_n = 1'b1;
    run(2);
    check(head_valid && head.is_abort && model_fifo.size() == 1,
          "one-cycle reset leaves only the reset abort");

    // Rest of a cut frame is a protocol error
    pending.push_back(data_block());
    pending.push_back(trailer_block());
    drain_input();
    drain_fifo();
    check(reset_aborts == 3, $sformatf("%0d reset aborts, expected 3", reset_aborts));
    start_level = SRC_LEVEL_W'(START_LEVEL_RESET);
  endtask

  // Independent path and backpressure
  task automatic test_routes();
    int taken_before;
    $display("tb_agg_src: independent path and routes");
    core_reset();
    valid_percent = 100;
    raw = 1'b1;
    raw_to_fifo = 1'b0;
    ind_ready_percent = 30;
    add_traffic(20, 30, 6);
    drain_input();
    raw = 1'b0;
    scr_route = SCR_LANE;
    add_traffic(20, 30, 6);
    drain_input();
    ind_ready_percent = 100;
    run(3);
    check(pending.size() == 0 && !ind_valid, "every independent block taken");

    // Scrambled blocks keep going to the lane in a source reset
    taken_before = reset_lane_blocks;
    ind_ready_percent = 30;
    src_rst_n = 1'b0;
    add_traffic(10, 30, 6);
    drain_input();
    src_rst_n = 1'b1;
    ind_ready_percent = 100;
    run(2);
    check(reset_lane_blocks - taken_before >= 10, $sformatf(
          "%0d scrambled blocks passed to the lane in a source reset, expected at least 10",
          reset_lane_blocks - taken_before));

    scr_route = SCR_HOLD;
    pending.push_back(data_block());
    run(5);
    check(valid && !ready, "scrambled block held");
    scr_route = SCR_DROP;
    taken_before = dropped;
    drain_input();
    check(dropped == taken_before + 1, "scrambled block dropped");
    check(model_fifo.size() == 0 && !ind_valid, "dropped block went nowhere");

    // Fill the FIFO, then free it
    raw = 1'b1;
    raw_to_fifo = 1'b1;
    pop_credit = 0;
    for (int n = 0; n < 20; n++) pending.push_back(service_block());
    add_frame(20);
    run(60);
    check(model_fifo.size() == SRC_DEPTH && !ready, "FIFO full holds the instance");
    pop_credit = 1;
    run(1);
    check(ready && model_fifo.size() == SRC_DEPTH - 1, "place freed in the cycle after a pop");
    pop_credit  = -1;
    pop_percent = 50;
    drain_input();
    drain_fifo();
  endtask

  // Everything at random
  task automatic test_random();
    $display("tb_agg_src: random routes, resets and stalls");
    core_reset();
    for (int round = 0; round < 200; round++) begin
      if (!valid) begin
        raw = ($urandom_range(0, 3) != 0);
        raw_to_fifo = ($urandom_range(0, 3) != 0);
        scr_route = scr_route_e'($urandom_range(0, 2));
      end
      valid_percent = $urandom_range(20, 100);
      pop_percent = $urandom_range(10, 100);
      ind_ready_percent = $urandom_range(10, 100);
      start_level = SRC_LEVEL_W'($urandom_range(START_LEVEL_MIN, START_LEVEL_MAX));
      if (pending.size() < 20) add_traffic(4, 10, 40);
      unique case ($urandom_range(
          0, 19
      ))
        0: begin
          src_rst_n = 1'b0;
          run($urandom_range(1, 4));
          src_rst_n = 1'b1;
        end
        1: core_reset();
        default: run($urandom_range(1, 30));
      endcase
      if (raw == 1'b0 && scr_route == SCR_HOLD) scr_route = SCR_DROP;
    end
    // Let the offered block go, as an instance holds it until taken
    pending.delete();
    ind_ready_percent = 100;
    drain_input();
    raw = 1'b1;
    raw_to_fifo = 1'b1;
    drain_fifo();
  endtask

  initial begin
    $display("tb_agg_src: core reset");
    rst_n = 1'b0;
    run(4);
    rst_n = 1'b1;
    run(2);
    check(!head_valid && empty && !frame_ready && !ind_valid, "outputs clear after the core reset");

    test_frames();
    test_start_level();
    test_errors();
    test_source_reset();
    test_routes();
    test_random();

    $display("tb_agg_src: %0d cycles, %0d frames out, %0d independent blocks, %0d dropped", cycle,
             frames_out, ind_blocks, dropped);
    $display("tb_agg_src: %0d protocol errors, %0d protocol aborts, %0d reset aborts", errors_seen,
             protocol_aborts, reset_aborts);
    $display("tb_agg_src: %0d frames started before their end, %0d full stalls",
             cut_through_frames, full_stalls);
    $display("tb_agg_src: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
