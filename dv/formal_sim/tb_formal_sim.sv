// Random stimulus for the list-path harness

module tb_formal_sim;
  import tgr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int REPORT_EVERY = 5000;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;
  int unsigned watch_appends;
  int unsigned splices;
  int unsigned rows_freed;
  int unsigned late_follows;

  // Harness stimulus
  logic [NUM_GROUPS-1:0] rec_valid;
  logic [NUM_GROUPS-1:0] rec_close;
  logic [NUM_GROUPS-1:0][SEQ_W-1:0] rec_seq;
  logic close_valid;
  logic [REFS_W-1:0] close_refs;
  logic [HELD_W-1:0] close_row;
  logic wmsg_valid;
  logic [HELD_W-1:0] wmsg_row;
  logic [GROUP_W-1:0] wmsg_group;
  logic hr_valid;
  logic [HELD_W-1:0] hr_row;
  logic [NUM_GROUPS-1:0] wk_valid;
  logic [NUM_GROUPS-1:0][ENTRY_W-1:0] wk_entry;
  logic [NUM_GROUPS-1:0] rd_valid;
  logic [NUM_GROUPS-1:0][ENTRY_W-1:0] rd_entry;
  logic [GROUP_W-1:0] watch_group;
  logic [ENTRY_W-1:0] watch_entry;

  tgr_formal_listpath u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_rec_valid  (rec_valid),
      .i_rec_close  (rec_close),
      .i_rec_seq    (rec_seq),
      .i_close_valid(close_valid),
      .i_close_refs (close_refs),
      .i_close_row  (close_row),
      .i_wmsg_valid (wmsg_valid),
      .i_wmsg_row   (wmsg_row),
      .i_wmsg_group (wmsg_group),
      .i_hr_valid   (hr_valid),
      .i_hr_row     (hr_row),
      .i_wk_valid   (wk_valid),
      .i_wk_entry   (wk_entry),
      .i_rd_valid   (rd_valid),
      .i_rd_entry   (rd_entry),
      .i_watch_group(watch_group),
      .i_watch_entry(watch_entry)
  );

  // Return true with a chance of percent in 100
  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Draw one cycle of stimulus
  task automatic draw();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      rec_valid[g] = chance(45);
      rec_close[g] = chance(60);
      rec_seq[g]   = SEQ_W'($urandom);
      wk_valid[g]  = chance(30);
      wk_entry[g]  = ENTRY_W'($urandom);
      rd_valid[g]  = chance(30);
      rd_entry[g]  = ENTRY_W'($urandom);
    end
    close_valid = chance(15);
    close_refs  = chance(50) ? REFS_W'(1 + ($urandom % WIN_MAX)) : '0;
    close_row   = HELD_W'($urandom);
    wmsg_valid  = chance(60);
    wmsg_row    = HELD_W'($urandom);
    wmsg_group  = GROUP_W'($urandom);
    hr_valid    = chance(30);
    hr_row      = HELD_W'($urandom);
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count reuse and traffic
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_appends <= 0;
      splices       <= 0;
      rows_freed    <= 0;
      late_follows  <= 0;
    end else begin
      watch_appends <= watch_appends + 32'(u_harness.watch_append);
      splices       <= splices + 32'($countones(u_harness.spl_take));
      rows_freed    <= rows_freed + 32'(u_harness.row_free_valid);
      late_follows  <= late_follows + 32'($countones(u_harness.late_follow));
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
    watch_group = GROUP_W'($urandom);
    watch_entry = ENTRY_W'($urandom);
    rst_n       = 1'b0;
    draw();
    $display("tb_formal_sim: seed %0d, watching entry %0d of group %0d, %0d cycles", seed,
             watch_entry, watch_group, cycles);

    // Hold reset
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Drive random offers
    for (cycle = 1; cycle <= cycles; cycle++) begin
      @(posedge clk);
      #1;
      draw();
      if (cycle % REPORT_EVERY == 0) begin
        $display("tb_formal_sim: cycle %0d, %0d watched appends, %0d splices, %0d rows freed",
                 cycle, watch_appends, splices, rows_freed);
      end
    end

    // Check that the watched entry came back
    if (watch_appends < 2) begin
      $display("tb_formal_sim: FAIL, the watched entry was handed out %0d times", watch_appends);
      $fatal(1);
    end

    // Check that a prefetch read followed the response register
    $display("tb_formal_sim: %0d prefetch reads followed the response register", late_follows);
    if (late_follows == 0) begin
      $display("tb_formal_sim: FAIL, no prefetch read followed the response register");
      $fatal(1);
    end
    $display("tb_formal_sim: PASS, seed %0d", seed);
    $finish;
  end

endmodule
