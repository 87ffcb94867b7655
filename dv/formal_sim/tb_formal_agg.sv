// Random stimulus for the merge and bond harness

module tb_formal_agg;
  import tgr_agg_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int REPORT_EVERY = 5000;
  localparam int COUNT_W = 16;
  localparam int RECORD_W = 8;
  localparam int DEPTH = 4;

  // Offered load in tenths of what the lanes carry
  localparam int LOAD_TENTHS[4] = '{3, 7, 12, 30};

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;
  int unsigned lanes;
  int unsigned offer_percent;
  int unsigned trailer_percent;
  int unsigned ready_percent;
  int unsigned stall_left[NUM_LANES];

  // Results
  int unsigned blocks_in;
  int unsigned blocks_out;
  int unsigned out_now;
  int unsigned frames_out;
  int unsigned long_frames;
  int unsigned full_cycles;
  int unsigned marker_rounds;
  int unsigned pairs;

  // Harness stimulus
  logic [NUM_SOURCES-1:0] offer;
  logic [NUM_SOURCES-1:0][1:0] kind;
  logic [NUM_SOURCES-1:0][PAYLOAD_W-1:0] payload;
  logic [1:0] lanes_code;
  logic [4:0] start_level;
  logic [AM_PERIOD_W-1:0] am_period;
  logic [NUM_LANES-1:0] lane_ready;
  logic [SOURCE_W-1:0] watch_source;
  logic mark;

  tgr_formal_aggpath #(
      .PART    (0),
      .DEPTH   (DEPTH),
      .COUNT_W (COUNT_W),
      .RECORD_W(RECORD_W)
  ) u_harness (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_offer       (offer),
      .i_kind        (kind),
      .i_payload     (payload),
      .i_merge_ready (1'b0),
      .i_frame_source('0),
      .i_lanes       (lanes_code),
      .i_start_level (start_level),
      .i_am_period   (am_period),
      .i_watch_source(watch_source),
      .i_mark        (mark),
      .i_lane_ready  (lane_ready)
  );

  // Return true with a chance of percent in 100
  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Draw one cycle of stimulus
  // A lane sometimes stops for up to 60 cycles, so that the FIFOs fill and
  // the lanes of a round are taken far apart.
  task automatic draw();
    for (int source = 0; source < NUM_SOURCES; source++) begin
      offer[source] = chance(offer_percent);
      if (chance(10)) begin
        kind[source] = 2'd0;
      end else if (chance(trailer_percent)) begin
        kind[source] = 2'd3;
      end else begin
        kind[source] = 2'(1 + ($urandom % 2));
      end
      payload[source] = {$urandom, $urandom};
    end
    mark = chance(5);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if ((stall_left[lane] == 0) && chance(1)) begin
        stall_left[lane] = 1 + ($urandom % 60);
      end
      lane_ready[lane] = (stall_left[lane] == 0) && chance(ready_percent);
      if (stall_left[lane] != 0) begin
        stall_left[lane]--;
      end
    end
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count blocks, frames and full FIFOs
  assign out_now = 32'($countones(u_harness.round_frame_block));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks_in     <= 0;
      blocks_out    <= 0;
      frames_out    <= 0;
      long_frames   <= 0;
      full_cycles   <= 0;
      marker_rounds <= 0;
      pairs         <= 0;
    end else begin
      pairs <= pairs + 32'(u_harness.pair_done);
      blocks_in <= blocks_in + 32'($countones(u_harness.record_push));
      full_cycles <= full_cycles + 32'(u_harness.src_ready != '1);
      marker_rounds <= marker_rounds + 32'(u_harness.marker_round);
      if (u_harness.round_complete) begin
        blocks_out  <= blocks_out + out_now;
        frames_out  <= frames_out + 32'(u_harness.span_closed != '0);
        long_frames <= long_frames + 32'(u_harness.span_closed >= 3'd3);
      end
    end
  end

  // Run
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    void'($urandom(seed));
    lanes = (seed % 3 == 0) ? 4 : ((seed % 3 == 1) ? 1 : 2);
    lanes_code = (lanes == 4) ? 2'd2 : ((lanes == 2) ? 2'd1 : 2'd0);
    offer_percent = 1 + lanes * LOAD_TENTHS[seed%4] * 10 / 24;
    trailer_percent = 10 + (seed % 2) * 20;
    ready_percent = 50 + (seed % 3) * 25;
    start_level = 5'((seed * 7) % 6);
    am_period = AM_PERIOD_W'(AM_PERIOD_MIN + (seed * 13) % 40);
    watch_source = SOURCE_W'(seed);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      stall_left[lane] = 0;
    end
    rst_n = 1'b0;
    draw();
    $display("tb_formal_agg: seed %0d, %0d lanes, offers %0d %%, lane ready %0d %%, %0d cycles",
             seed, lanes, offer_percent, ready_percent, cycles);
    $display("tb_formal_agg: START_LEVEL %0d, AM_PERIOD %0d", start_level + 1, am_period);

    // Hold reset
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Drive random offers
    for (cycle = 1; cycle <= cycles; cycle++) begin
      @(posedge clk);
      #1;
      draw();
      if (cycle % REPORT_EVERY == 0) begin
        $display("tb_formal_agg: cycle %0d, %0d blocks in, %0d out, %0d frames", cycle, blocks_in,
                 blocks_out, frames_out);
      end
    end

    // Report what the seed reached
    $display("tb_formal_agg: %0d frames over three rounds or more, %0d marker rounds", long_frames,
             marker_rounds);
    $display("tb_formal_agg: %0d marked pairs of source %0d through the lanes", pairs,
             watch_source);
    $display("tb_formal_agg: a source FIFO full in %0d cycles", full_cycles);

    // Check that the seed reached the states of the proof
    if ((frames_out == 0) || (long_frames == 0) || (full_cycles == 0) || (marker_rounds < 2) ||
        (pairs == 0)) begin
      $display("tb_formal_agg: FAIL, %0d frames, %0d long, %0d full cycles", frames_out,
               long_frames, full_cycles);
      $display("tb_formal_agg: FAIL, %0d marker rounds, %0d marked pairs", marker_rounds, pairs);
      $fatal(1);
    end
    $display("tb_formal_agg: PASS, seed %0d", seed);
    $finish;
  end

endmodule
