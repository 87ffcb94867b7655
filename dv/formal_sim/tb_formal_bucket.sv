// Random stimulus for the bucket link error harness

module tb_formal_bucket;
  import tgr_pkg::*;

  localparam int CODE_W = ENTRY_W + hamming_bits(ENTRY_W) + 1;
  localparam int RESET_CYCLES = 4;
  localparam int REPORT_EVERY = 5000;
  localparam int STATES = 11;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;
  int unsigned state_hits[STATES];

  // Harness stimulus
  logic [NUM_GROUPS-1:0] op_valid;
  logic [NUM_GROUPS-1:0] op_decide;
  logic [NUM_GROUPS-1:0][SEQ_W-1:0] op_seq;
  logic [NUM_GROUPS-1:0][ENTRY_W-1:0] op_entry;
  logic [NUM_GROUPS-1:0] pf_valid;
  logic [NUM_GROUPS-1:0][ENTRY_W-1:0] pf_entry;
  logic [NUM_GROUPS-1:0] pf_follow;
  logic [NUM_GROUPS-1:0] pf_expect;
  logic [NUM_GROUPS-1:0] wk_valid;
  logic [NUM_GROUPS-1:0][ENTRY_W-1:0] wk_entry;
  logic [NUM_GROUPS-1:0] sw_valid;
  logic [NUM_GROUPS-1:0][ENTRY_W-1:0] sw_entry;
  logic [NUM_GROUPS-1:0][ENTRY_W-1:0] sw_next;
  logic [NUM_GROUPS-1:0][CODE_W-1:0] flip;

  tgr_formal_bucket u_harness (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_op_valid (op_valid),
      .i_op_decide(op_decide),
      .i_op_seq   (op_seq),
      .i_op_entry (op_entry),
      .i_pf_valid (pf_valid),
      .i_pf_entry (pf_entry),
      .i_pf_follow(pf_follow),
      .i_pf_expect(pf_expect),
      .i_wk_valid (wk_valid),
      .i_wk_entry (wk_entry),
      .i_sw_valid (sw_valid),
      .i_sw_entry (sw_entry),
      .i_sw_next  (sw_next),
      .i_flip     (flip)
  );

  // Count Hamming parity bits
  function automatic int hamming_bits(input int data_w);
    int bits;
    bits = 1;
    while ((1 << bits) < data_w + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  // Return true with a chance of percent in 100
  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Name a covered state for the report
  function automatic string state_name(input int index);
    case (index)
      0: return "follows dropped behind a bad decoder word";
      1: return "follows dropped behind a bad response register";
      2: return "follows dropped behind a dropped read";
      3: return "uncorrectable prefetch responses counted";
      4: return "uncorrectable walk responses counted";
      5: return "uncorrectable prefetch responses not awaited";
      6: return "follows of a corrected word";
      7: return "clean reads of a word that was read bad";
      8: return "follows performed after a bad word";
      9: return "uncorrectable words counted again on a later read";
      default: return "decide results of two or more entries after a bad word";
    endcase
  endfunction

  // Draw a flip of one or two bits
  function automatic logic [CODE_W-1:0] draw_flip(input int unsigned bits);
    logic [CODE_W-1:0] value;
    int unsigned first;
    int unsigned second;
    value = '0;
    first = $urandom % CODE_W;
    value[first] = 1'b1;
    if (bits == 2) begin
      second = (first + 1 + ($urandom % (CODE_W - 1))) % CODE_W;
      value[second] = 1'b1;
    end
    return value;
  endfunction

  // Draw one cycle of stimulus
  task automatic draw();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      op_valid[g]  = chance(40);
      op_decide[g] = chance(25);
      op_seq[g]    = SEQ_W'($urandom);
      op_entry[g]  = ENTRY_W'($urandom);
      pf_valid[g]  = chance(60);
      pf_entry[g]  = ENTRY_W'($urandom);
      pf_follow[g] = chance(70);
      pf_expect[g] = chance(80);
      wk_valid[g]  = chance(30);
      wk_entry[g]  = ENTRY_W'($urandom);
      sw_valid[g]  = chance(30);
      sw_entry[g]  = ENTRY_W'($urandom);
      sw_next[g]   = ENTRY_W'($urandom);
      if (chance(4)) begin
        flip[g] = draw_flip(2);
      end else if (chance(4)) begin
        flip[g] = draw_flip(1);
      end else begin
        flip[g] = '0;
      end
    end
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count covered states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < STATES; i++) begin
        state_hits[i] <= 0;
      end
    end else begin
      state_hits[0] <= state_hits[0] + 32'($countones(u_harness.drop_decoder));
      state_hits[1] <= state_hits[1] + 32'($countones(u_harness.drop_register));
      state_hits[2] <= state_hits[2] + 32'($countones(u_harness.drop_behind));
      state_hits[3] <= state_hits[3] + 32'($countones(u_harness.count_prefetch));
      state_hits[4] <= state_hits[4] + 32'($countones(u_harness.count_walk));
      state_hits[5] <= state_hits[5] + 32'($countones(u_harness.not_awaited));
      state_hits[6] <= state_hits[6] + 32'($countones(u_harness.corrected_follow));
      state_hits[7] <= state_hits[7] + 32'($countones(u_harness.reread_clean));
      state_hits[8] <= state_hits[8] + 32'($countones(u_harness.follow_after));
      state_hits[9] <= state_hits[9] + 32'($countones(u_harness.count_again));
      state_hits[10] <= state_hits[10] + 32'($countones(u_harness.decide_after));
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
    rst_n = 1'b0;
    draw();
    $display("tb_formal_bucket: seed %0d, %0d cycles", seed, cycles);

    // Hold reset
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Drive random requests and flips
    for (cycle = 1; cycle <= cycles; cycle++) begin
      @(posedge clk);
      #1;
      draw();
      if (cycle % REPORT_EVERY == 0) begin
        $display("tb_formal_bucket: cycle %0d, %0d follows dropped behind a bad word", cycle,
                 state_hits[0] + state_hits[1]);
      end
    end

    // Check that every covered state was seen
    for (int i = 0; i < STATES; i++) begin
      $display("tb_formal_bucket: %0d %s", state_hits[i], state_name(i));
      if (state_hits[i] == 0) begin
        $display("tb_formal_bucket: FAIL, no %s", state_name(i));
        $fatal(1);
      end
    end
    $display("tb_formal_bucket: PASS, seed %0d", seed);
    $finish;
  end

endmodule
