// Expire unit testbench

module tb_expire;
  import tgr_pkg::*;

  localparam int DRAIN_CYCLES = 24;

  logic clk;
  logic rst_n;
  int cycle;
  int passed;
  int failed;
  int errors;
  int seed;

  // DUT ports
  logic close_take;
  logic [SEQ_W-1:0] close_seq;
  logic [REFS_W-1:0] close_refs;
  logic [HELD_W-1:0] close_row;
  logic close_ready;
  logic [NUM_GROUPS-1:0] dec_valid;
  decide_t [NUM_GROUPS-1:0] dec;
  logic [NUM_GROUPS-1:0] spl_valid;
  list_t [NUM_GROUPS-1:0] spl_list;
  logic [NUM_GROUPS-1:0] spl_ready;
  logic done_valid;
  logic [SEQ_W-1:0] done_seq;
  logic row_free_valid;
  logic [HELD_W-1:0] row_free;
  logic hr_valid;
  logic [HELD_W-1:0] hr_row;
  logic hr_grant;
  held_t [NUM_GROUPS-1:0] hr_data;
  logic wmsg_valid;
  walk_msg_t wmsg;
  logic wmsg_ready;
  logic [COUNT_W+1:0] leak;

  // Observed and expected results
  list_t got_splice[NUM_GROUPS][$];
  list_t want_splice[NUM_GROUPS][$];
  int got_done[$];
  int want_done[$];
  int got_free[$];
  int want_free[$];
  int leak_sum;
  int done_cycles[$];
  int ready_percent;

  tgr_expire dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_close_take    (close_take),
      .i_close_seq     (close_seq),
      .i_close_refs    (close_refs),
      .i_close_row     (close_row),
      .o_close_ready   (close_ready),
      .i_dec_valid     (dec_valid),
      .i_dec           (dec),
      .o_spl_valid     (spl_valid),
      .o_spl_list      (spl_list),
      .i_spl_ready     (spl_ready),
      .o_done_valid    (done_valid),
      .o_done_seq      (done_seq),
      .o_row_free_valid(row_free_valid),
      .o_row_free      (row_free),
      .i_hr_valid      (hr_valid),
      .i_hr_row        (hr_row),
      .o_hr_grant      (hr_grant),
      .o_hr_data       (hr_data),
      .i_wmsg_valid    (wmsg_valid),
      .i_wmsg          (wmsg),
      .o_wmsg_ready    (wmsg_ready),
      .o_leak          (leak)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Collect outputs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (spl_valid[g] && spl_ready[g]) begin
          got_splice[g].push_back(spl_list[g]);
        end
      end
      if (done_valid) begin
        got_done.push_back(int'(done_seq));
        done_cycles.push_back(cycle);
      end
      if (row_free_valid) begin
        got_free.push_back(int'(row_free));
      end
      leak_sum += int'(leak);
    end
  end

  // Drive splice ready
  always @(negedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      spl_ready[g] <= ($urandom_range(99) < ready_percent);
    end
  end

  // Record one test result
  task automatic finish_test(input string name);
    if (errors == 0) begin
      passed++;
      $display("tb_expire: %s passed", name);
    end else begin
      failed++;
      $display("FAIL tb_expire: %s failed with %0d errors", name, errors);
    end
    errors = 0;
  endtask

  // Report a mismatch
  task automatic report(input string message);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %s at cycle %0d", message, cycle);
    end
  endtask

  // Build a list
  function automatic list_t make_list(input int head, input int tail, input int count);
    list_t list;
    list.head  = ENTRY_W'(head);
    list.tail  = ENTRY_W'(tail);
    list.count = COUNT_W'(count);
    return list;
  endfunction

  // Format a list
  function automatic string show(input list_t list);
    return $sformatf("{%0d, %0d, %0d}", list.head, list.tail, list.count);
  endfunction

  // Offer a close until taken
  task automatic send_close(input int seq, input int refs, input int row);
    @(negedge clk);
    close_seq  = SEQ_W'(seq);
    close_refs = REFS_W'(refs);
    close_row  = HELD_W'(row);
    while (!close_ready) begin
      @(negedge clk);
    end
    close_take = 1'b1;
    @(negedge clk);
    close_take = 1'b0;
  endtask

  // Deliver the decide results of one crossing
  task automatic send_decides(input int seq, input list_t lists[NUM_GROUPS]);
    @(negedge clk);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      dec_valid[g] = 1'b1;
      dec[g].seq   = SEQ_W'(seq);
      dec[g].list  = lists[g];
    end
    @(negedge clk);
    dec_valid = '0;
  endtask

  // Send one walk message
  task automatic send_message(input bit is_trunc, input int row, input int group, input int tail,
                              input int count, input int leaked);
    @(negedge clk);
    wmsg_valid    = 1'b1;
    wmsg.is_trunc = is_trunc;
    wmsg.row      = HELD_W'(row);
    wmsg.group    = GROUP_W'(group);
    wmsg.tail     = ENTRY_W'(tail);
    wmsg.count    = COUNT_W'(count);
    wmsg.leaked   = COUNT_W'(leaked);
    #1;
    while (!wmsg_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    wmsg_valid = 1'b0;
  endtask

  // Read one held row
  task automatic read_row(input int row, output held_t data[NUM_GROUPS]);
    @(negedge clk);
    hr_valid = 1'b1;
    hr_row   = HELD_W'(row);
    #1;
    while (!hr_grant) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    hr_valid = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      data[g] = hr_data[g];
    end
  endtask

  // Compare a held row
  task automatic check_row(input int row, input bit truncated[NUM_GROUPS],
                           input list_t lists[NUM_GROUPS]);
    held_t data[NUM_GROUPS];
    read_row(row, data);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if ((data[g].truncated !== truncated[g]) || (data[g].list !== lists[g])) begin
        report($sformatf(
               "row %0d group %0d held %0b %s, expected %0b %s",
               row,
               g,
               data[g].truncated,
               show(
                   data[g].list
               ),
               truncated[g],
               show(
                   lists[g]
               )
               ));
      end
    end
  endtask

  // Expect splices of the non-empty lists
  task automatic want_lists(input list_t lists[NUM_GROUPS]);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (lists[g].count != 0) begin
        want_splice[g].push_back(lists[g]);
      end
    end
  endtask

  // Wait and compare everything seen so far
  task automatic settle_and_compare(input string step);
    repeat (DRAIN_CYCLES) @(negedge clk);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (got_splice[g].size() != want_splice[g].size()) begin
        report($sformatf(
               "%s: group %0d got %0d splices, expected %0d",
               step,
               g,
               got_splice[g].size(),
               want_splice[g].size()
               ));
      end else begin
        foreach (want_splice[g][i]) begin
          if (got_splice[g][i] !== want_splice[g][i]) begin
            report($sformatf(
                   "%s: group %0d splice %0d is %s, expected %s",
                   step,
                   g,
                   i,
                   show(
                       got_splice[g][i]
                   ),
                   show(
                       want_splice[g][i]
                   )
                   ));
          end
        end
      end
      got_splice[g].delete();
      want_splice[g].delete();
    end
    if (got_done != want_done) begin
      report($sformatf("%s: done %p, expected %p", step, got_done, want_done));
    end
    if (got_free != want_free) begin
      report($sformatf("%s: row free %p, expected %p", step, got_free, want_free));
    end
    got_done.delete();
    want_done.delete();
    got_free.delete();
    want_free.delete();
    done_cycles.delete();
  endtask

  // Main sequence
  initial begin
    list_t lists[NUM_GROUPS];
    list_t prefix[NUM_GROUPS];
    bit flags[NUM_GROUPS];
    bit clean[NUM_GROUPS];
    int leak_start;
    int first_seq;
    int burst;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_expire: seed %0d", seed);

    passed = 0;
    failed = 0;
    errors = 0;
    cycle = 0;
    leak_sum = 0;
    ready_percent = 100;
    close_take = 1'b0;
    close_seq = '0;
    close_refs = '0;
    close_row = '0;
    dec_valid = '0;
    dec = '0;
    hr_valid = 1'b0;
    hr_row = '0;
    wmsg_valid = 1'b0;
    wmsg = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      clean[g] = 1'b0;
    end

    // Reset
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Untriggered close
    $display("tb_expire: untriggered close");
    lists[0] = make_list(10, 20, 3);
    lists[1] = make_list(11, 12, 0);
    lists[2] = make_list(30, 30, 1);
    lists[3] = make_list(0, 0, 0);
    send_close(5, 0, 9);
    send_decides(5, lists);
    want_lists(lists);
    want_done.push_back(5);
    settle_and_compare("untriggered close");
    finish_test("untriggered close");

    // Triggered close, two walks
    $display("tb_expire: triggered close with two references");
    lists[0] = make_list(40, 41, 2);
    lists[1] = make_list(50, 52, 7);
    lists[2] = make_list(0, 0, 0);
    lists[3] = make_list(60, 60, 1);
    send_close(6, 2, 3);
    send_decides(6, lists);
    want_done.push_back(6);
    settle_and_compare("triggered close");
    check_row(3, clean, lists);
    send_message(1'b0, 3, 0, 0, 0, 0);
    settle_and_compare("first row done");
    send_message(1'b0, 3, 0, 0, 0, 0);
    want_lists(lists);
    want_free.push_back(3);
    settle_and_compare("second row done");
    finish_test("triggered close with two references");

    // Truncation sent twice, then row done
    $display("tb_expire: truncation counted once");
    leak_start = leak_sum;
    lists[0]   = make_list(70, 71, 4);
    lists[1]   = make_list(80, 85, 9);
    lists[2]   = make_list(90, 90, 1);
    lists[3]   = make_list(0, 0, 0);
    send_close(7, 2, 4);
    send_decides(7, lists);
    want_done.push_back(7);
    settle_and_compare("close before truncation");
    send_message(1'b1, 4, 1, 82, 3, 6);
    send_message(1'b1, 4, 1, 83, 4, 5);
    prefix = lists;
    prefix[1] = make_list(80, 82, 3);
    flags = clean;
    flags[1] = 1'b1;
    check_row(4, flags, prefix);
    send_message(1'b0, 4, 0, 0, 0, 0);
    send_message(1'b0, 4, 0, 0, 0, 0);
    want_lists(prefix);
    want_free.push_back(4);
    settle_and_compare("release of truncated row");
    if (leak_sum - leak_start != 6) begin
      report($sformatf("leak counted %0d, expected 6", leak_sum - leak_start));
    end
    finish_test("truncation counted once");

    // Reused row starts clean
    $display("tb_expire: reused row");
    leak_start = leak_sum;
    lists[0]   = make_list(0, 0, 0);
    lists[1]   = make_list(100, 101, 2);
    lists[2]   = make_list(0, 0, 0);
    lists[3]   = make_list(110, 118, 5);
    send_close(8, 1, 4);
    send_decides(8, lists);
    want_done.push_back(8);
    settle_and_compare("close on reused row");
    check_row(4, clean, lists);
    send_message(1'b1, 4, 1, 100, 1, 1);
    prefix = lists;
    prefix[1] = make_list(100, 100, 1);
    send_message(1'b0, 4, 0, 0, 0, 0);
    want_lists(prefix);
    want_free.push_back(4);
    settle_and_compare("release of reused row");
    if (leak_sum - leak_start != 1) begin
      report($sformatf("leak counted %0d, expected 1", leak_sum - leak_start));
    end
    finish_test("reused row");

    // Catch-up at one close a cycle
    $display("tb_expire: catch-up burst");
    first_seq = 20;
    burst = CLOSE_DEPTH;
    for (int i = 0; i < burst; i++) begin
      send_close(first_seq + i, 0, 0);
    end
    if (close_ready) begin
      report("close ready with a full close queue");
    end
    @(negedge clk);
    for (int i = 0; i < burst; i++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        dec_valid[g] = 1'b1;
        dec[g].seq = SEQ_W'(first_seq + i);
        dec[g].list = make_list(200 + 8 * i + g, 300 + 8 * i + g, ((i + g) % 3 == 0) ? 0 : i + 1);
        lists[g] = dec[g].list;
      end
      want_lists(lists);
      want_done.push_back(first_seq + i);
      @(negedge clk);
    end
    dec_valid = '0;
    repeat (4) @(negedge clk);
    for (int i = 1; i < done_cycles.size(); i++) begin
      if (done_cycles[i] != done_cycles[i-1] + 1) begin
        report(
            $sformatf(
            "closes %0d and %0d done %0d cycles apart", i - 1, i, done_cycles[i] - done_cycles[i-1]
            ));
      end
    end
    settle_and_compare("catch-up burst");
    finish_test("catch-up burst");

    // Splice back-pressure with releases and closes mixed
    $display("tb_expire: splice back-pressure");
    ready_percent = 40;
    first_seq = 40;
    for (int i = 0; i < 6; i++) begin
      send_close(first_seq + i, (i % 2 == 0) ? 1 : 0, 10 + i);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        lists[g] = make_list(400 + 8 * i + g, 500 + 8 * i + g, g + 1);
      end
      send_decides(first_seq + i, lists);
      want_done.push_back(first_seq + i);
      if (i % 2 == 1) begin
        want_lists(lists);
      end
    end
    repeat (4) @(negedge clk);
    for (int i = 0; i < 6; i += 2) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        lists[g] = make_list(400 + 8 * i + g, 500 + 8 * i + g, g + 1);
      end
      send_message(1'b0, 10 + i, 0, 0, 0, 0);
      want_lists(lists);
      want_free.push_back(10 + i);
    end
    repeat (40) @(negedge clk);
    ready_percent = 100;
    settle_and_compare("splice back-pressure");
    finish_test("splice back-pressure");

    // Closes stall on a full splice queue
    $display("tb_expire: full splice queue");
    ready_percent = 0;
    repeat (2) @(negedge clk);
    first_seq = 60;
    for (int i = 0; i < 6; i++) begin
      send_close(first_seq + i, 0, 0);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        lists[g] = make_list(600 + 8 * i + g, 700 + 8 * i + g, 1);
      end
      send_decides(first_seq + i, lists);
      want_lists(lists);
      want_done.push_back(first_seq + i);
    end
    repeat (8) @(negedge clk);
    if (got_done.size() != 4) begin
      report($sformatf("%0d closes done with the splice queues stalled, expected 4", got_done.size()
             ));
    end
    ready_percent = 100;
    settle_and_compare("full splice queue");
    finish_test("full splice queue");

    $display("tb_expire: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
