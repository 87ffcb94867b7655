// Primitive testbench

module tb_prim;

  localparam int FIFO_W = 16;
  localparam int FIFO_DEPTH = 5;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int SKID_W = 16;
  localparam int ARB_N = 8;
  localparam int ARB_G = 4;
  localparam int LIMIT_W = $clog2(ARB_G + 1);
  localparam int DATA_W = 12;
  localparam int HAMMING_W = 5;
  localparam int CODE_W = 18;
  localparam int TMR_W = 16;
  localparam logic [TMR_W-1:0] TMR_RESET = 16'hA5C3;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Record one test result
  task automatic finish_test(input string name);
    if (errors == 0) begin
      passed++;
      $display("tb_prim: %s passed", name);
    end else begin
      failed++;
      $display("FAIL tb_prim: %s failed with %0d errors", name, errors);
    end
  endtask

  // Report a mismatch
  task automatic report(input string message);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %s at %0t", message, $time);
    end
  endtask

  // FIFO
  logic fifo_push;
  logic [FIFO_W-1:0] fifo_push_data;
  logic fifo_full;
  logic fifo_pop_valid;
  logic [FIFO_W-1:0] fifo_pop_data;
  logic fifo_pop;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  tgr_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_push     (fifo_push),
      .i_push_data(fifo_push_data),
      .o_full     (fifo_full),
      .o_pop_valid(fifo_pop_valid),
      .o_pop_data (fifo_pop_data),
      .i_pop      (fifo_pop),
      .o_count    (fifo_count)
  );

  // Skid buffer
  logic skid_in_valid;
  logic skid_in_ready;
  logic [SKID_W-1:0] skid_in_data;
  logic skid_out_valid;
  logic skid_out_ready;
  logic [SKID_W-1:0] skid_out_data;
  logic skid_in_ready_at_edge;

  tgr_skid #(
      .WIDTH(SKID_W)
  ) u_skid (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(skid_in_valid),
      .o_ready(skid_in_ready),
      .i_data (skid_in_data),
      .o_valid(skid_out_valid),
      .i_ready(skid_out_ready),
      .o_data (skid_out_data)
  );

  // Arbiter
  logic [  ARB_N-1:0] arb_req;
  logic [LIMIT_W-1:0] arb_limit;
  logic [  ARB_N-1:0] arb_gnt;
  logic [LIMIT_W-1:0] arb_count;
  logic [  ARB_N-1:0] arb_pick  [ARB_G];

  tgr_rr_multi #(
      .N(ARB_N),
      .G(ARB_G)
  ) u_arb (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (arb_req),
      .i_limit(arb_limit),
      .o_gnt  (arb_gnt),
      .o_count(arb_count),
      .o_pick (arb_pick)
  );

  // SECDED pair
  logic [DATA_W-1:0] enc_data;
  logic [CODE_W-1:0] enc_code;
  logic [CODE_W-1:0] dec_code;
  logic [DATA_W-1:0] dec_data;
  logic dec_single;
  logic dec_double;

  tgr_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(enc_data),
      .o_code(enc_code)
  );

  tgr_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code  (dec_code),
      .o_data  (dec_data),
      .o_single(dec_single),
      .o_double(dec_double)
  );

  // Voted register
  logic tmr_load;
  logic [TMR_W-1:0] tmr_load_value;
  logic [TMR_W-1:0] tmr_value;
  logic tmr_mismatch;
  logic [TMR_W-1:0] tmr_upset;

  tgr_tmr_reg #(
      .WIDTH      (TMR_W),
      .RESET_VALUE(TMR_RESET)
  ) u_tmr (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_load      (tmr_load),
      .i_load_value(tmr_load_value),
      .o_value     (tmr_value),
      .o_mismatch  (tmr_mismatch)
  );

  // RAM checkers
  // The sizes tile the macros when TGR_ASAP7 is defined: 512x70 takes two by
  // two fakeram tiles, 1024x18 packs three words a fakeregfile row, 256x38
  // takes two tiles and 128x70 two columns.
  localparam int RAM_CHECKS = 6;
  logic ram_start;
  logic [RAM_CHECKS-1:0] ram_done;
  int ram_errors[RAM_CHECKS];

  tb_ram_1rw_check #(
      .DEPTH(512),
      .WIDTH(70)
  ) u_ram_1rw_big (
      .i_clk   (clk),
      .i_start (ram_start),
      .o_done  (ram_done[0]),
      .o_errors(ram_errors[0])
  );

  tb_ram_1rw_check #(
      .DEPTH(24),
      .WIDTH(8)
  ) u_ram_1rw_small (
      .i_clk   (clk),
      .i_start (ram_start),
      .o_done  (ram_done[1]),
      .o_errors(ram_errors[1])
  );

  tb_ram_1r1w_check #(
      .DEPTH(1024),
      .WIDTH(18)
  ) u_ram_1r1w_packed (
      .i_clk   (clk),
      .i_start (ram_start),
      .o_done  (ram_done[2]),
      .o_errors(ram_errors[2])
  );

  tb_ram_1r1w_check #(
      .DEPTH(256),
      .WIDTH(38)
  ) u_ram_1r1w_deep (
      .i_clk   (clk),
      .i_start (ram_start),
      .o_done  (ram_done[3]),
      .o_errors(ram_errors[3])
  );

  tb_ram_1r1w_check #(
      .DEPTH(128),
      .WIDTH(70)
  ) u_ram_1r1w_wide (
      .i_clk   (clk),
      .i_start (ram_start),
      .o_done  (ram_done[4]),
      .o_errors(ram_errors[4])
  );

  tb_ram_1r1w_check #(
      .DEPTH(16),
      .WIDTH(12)
  ) u_ram_1r1w_small (
      .i_clk   (clk),
      .i_start (ram_start),
      .o_done  (ram_done[5]),
      .o_errors(ram_errors[5])
  );

  // Apply reset for a few cycles
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Test the FIFO against a queue
  task automatic test_fifo();
    logic [FIFO_W-1:0] model[$];
    int pushes;
    int pops;
    int push_percent;
    errors = 0;
    pushes = 0;
    pops   = 0;
    $display("tb_prim: fifo test");
    for (int cycle = 0; cycle < 6000; cycle++) begin
      @(negedge clk);

      // Reset in mid-traffic once
      if (cycle == 3000) begin
        rst_n = 1'b0;
        fifo_push = 1'b0;
        fifo_pop = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        model.delete();
      end

      // Check outputs
      if (fifo_count !== FIFO_COUNT_W'(model.size())) begin
        report($sformatf("fifo count %0d, expected %0d", fifo_count, model.size()));
      end
      if (fifo_full !== (model.size() == FIFO_DEPTH)) begin
        report("fifo full flag");
      end
      if (fifo_pop_valid !== (model.size() != 0)) begin
        report("fifo pop valid");
      end else if (model.size() != 0 && fifo_pop_data !== model[0]) begin
        report($sformatf("fifo head %h, expected %h", fifo_pop_data, model[0]));
      end

      // Drive the next push and pop
      push_percent = ((cycle / 500) % 2 == 0) ? 70 : 30;
      fifo_push = (model.size() < FIFO_DEPTH) && ($urandom_range(99) < push_percent);
      fifo_pop = (model.size() != 0) && ($urandom_range(99) < 100 - push_percent);
      fifo_push_data = FIFO_W'($urandom());
      if (fifo_pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (fifo_push) begin
        model.push_back(fifo_push_data);
        pushes++;
      end
    end
    @(negedge clk);
    fifo_push = 1'b0;
    fifo_pop  = 1'b0;
    $display("tb_prim: fifo moved %0d pushes, %0d pops", pushes, pops);
    finish_test("fifo");
  endtask

  // Test the skid buffer for order, loss, hold and throughput
  task automatic test_skid();
    logic [SKID_W-1:0] sent[$];
    logic [SKID_W-1:0] next_word;
    logic [SKID_W-1:0] held_word;
    bit held;
    int occupancy;
    int received;
    int streak;
    int longest_streak;
    int valid_percent;
    int ready_percent;
    errors = 0;
    next_word = '0;
    occupancy = 0;
    received = 0;
    held = 1'b0;
    streak = 0;
    longest_streak = 0;
    skid_in_valid = 1'b0;
    $display("tb_prim: skid test");
    for (int cycle = 0; cycle < 8000; cycle++) begin
      // Pick traffic for this phase
      if (cycle < 1000) begin
        valid_percent = 100;
        ready_percent = 100;
      end else begin
        valid_percent = 20 + 20 * ((cycle / 700) % 4);
        ready_percent = 90 - 20 * ((cycle / 900) % 4);
      end

      @(negedge clk);

      // Check outputs
      if (skid_in_ready !== (occupancy < 2)) begin
        report($sformatf("skid ready %b at occupancy %0d", skid_in_ready, occupancy));
      end
      if (skid_out_valid !== (occupancy != 0)) begin
        report("skid output valid");
      end
      if (held && skid_out_data !== held_word) begin
        report("skid output changed while stalled");
      end

      // Drive source and sink
      if (!skid_in_valid || skid_in_ready_at_edge) begin
        skid_in_valid = ($urandom_range(99) < valid_percent);
        skid_in_data  = next_word;
      end
      skid_out_ready = ($urandom_range(99) < ready_percent);

      // Account for the coming edge
      #1;
      skid_in_ready_at_edge = skid_in_ready;
      if (skid_in_valid && skid_in_ready) begin
        sent.push_back(skid_in_data);
        next_word++;
        occupancy++;
      end
      held = 1'b0;
      if (skid_out_valid && skid_out_ready) begin
        if (sent.size() == 0) begin
          report("skid output without input");
        end else if (skid_out_data !== sent[0]) begin
          report($sformatf("skid data %h, expected %h", skid_out_data, sent[0]));
          void'(sent.pop_front());
        end else begin
          void'(sent.pop_front());
        end
        received++;
        occupancy--;
        streak++;
        if (streak > longest_streak) begin
          longest_streak = streak;
        end
      end else begin
        streak = 0;
        if (skid_out_valid) begin
          held = 1'b1;
          held_word = skid_out_data;
        end
      end
    end

    // Drain
    repeat (4) begin
      @(negedge clk);
      skid_in_valid  = 1'b0;
      skid_out_ready = 1'b1;
      #1;
      if (skid_out_valid) begin
        if (skid_out_data !== sent[0]) begin
          report("skid drain data");
        end
        void'(sent.pop_front());
        received++;
      end
    end
    if (sent.size() != 0) begin
      report($sformatf("skid lost %0d words", sent.size()));
    end
    if (longest_streak < 900) begin
      report($sformatf("skid full-rate streak only %0d cycles", longest_streak));
    end
    $display("tb_prim: skid delivered %0d words, longest full-rate streak %0d cycles", received,
             longest_streak);
    finish_test("skid");
  endtask

  // Compute reference grants from the testbench pointer
  function automatic logic [ARB_N-1:0] expected_grants(input logic [ARB_N-1:0] req, input int limit,
                                                       inout int pointer);
    logic [ARB_N-1:0] grants;
    int given;
    int last;
    grants = '0;
    given  = 0;
    last   = -1;
    for (int k = 0; k < ARB_N; k++) begin
      if (req[(pointer+k)%ARB_N] && given < limit) begin
        grants[(pointer+k)%ARB_N] = 1'b1;
        given++;
        last = (pointer + k) % ARB_N;
      end
    end
    if (last >= 0) begin
      pointer = (last + 1) % ARB_N;
    end
    return grants;
  endfunction

  // Name the k-th request from the pointer
  function automatic logic [ARB_N-1:0] expected_pick(input logic [ARB_N-1:0] req, input int pointer,
                                                     input int position);
    logic [ARB_N-1:0] pick;
    int seen;
    pick = '0;
    seen = 0;
    for (int k = 0; k < ARB_N; k++) begin
      if (req[(pointer+k)%ARB_N]) begin
        if (seen == position) begin
          pick[(pointer+k)%ARB_N] = 1'b1;
        end
        seen++;
      end
    end
    return pick;
  endfunction

  // Test the arbiter against a reference and for fairness
  task automatic test_arbiter();
    int pointer;
    int limit;
    int bound;
    int waited[ARB_N];
    int worst;
    int phase_start;
    logic [ARB_N-1:0] expected;
    logic [ARB_N-1:0] picked;
    logic [ARB_N-1:0] last_grants;
    errors  = 0;
    pointer = 0;
    worst   = 0;
    $display("tb_prim: arbiter test");
    apply_reset();
    arb_req = '0;
    last_grants = '0;
    for (int i = 0; i < ARB_N; i++) begin
      waited[i] = 0;
    end
    for (int cycle = 0; cycle < 12000; cycle++) begin
      @(negedge clk);

      // Hold a constant limit in each phase and keep requests up until granted
      limit = 1 + (cycle / 1000) % ARB_G;
      if (cycle >= 8000) begin
        limit = $urandom_range(ARB_G);
      end
      arb_limit = LIMIT_W'(limit);
      for (int i = 0; i < ARB_N; i++) begin
        if (arb_req[i] && last_grants[i]) begin
          arb_req[i] = $urandom_range(99) < 50;
          waited[i]  = 0;
        end else if (!arb_req[i] && $urandom_range(99) < 40) begin
          arb_req[i] = 1'b1;
          waited[i]  = 0;
        end
      end
      #1;

      // Compare with the reference
      for (int k = 0; k < ARB_G; k++) begin
        picked = expected_pick(arb_req, pointer, k);
        if (arb_pick[k] !== picked) begin
          report($sformatf("arbiter pick %0d is %b, expected %b", k, arb_pick[k], picked));
        end
      end
      expected = expected_grants(arb_req, limit, pointer);
      if (arb_gnt !== expected) begin
        report(
            $sformatf(
            "arbiter grants %b, expected %b (req %b limit %0d)", arb_gnt, expected, arb_req, limit
            ));
      end
      if (arb_count !== LIMIT_W'($countones(expected))) begin
        report("arbiter count");
      end

      // Track waiting time
      last_grants = arb_gnt;
      bound = (ARB_N + limit - 1) / (limit == 0 ? 1 : limit);
      phase_start = cycle - cycle % 1000;
      for (int i = 0; i < ARB_N; i++) begin
        if (arb_req[i]) begin
          waited[i]++;
          if (arb_gnt[i]) begin
            if (cycle < 8000 && cycle - waited[i] + 1 >= phase_start && waited[i] > bound) begin
              report($sformatf(
                     "arbiter requester %0d waited %0d cycles, bound %0d", i, waited[i], bound));
            end
            if (cycle < 8000 && waited[i] > worst) begin
              worst = waited[i];
            end
          end
        end
      end
    end
    @(negedge clk);
    arb_req = '0;
    $display("tb_prim: arbiter longest wait %0d cycles", worst);
    finish_test("arbiter");
  endtask

  // Encode with the testbench's own parity equations
  function automatic logic [CODE_W-1:0] reference_encode(input logic [DATA_W-1:0] data);
    logic [CODE_W-1:0] code;
    int positions[DATA_W];
    int next;
    next = 0;
    for (int pos = 3; pos < CODE_W; pos++) begin
      if (pos != 4 && pos != 8 && pos != 16) begin
        positions[next] = pos;
        next++;
      end
    end
    code = '0;
    for (int i = 0; i < DATA_W; i++) begin
      code[positions[i]] = data[i];
    end
    for (int j = 0; j < HAMMING_W; j++) begin
      for (int i = 0; i < DATA_W; i++) begin
        if ((positions[i] & (1 << j)) != 0) begin
          code[1<<j] ^= data[i];
        end
      end
    end
    code[0] = ^code;
    return code;
  endfunction

  // Test SECDED over every word, every single and sampled double errors
  task automatic test_secded();
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] code;
    int singles;
    int doubles;
    errors  = 0;
    singles = 0;
    doubles = 0;
    $display("tb_prim: secded test");
    for (int word = 0; word < (1 << DATA_W); word++) begin
      data = DATA_W'(word);
      code = reference_encode(data);
      enc_data = data;
      dec_code = code;
      #1;
      if (enc_code !== code) begin
        report($sformatf("secded code %h for data %h, expected %h", enc_code, data, code));
      end
      if (dec_data !== data || dec_single || dec_double) begin
        report($sformatf(
               "secded clean word %h decoded %h s%b d%b", data, dec_data, dec_single, dec_double));
      end

      // Flip every single bit
      for (int a = 0; a < CODE_W; a++) begin
        dec_code = code ^ (CODE_W'(1) << a);
        #1;
        singles++;
        if (dec_data !== data || dec_single !== 1'b1 || dec_double !== 1'b0) begin
          report($sformatf(
                 "secded single flip %0d of %h decoded %h s%b d%b",
                 a,
                 data,
                 dec_data,
                 dec_single,
                 dec_double
                 ));
        end
      end

      // Flip every pair on a sample of words
      if (word % 16 == 0 || word == (1 << DATA_W) - 1) begin
        for (int a = 0; a < CODE_W; a++) begin
          for (int b = a + 1; b < CODE_W; b++) begin
            dec_code = code ^ (CODE_W'(1) << a) ^ (CODE_W'(1) << b);
            #1;
            doubles++;
            if (dec_single !== 1'b0 || dec_double !== 1'b1) begin
              report($sformatf(
                     "secded double flip %0d,%0d of %h gave s%b d%b",
                     a,
                     b,
                     data,
                     dec_single,
                     dec_double
                     ));
            end
          end
        end
      end
    end
    $display("tb_prim: secded checked %0d words, %0d single and %0d double errors", 1 << DATA_W,
             singles, doubles);
    finish_test("secded");
  endtask

  // Test the RAM wrappers
  task automatic test_ram();
    errors = 0;
    $display("tb_prim: ram test");
    @(negedge clk);
    ram_start = 1'b1;
    wait (&ram_done);
    for (int i = 0; i < RAM_CHECKS; i++) begin
      errors += ram_errors[i];
    end
    finish_test("ram");
  endtask

  // Test the voted register with an upset copy
  task automatic test_tmr();
    logic [TMR_W-1:0] value;
    errors = 0;
    $display("tb_prim: tmr test");
    tmr_load = 1'b0;
    tmr_load_value = '0;
    apply_reset();
    @(negedge clk);
    if (tmr_value !== TMR_RESET || tmr_mismatch !== 1'b0) begin
      report($sformatf("tmr reset value %h mismatch %b", tmr_value, tmr_mismatch));
    end

    for (int trial = 0; trial < 20; trial++) begin
      // Load a value
      value = TMR_W'($urandom());
      tmr_load = 1'b1;
      tmr_load_value = value;
      @(negedge clk);
      tmr_load = 1'b0;
      if (tmr_value !== value || tmr_mismatch !== 1'b0) begin
        report($sformatf("tmr load %h read %h", value, tmr_value));
      end

      // Upset one copy between edges
      case (trial % 3)
        0: tmr_upset = ~value;
        1: tmr_upset = value ^ 16'h0101;
        default: tmr_upset = value ^ 16'h8000;
      endcase
      case (trial % 3)
        0: force u_tmr.u_copy0.value_r = tmr_upset;
        1: force u_tmr.u_copy1.value_r = tmr_upset;
        default: force u_tmr.u_copy2.value_r = tmr_upset;
      endcase
      #1;
      if (tmr_value !== value) begin
        report($sformatf("tmr vote %h with one copy upset, expected %h", tmr_value, value));
      end
      if (tmr_mismatch !== 1'b1) begin
        report("tmr mismatch not flagged");
      end
      case (trial % 3)
        0: release u_tmr.u_copy0.value_r;
        1: release u_tmr.u_copy1.value_r;
        default: release u_tmr.u_copy2.value_r;
      endcase
      #1;
      if (tmr_mismatch !== 1'b1) begin
        report("tmr upset cleared before the clock edge");
      end

      // Expect the copy scrubbed at the next edge
      @(negedge clk);
      if (u_tmr.u_copy0.value_r !== value || u_tmr.u_copy1.value_r !== value ||
          u_tmr.u_copy2.value_r !== value || tmr_mismatch !== 1'b0) begin
        report($sformatf(
               "tmr copy not scrubbed: %h %h %h",
               u_tmr.u_copy0.value_r,
               u_tmr.u_copy1.value_r,
               u_tmr.u_copy2.value_r
               ));
      end
      repeat ($urandom_range(3)) @(negedge clk);
    end
    finish_test("tmr");
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    ram_start = 1'b0;
    fifo_push = 1'b0;
    fifo_push_data = '0;
    fifo_pop = 1'b0;
    skid_in_valid = 1'b0;
    skid_in_data = '0;
    skid_in_ready_at_edge = 1'b0;
    skid_out_ready = 1'b0;
    arb_req = '0;
    arb_limit = '0;
    enc_data = '0;
    dec_code = '0;
    tmr_load = 1'b0;
    tmr_load_value = '0;
    apply_reset();

    test_fifo();
    test_skid();
    test_arbiter();
    test_secded();
    test_ram();
    test_tmr();

    $display("tb_prim: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run
  initial begin
    #50ms;
    $display("FAIL tb_prim: timeout");
    $finish;
  end

endmodule
