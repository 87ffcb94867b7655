// Random stimulus for the trigger-path harness

module tb_formal_trig;
  import tgr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int REPORT_EVERY = 5000;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;
  int unsigned stall_percent;
  int unsigned stall_left;
  int unsigned headers;
  int unsigned served_trailers;
  int unsigned skipped_headers;
  int unsigned lost_triggers;
  int unsigned calibrations;
  int unsigned flagged_headers;
  logic fill;
  int unsigned stall_chance;

  // Trailer times
  int unsigned row_wait_cycles;
  int unsigned queue_full_cycles;
  int unsigned longest_trailer;
  int unsigned longest_waited;
  int unsigned longest_clear;

  // Harness stimulus
  logic fc_strobe;
  logic [2:0] fc_cmd;
  logic [TAG_W-1:0] fc_tag;
  logic [1:0] latency;
  logic [1:0] window;
  logic [8:0] cal_delay;
  logic [TAG_W-1:0] cal_tag;
  logic send;
  logic gate;
  logic [TIME_W-1:0] gate_start;
  logic [TIME_W-1:0] gate_length;
  logic [NUM_GROUPS-1:0] spl_ready;
  logic [NUM_GROUPS-1:0] wk_grant;
  logic [NUM_GROUPS-1:0] lnk_single;
  logic [NUM_GROUPS-1:0] lnk_double;
  logic [NUM_GROUPS-1:0] rd_grant;
  logic item_ready;

  tgr_formal_trigpath u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_fc_strobe  (fc_strobe),
      .i_fc_cmd     (fc_cmd),
      .i_fc_tag     (fc_tag),
      .i_latency    (latency),
      .i_window     (window),
      .i_cal_delay  (cal_delay),
      .i_cal_tag    (cal_tag),
      .i_send       (send),
      .i_gate       (gate),
      .i_gate_start (gate_start),
      .i_gate_length(gate_length),
      .i_spl_ready  (spl_ready),
      .i_wk_grant   (wk_grant),
      .i_lnk_single (lnk_single),
      .i_lnk_double (lnk_double),
      .i_rd_grant   (rd_grant),
      .i_item_ready (item_ready),
      .i_watch      ('0)
  );

  // Return true with a chance of percent in 100
  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Draw one fast command
  // BCRs are rare so that the instance stays synchronized and configuration
  // changes reach the close schedule now and then.
  function automatic logic [2:0] draw_cmd();
    int unsigned pick;
    pick = $urandom % 100;
    if (fill) begin
      if (pick < 75) return FC_TRIG;
      if (pick < 77) return FC_BCR;
      if (pick < 90) return FC_CAL;
      return FC_NOP;
    end
    if (pick < 45) return FC_TRIG;
    if (pick < 49) return FC_BCR;
    if (pick < 51) return FC_ECR;
    if (pick < 55) return FC_CAL;
    if (pick < 57) return 3'(5 + ($urandom % 3));
    return FC_NOP;
  endfunction

  // Draw WINDOW from 1 to 4
  function automatic logic [1:0] draw_window();
    if (fill && chance(80)) begin
      return 2'd3;
    end
    return 2'($urandom);
  endfunction

  // Draw the fine-time settings
  task automatic draw_fine();
    send        = 1'($urandom);
    gate        = 1'($urandom);
    gate_start  = TIME_W'($urandom);
    gate_length = TIME_W'($urandom);
  endtask

  // Draw one cycle of stimulus
  // Even seeds also stop the encoder for 800 cycles now and then, long
  // enough for the skip queue to fill and triggers to be lost. In the fill
  // case a strobe is offered in every cycle, and the encoder stops for short
  // spells, so that walks are dispatched in bursts and their messages fill
  // the walk message queue.
  task automatic draw();
    fc_strobe  = fill || chance(60);
    fc_cmd     = draw_cmd();
    fc_tag     = TAG_W'($urandom);
    cal_tag    = TAG_W'($urandom);
    spl_ready  = NUM_GROUPS'($urandom);
    wk_grant   = NUM_GROUPS'($urandom);
    lnk_single = '0;
    lnk_double = '0;
    rd_grant   = NUM_GROUPS'($urandom);
    if ((stall_left == 0) && (fill || (seed % 2 == 0)) && chance(1) && chance(stall_chance)) begin
      stall_left = fill ? 1 + ($urandom % 200) : 800;
    end
    item_ready = (stall_left == 0) && !chance(stall_percent);
    if (stall_left != 0) begin
      stall_left--;
    end
    if (chance(fill ? 10 : 1)) begin
      latency   = 2'($urandom);
      window    = draw_window();
      cal_delay = 9'(1 + ($urandom % (fill ? 3 : 12)));
    end
    if (chance(fill ? 10 : 2)) begin
      draw_fine();
    end
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      headers         <= 0;
      served_trailers <= 0;
      skipped_headers <= 0;
      lost_triggers   <= 0;
      calibrations    <= 0;
      flagged_headers <= 0;
    end else begin
      flagged_headers <= flagged_headers + 32'(u_harness.header_take &&
                                               (u_harness.item.header.send ||
                                                u_harness.item.header.gate));
      headers <= headers + 32'(u_harness.header_take);
      served_trailers <= served_trailers + 32'(u_harness.trailer_take && u_harness.open_r);
      skipped_headers <= skipped_headers +
          32'(u_harness.header_take && u_harness.item.header.skipped);
      lost_triggers <= lost_triggers + 32'(u_harness.trig_lost);
      calibrations <= calibrations + 32'(u_harness.cal_fire);
    end
  end

  // Measure header to trailer times
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_wait_cycles   <= 0;
      queue_full_cycles <= 0;
      longest_trailer   <= 0;
      longest_waited    <= 0;
      longest_clear     <= 0;
    end else begin
      row_wait_cycles   <= row_wait_cycles + 32'(u_harness.row_waits != '0);
      queue_full_cycles <= queue_full_cycles + 32'(u_harness.u_walk.msg_full);
      if (u_harness.trailer_take && u_harness.open_r && u_harness.steady_r) begin
        if (int'(u_harness.timer_r) > longest_trailer) begin
          longest_trailer <= int'(u_harness.timer_r);
        end
        if (u_harness.queue_waited && (int'(u_harness.timer_r) > longest_waited)) begin
          longest_waited <= int'(u_harness.timer_r);
        end
        if (!u_harness.queue_waited && (int'(u_harness.timer_r) > longest_clear)) begin
          longest_clear <= int'(u_harness.timer_r);
        end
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
    fill = $test$plusargs("fill");
    void'($urandom(seed));
    stall_percent = fill ? 0 : 5 + (seed % 4) * 20;
    stall_chance = fill ? 100 : 10;
    stall_left = 0;
    latency = 2'($urandom);
    window = draw_window();
    cal_delay = 9'(1 + ($urandom % 12));
    draw_fine();
    rst_n = 1'b0;
    draw();
    $display("tb_formal_trig: seed %0d, encoder stalls %0d %%, %0d cycles", seed, stall_percent,
             cycles);
    if (fill) begin
      $display("tb_formal_trig: walks dispatched in bursts to fill the message queue");
    end

    // Hold reset
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Drive random offers
    for (cycle = 1; cycle <= cycles; cycle++) begin
      @(posedge clk);
      #1;
      draw();
      if (cycle % REPORT_EVERY == 0) begin
        $display(
            "tb_formal_trig: cycle %0d, %0d headers, %0d skipped, %0d served trailers, %0d lost",
            cycle, headers, skipped_headers, served_trailers, lost_triggers);
      end
    end

    // Report trailer times
    $display("tb_formal_trig: longest trailer %0d cycles, %0d with room in the message queue",
             longest_trailer, longest_clear);
    $display("tb_formal_trig: longest trailer after a row waited for the queue %0d cycles",
             longest_waited);
    $display("tb_formal_trig: message queue full %0d cycles, rows waiting %0d cycles",
             queue_full_cycles, row_wait_cycles);

    // Check that every kind of event was seen
    if ((served_trailers == 0) || (skipped_headers == 0) || (calibrations == 0) ||
        (flagged_headers == 0)) begin
      $display(
          "tb_formal_trig: FAIL, %0d served trailers, %0d skipped headers, %0d calibrations, %0d headers with SEND or GATE",
          served_trailers, skipped_headers, calibrations, flagged_headers);
      $fatal(1);
    end

    // Check that the fill case reached a full queue
    if (fill && (longest_waited == 0)) begin
      $display("tb_formal_trig: FAIL, no timed trailer waited for the message queue");
      $fatal(1);
    end
    $display("tb_formal_trig: PASS, seed %0d", seed);
    $finish;
  end

endmodule
