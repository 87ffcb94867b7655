// Receiver of the four lanes

  logic [LANES-1:0][BLOCK_BITS-1:0] lane_block_packed;
  logic [LANES-1:0] lane_valid_seen;
  logic first_edge_done = 0;

  // Hide the lane flops from the receiver at the first edge, before any reset has reached them
  always @(posedge clk) first_edge_done <= 1;

  always_comb begin
    for (int l = 0; l < LANES; l++) lane_block_packed[l] = lane_block[l];
    lane_valid_seen = first_edge_done ? lane_valid : '0;
  end

  tb_bond_rx #(
      .NAME("receiver")
  ) u_rx (
      .i_clk       (clk),
      .i_rst_n     (agg_rst_n),
      .i_src_rst_n (rst_n),
      .i_src_valid (probe_valid),
      .i_src_ready (probe_ready),
      .i_src_block (probe_block),
      .i_src_raw   (probe_raw),
      .i_lane_valid(lane_valid_seen),
      .i_lane_block(lane_block_packed),
      .o_lane_ready(lane_ready)
  );

  // Frames that the receiver closed with an abort, by source and reason
  longint unsigned aborted_frames[INSTANCES][4];
  longint unsigned marker_rounds_base = 0;

  // Blocks of the last event of each source cut by a core reset of the source
  int cut_blocks[INSTANCES];

  initial begin
    foreach (aborted_frames[k, r]) aborted_frames[k][r] = 0;
    foreach (cut_blocks[k]) cut_blocks[k] = 0;
  end

  // Hand every frame the receiver recovered to the scoreboards
  always @(negedge clk) begin
    tb_agg_pkg::tb_agg_frame item;
    block_bits_t blocks[$];
    for (int k = 0; k < INSTANCES; k++) begin
      while (u_rx.frames[k].size() > 0) begin
        item = u_rx.frames[k].pop_front();
        if (item.aborted || item.cut) begin
          if (item.aborted) aborted_frames[k][item.reason]++;
          if (verbose) info($sformatf("receiver discards %s", item.text()));

          // An event cut by a core reset of its instance, on its lane or in the merged stream
          if (item.cut || item.reason == int'(tgr_agg_pkg::ABORT_SOURCE_RESET)) begin
            blocks = item.blocks;
            cut_blocks[k] = blocks.size();
            cut_event(k, blocks);
          end
        end else begin
          blocks = item.blocks;
          deliver_frame(k, blocks);
        end
      end
    end
  end

  // Events in flight may vanish in a core reset of tgr_agg
  logic agg_rst_n_before = 1;

  longint unsigned agg_resets = 0;

  always @(posedge clk) begin
    if (!agg_rst_n && agg_rst_n_before) begin
      agg_resets++;
      for (int k = 0; k < INSTANCES; k++) mark_lossy(k);
    end
    agg_rst_n_before = agg_rst_n;
  end

  // Marker rounds and aborts since the register-file reset
  longint unsigned aborts_base = 0;

  always @(posedge clk) begin
    if (!presetn) begin
      marker_rounds_base = u_rx.marker_rounds;
      aborts_base = u_rx.aborts;
    end
  end

  function automatic longint unsigned rx_marker_rounds();
    return u_rx.marker_rounds - marker_rounds_base;
  endfunction

  function automatic longint unsigned rx_aborts();
    return u_rx.aborts - aborts_base;
  endfunction

  function automatic longint unsigned bonded_frames(int k);
    return u_rx.bonded_frames[k];
  endfunction

  // Serializer controls
  function automatic void lanes_stall(int percent);
    u_rx.stall_percent = percent;
  endfunction

  function automatic void lane_hold(int l, bit value);
    u_rx.force_stall[l] = value;
  endfunction

  function automatic bit lanes_free();
    return u_rx.force_stall == '0;
  endfunction

  function automatic void rx_report();
    u_rx.report();
    check(u_rx.errors == 0, $sformatf("receiver found %0d errors", u_rx.errors));
    info($sformatf(
         "receiver: %0d aborted frames of reason 1, %0d of reason 2",
         aborted_frames[0][1] + aborted_frames[1][1] + aborted_frames[2][1] + aborted_frames[3][1],
         aborted_frames[0][2] + aborted_frames[1][2] + aborted_frames[2][2] + aborted_frames[3][2]
         ));
  endfunction
