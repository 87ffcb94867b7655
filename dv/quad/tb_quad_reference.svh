// Standalone instances

  // Each standalone tgr_top sees the inputs of its chip instance one cycle
  // later. Its lane is taken in the cycle after tgr_agg took a scrambled
  // block from the chip instance, so both take the same blocks at the same
  // points of their own histories. The chip lane is compared separately with
  // the blocks that tgr_agg took, in order and at the offer cycle due.

  bit ref_compare = 0;
  bit ref_raw_mode[INSTANCES];
  bit ref_raw_ready[INSTANCES];
  longint unsigned ref_compared[INSTANCES];
  longint unsigned ref_apb_compared = 0;
  longint unsigned ref_ready_compared = 0;

  logic [INSTANCES-1:0] ref_rst_n = '0;
  logic ref_presetn = 0;
  logic [NUM_PORTS-1:0] ref_cg_valid[INSTANCES];
  logic [NUM_PORTS-1:0] ref_cg_ready[INSTANCES];
  rec_t ref_cg_record[INSTANCES][NUM_PORTS];
  logic ref_fc_strobe = 0;
  logic [2:0] ref_fc_cmd = '0;
  logic [TAG_W-1:0] ref_fc_tag = '0;
  logic [INSTANCES-1:0] ref_psel = '0;
  logic ref_penable = 0;
  logic ref_pwrite = 0;
  logic [11:0] ref_paddr = '0;
  logic [31:0] ref_pwdata = '0;
  logic [3:0] ref_pstrb = '0;
  logic [2:0] ref_pprot = '0;
  logic [INSTANCES-1:0] ref_pready;
  logic [31:0] ref_prdata[INSTANCES];
  logic [INSTANCES-1:0] ref_pslverr;
  logic [INSTANCES-1:0] ref_lane_valid;
  logic [BLOCK_BITS-1:0] ref_lane_block[INSTANCES];
  logic [INSTANCES-1:0] ref_lane_ready;
  logic [INSTANCES-1:0] ref_lane_raw_req;
  logic [INSTANCES-1:0] ref_lane_raw;

  // Chip outputs of the previous cycle
  logic [NUM_PORTS-1:0] seen_cg_ready[INSTANCES];
  logic seen_access = 0;
  logic [QUAD_ADDR_BITS-1:0] seen_paddr = '0;
  logic seen_pwrite = 0;
  logic [31:0] seen_prdata = '0;
  logic seen_pslverr = 0;
  logic [LANES-1:0] lane_held = '0;
  logic [INSTANCES-1:0] chip_handed = '0;
  logic [BLOCK_BITS-1:0] chip_handed_block[INSTANCES];

  // Scrambled blocks that tgr_agg took from each chip instance and not yet sent
  localparam int LANE_LATENCY = 2;
  bit pass_on[LANES];
  logic [SCRAMBLER_BITS-1:0] pass_history[LANES];
  block_bits_t pass_q[LANES][$];
  longint unsigned pass_cycle_q[LANES][$];
  longint unsigned pass_offer[LANES];
  bit pass_have_take[LANES];
  longint unsigned pass_last_take[LANES];
  longint unsigned pass_compared[LANES];
  longint unsigned pass_late = 0;

  initial begin
    for (int k = 0; k < INSTANCES; k++) begin
      ref_raw_mode[k] = 0;
      ref_raw_ready[k] = 1;
      ref_compared[k] = 0;
      chip_handed_block[k] = '0;
      pass_on[k] = 0;
      pass_history[k] = '1;
      pass_offer[k] = 0;
      pass_have_take[k] = 0;
      pass_last_take[k] = 0;
      pass_compared[k] = 0;
      ref_cg_valid[k] = '0;
      seen_cg_ready[k] = '0;
      foreach (ref_cg_record[k][p]) ref_cg_record[k][p] = '0;
    end
  end

  // Delay the chip inputs by one cycle
  always @(posedge clk) begin
    ref_rst_n <= rst_n;
    ref_presetn <= presetn;
    ref_fc_strobe <= fc_strobe;
    ref_fc_cmd <= fc_cmd;
    ref_fc_tag <= fc_tag;
    ref_penable <= penable;
    ref_pwrite <= pwrite;
    ref_paddr <= paddr[11:0];
    ref_pwdata <= pwdata;
    ref_pstrb <= pstrb;
    ref_pprot <= pprot;
    for (int k = 0; k < INSTANCES; k++) begin
      ref_cg_valid[k] <= cg_valid[k];
      ref_cg_record[k] <= cg_record[k];
      ref_psel[k] <= psel && paddr[14:12] == 3'(k);
      seen_cg_ready[k] <= cg_ready[k];
    end
    seen_access <= psel && penable && pready;
    seen_paddr <= paddr;
    seen_pwrite <= pwrite;
    seen_prdata <= prdata;
    seen_pslverr <= pslverr;
    lane_held <= lane_valid & ~lane_ready;
    for (int k = 0; k < INSTANCES; k++) begin
      chip_handed[k] <= agg_rst_n && rst_n[k] && probe_valid[k] && probe_ready[k] && !probe_raw[k];
      chip_handed_block[k] <= probe_block[k];
    end
  end

  // Take a standalone block when tgr_agg took a scrambled one from its chip twin
  always_comb begin
    for (int k = 0; k < INSTANCES; k++) begin
      ref_lane_raw_req[k] = ref_raw_mode[k];
      if (ref_raw_mode[k]) ref_lane_ready[k] = ref_raw_ready[k];
      else ref_lane_ready[k] = chip_handed[k];
    end
  end

  for (genvar k = 0; k < INSTANCES; k++) begin : g_reference
    tgr_top u_ref (
        .i_clk       (clk),
        .i_rst_n     (ref_rst_n[k]),
        .i_presetn   (ref_presetn),
        .i_cg_valid  (ref_cg_valid[k]),
        .o_cg_ready  (ref_cg_ready[k]),
        .i_cg_record (ref_cg_record[k]),
        .i_fc_strobe (ref_fc_strobe),
        .i_fc_cmd    (ref_fc_cmd),
        .i_fc_tag    (ref_fc_tag),
        .i_psel      (ref_psel[k]),
        .i_penable   (ref_penable),
        .i_pwrite    (ref_pwrite),
        .i_paddr     (ref_paddr),
        .i_pwdata    (ref_pwdata),
        .i_pstrb     (ref_pstrb),
        .i_pprot     (ref_pprot),
        .o_pready    (ref_pready[k]),
        .o_prdata    (ref_prdata[k]),
        .o_pslverr   (ref_pslverr[k]),
        .o_lane_valid(ref_lane_valid[k]),
        .o_lane_block(ref_lane_block[k]),
        .i_lane_ready(ref_lane_ready[k]),
        .i_lane_raw  (ref_lane_raw_req[k]),
        .o_lane_raw  (ref_lane_raw[k])
    );

    tb_quad_monitor #(
        .INDEX(INSTANCES + k)
    ) u_ref_monitor (
        .i_clk      (clk),
        .i_rst_n    (ref_rst_n[k]),
        .i_presetn  (ref_presetn),
        .i_cg_valid (ref_cg_valid[k]),
        .o_cg_ready (ref_cg_ready[k]),
        .i_cg_record(ref_cg_record[k]),
        .i_fc_strobe(ref_fc_strobe),
        .i_fc_cmd   (ref_fc_cmd),
        .i_fc_tag   (ref_fc_tag),
        .i_psel     (ref_psel[k]),
        .i_penable  (ref_penable),
        .i_pwrite   (ref_pwrite),
        .i_paddr    ({3'(INSTANCES + k), ref_paddr}),
        .i_pwdata   (ref_pwdata),
        .i_pstrb    (ref_pstrb),
        .o_pready   (ref_pready[k]),
        .o_prdata   (ref_prdata[k]),
        .o_pslverr  (ref_pslverr[k])
    );

    tb_quad_raw_rx #(
        .BOARD(INSTANCES + k)
    ) u_ref_rx (
        .i_clk       (clk),
        .i_rst_n     (ref_rst_n[k]),
        .i_lane_valid(ref_lane_valid[k]),
        .i_lane_block(ref_lane_block[k]),
        .i_lane_ready(ref_lane_ready[k]),
        .i_lane_raw  (ref_lane_raw[k])
    );
  end

  // Chip lanes between a last marker and the next group carry the scrambled
  // blocks of their instances unchanged
  always @(posedge clk) begin
    logic [SCRAMBLER_BITS-1:0] history;
    logic [63:0] payload;
    longint unsigned due;
    for (int k = 0; k < INSTANCES; k++) begin
      if (!agg_rst_n) begin
        pass_on[k] = 0;
        pass_history[k] = '1;
        pass_have_take[k] = 0;
        pass_q[k].delete();
        pass_cycle_q[k].delete();
        continue;
      end
      if (ref_compare && rst_n[k] && probe_valid[k] && probe_ready[k] && !probe_raw[k]) begin
        pass_q[k].push_back(probe_block[k]);
        pass_cycle_q[k].push_back(cycle);
      end
      if (lane_valid[k] && !lane_held[k]) pass_offer[k] = cycle;
      if (!(lane_valid[k] && lane_ready[k])) continue;
      history = pass_history[k];
      payload = descramble(history, lane_block[k][65:2]);
      pass_history[k] = history;
      if (block_kind({payload, lane_block[k][1:0]}) == KIND_MARKER) begin
        pass_on[k] = payload[tgr_agg_pkg::MARKER_LAST_BIT];
      end else if (pass_on[k] && ref_compare) begin
        if (pass_q[k].size() == 0) begin
          check(0, $sformatf("lane %0d carries %017h, no block of instance %0d is due", k,
                             lane_block[k], k));
        end else begin
          check(lane_block[k] == pass_q[k][0], $sformatf(
                "lane %0d carries %017h, instance %0d handed over %017h", k, lane_block[k], k,
                pass_q[k][0]));
          due = pass_cycle_q[k][0] + LANE_LATENCY;
          if (pass_have_take[k] && pass_last_take[k] + tgr_agg_pkg::BLOCK_CYCLES > due) begin
            due = pass_last_take[k] + tgr_agg_pkg::BLOCK_CYCLES;
          end
          if (pass_offer[k] != due) begin
            pass_late++;
            if (pass_late <= 5) begin
              info($sformatf("lane %0d: block taken from instance %0d in cycle %0d offered in cycle %0d, due in cycle %0d",
                             k, k, pass_cycle_q[k][0], pass_offer[k], due));
            end
          end
          void'(pass_q[k].pop_front());
          void'(pass_cycle_q[k].pop_front());
          pass_compared[k]++;
        end
      end
      pass_have_take[k] = 1;
      pass_last_take[k] = cycle;
    end
  end

  // Every chip instance has a probe on its lane port
  initial begin
    @(negedge clk);
    for (int k = 0; k < INSTANCES; k++) begin
      check(probe_paths[k].len() != 0, $sformatf("no lane probe inside chip instance %0d", k));
    end
  end

  // Compare the standalone instances with the chip
  always @(posedge clk) begin
    if (ref_compare) begin
      for (int k = 0; k < INSTANCES; k++) begin
        if (verbose && k == 0 && (lane_valid[0] || ref_lane_valid[0])) begin
          info($sformatf("lane 0 valid %0d ready %0d held %0d block %017h, standalone valid %0d ready %0d block %017h",
                         lane_valid[0], lane_ready[0], lane_held[0], lane_block[0],
                         ref_lane_valid[0], ref_lane_ready[0], ref_lane_block[0]));
        end
        if (verbose && k == 0 && (lane_valid[0] || ref_lane_valid[0])) begin
          info($sformatf("lane 0 valid %0d ready %0d held %0d block %017h, standalone valid %0d ready %0d block %017h",
                         lane_valid[0], lane_ready[0], lane_held[0], lane_block[0],
                         ref_lane_valid[0], ref_lane_ready[0], ref_lane_block[0]));
        end
        if (ref_lane_ready[k] && !ref_raw_mode[k]) begin
          ref_compared[k]++;
          check(ref_lane_valid[k] && ref_lane_block[k] == chip_handed_block[k], $sformatf(
                "instance %0d handed %017h to tgr_agg, the standalone instance offers %017h (valid %0d)",
                k,
                chip_handed_block[k],
                ref_lane_block[k],
                ref_lane_valid[k]
                ));
        end
        check(ref_cg_ready[k] == seen_cg_ready[k], $sformatf(
              "instance %0d: o_cg_ready %b, the standalone instance %b", k, seen_cg_ready[k],
              ref_cg_ready[k]));
        ref_ready_compared++;
      end

      // Responses of the selected instance
      if (seen_access && seen_paddr[14:12] < 3'(INSTANCES)) begin
        int k;
        logic [31:0] mask;
        k = int'(seen_paddr[14:12]);
        mask = (!seen_pwrite && seen_paddr[11:0] == REG_STATUS) ? 32'hFFFF_FFF7 : 32'hFFFF_FFFF;
        ref_apb_compared++;
        check(ref_pready[k] && ref_pslverr[k] == seen_pslverr &&
                  (ref_prdata[k] & mask) == (seen_prdata & mask), $sformatf(
              "instance %0d: APB access to 0x%03h answered 0x%08h error %0d, the standalone instance 0x%08h error %0d",
              k,
              seen_paddr[11:0],
              seen_prdata,
              seen_pslverr,
              ref_prdata[k],
              ref_pslverr[k]
              ));
      end
    end
  end
