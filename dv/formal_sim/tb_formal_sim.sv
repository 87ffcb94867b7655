// Random stimulus for the list-path harness

module tb_formal_sim;
  import tgr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int REPORT_EVERY = 5000;
  localparam int STATES = 6;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;
  int unsigned watch_appends;
  int unsigned splices;
  int unsigned rows_freed;
  int unsigned late_follows;
  int unsigned leaked;
  int unsigned leak_now;
  int unsigned state_hits[STATES];
  logic [NUM_GROUPS-1:0] errors_left;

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
  logic [NUM_GROUPS-1:0] lnk_error;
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
      .i_lnk_error  (lnk_error),
      .i_watch_group(watch_group),
      .i_watch_entry(watch_entry)
  );

  // Return true with a chance of percent in 100
  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Name a list-path state for the report
  function automatic string state_name(input int index);
    case (index)
      0: return "two prefetch reads in flight";
      1: return "follows of the response register after a walk read";
      2: return "reads granted with an uncorrectable response";
      3: return "reads squashed behind an uncorrectable response";
      4: return "prefetch requests granted";
      default: return "prefetch requests after a pop on a list just long enough";
    endcase
  endfunction

  // Draw one cycle of stimulus
  // In the second half of the run every group gets one uncorrectable link
  // response, when two reads are in flight and a third is requested. The walk
  // is held off in that cycle, so the third read is granted and squashed too.
  // Each error leaks the rest of the free list, so they are kept rare.
  task automatic draw(input logic inject);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      rec_valid[g] = chance(45);
      rec_close[g] = chance(60);
      rec_seq[g]   = SEQ_W'($urandom);
      wk_valid[g]  = chance(30);
      wk_entry[g]  = ENTRY_W'($urandom);
      rd_valid[g]  = chance(30);
      rd_entry[g]  = ENTRY_W'($urandom);
      lnk_error[g] = 1'b0;
      if (inject && errors_left[g] && u_harness.two_reads[g] && u_harness.pf_valid[g]) begin
        lnk_error[g]   = 1'b1;
        wk_valid[g]    = 1'b0;
        errors_left[g] = 1'b0;
      end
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

  // Sum entries leaked in this cycle
  always_comb begin
    leak_now = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      leak_now = leak_now + 32'(u_harness.alloc_leak[g]);
    end
  end

  // Count reuse and traffic
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_appends <= 0;
      splices       <= 0;
      rows_freed    <= 0;
      late_follows  <= 0;
      leaked        <= 0;
      for (int i = 0; i < STATES; i++) begin
        state_hits[i] <= 0;
      end
    end else begin
      watch_appends <= watch_appends + 32'(u_harness.watch_append);
      splices       <= splices + 32'($countones(u_harness.spl_take));
      rows_freed    <= rows_freed + 32'(u_harness.row_free_valid);
      late_follows  <= late_follows + 32'($countones(u_harness.late_follow));
      leaked        <= leaked + leak_now;
      state_hits[0] <= state_hits[0] + 32'($countones(u_harness.two_reads));
      state_hits[1] <= state_hits[1] + 32'($countones(u_harness.register_follow));
      state_hits[2] <= state_hits[2] + 32'($countones(u_harness.squash_grant));
      state_hits[3] <= state_hits[3] + 32'($countones(u_harness.squash_behind));
      state_hits[4] <= state_hits[4] + 32'($countones(u_harness.pf_taken));
      state_hits[5] <= state_hits[5] + 32'($countones(u_harness.pf_after_pop));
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
    errors_left = '1;
    draw(1'b0);
    $display("tb_formal_sim: seed %0d, watching entry %0d of group %0d, %0d cycles", seed,
             watch_entry, watch_group, cycles);

    // Hold reset
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Drive random offers
    for (cycle = 1; cycle <= cycles; cycle++) begin
      @(posedge clk);
      #1;
      draw(cycle > cycles / 2);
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

    // Check that every list-path state was seen
    $display("tb_formal_sim: %0d entries leaked by free-list cuts", leaked);
    for (int i = 0; i < STATES; i++) begin
      $display("tb_formal_sim: %0d %s", state_hits[i], state_name(i));
      if (state_hits[i] == 0) begin
        $display("tb_formal_sim: FAIL, no %s", state_name(i));
        $fatal(1);
      end
    end
    $display("tb_formal_sim: PASS, seed %0d", seed);
    $finish;
  end

endmodule
