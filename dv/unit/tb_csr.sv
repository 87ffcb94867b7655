// Register file unit testbench

module tb_csr;
  import tgr_pkg::*;

  // Register map from the specification
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_STATUS = 12'h004;
  localparam logic [11:0] R_LATENCY = 12'h008;
  localparam logic [11:0] R_WINDOW = 12'h00C;
  localparam logic [11:0] R_CAL_DELAY = 12'h010;
  localparam logic [11:0] R_CAL_TAG = 12'h014;
  localparam logic [11:0] R_LANE_CTRL = 12'h018;
  localparam logic [11:0] R_MON_PERIOD = 12'h01C;
  localparam logic [11:0] R_READBACK = 12'h020;
  localparam logic [11:0] R_COUNTER_CLEAR = 12'h024;
  localparam logic [11:0] R_FINE_CTRL = 12'h028;
  localparam logic [11:0] R_GATE_START = 12'h02C;
  localparam logic [11:0] R_GATE_LENGTH = 12'h030;
  localparam logic [11:0] R_LOST_HITS = 12'h040;
  localparam logic [11:0] R_SCRUBBED = 12'h064;
  localparam logic [11:0] R_GATED_HITS = 12'h068;
  localparam int NUM_COUNTERS = 10;
  localparam int NUM_RW = 9;
  localparam int SCRUBBED_INDEX = 9;
  localparam int LEAKED_INDEX = 7;

  typedef struct {
    logic [11:0] addr;
    int unsigned low;
    int unsigned high;
    int unsigned reset;
  } rw_reg_t;

  logic clk = 1'b0;
  logic presetn = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  config_t cfg;
  counter_inc_t inc = '0;
  logic sync = 1'b0;
  logic flist_error = 1'b0;
  logic prbs_active = 1'b0;
  logic raw_active = 1'b0;
  logic svc_valid;
  service_t svc;
  logic svc_ready = 1'b0;
  logic block_tick = 1'b0;

  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;
  service_t frames[$];
  longint unsigned counts[NUM_COUNTERS];
  longint unsigned gated_count;
  rw_reg_t rw_regs[NUM_RW];
  logic [11:0] unmapped[9] = '{
      12'h034,
      12'h038,
      12'h03C,
      12'h06C,
      12'h100,
      12'hFFC,
      12'h001,
      12'h006,
      12'h042
  };
  logic [31:0] forced_value;

  tgr_csr u_dut (
      .i_clk        (clk),
      .i_presetn    (presetn),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_cfg        (cfg),
      .i_inc        (inc),
      .i_sync       (sync),
      .i_flist_error(flist_error),
      .i_prbs_active(prbs_active),
      .i_raw_active (raw_active),
      .o_svc_valid  (svc_valid),
      .o_svc        (svc),
      .i_svc_ready  (svc_ready),
      .i_block_tick (block_tick)
  );

  always #5 clk = !clk;

  // Record one check
  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_csr: FAIL at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Collect service frames
  always @(posedge clk) begin
    cycle++;
    if (presetn && svc_valid && svc_ready) frames.push_back(svc);
  end

  // Run one APB transfer
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    // Drive away from the clock edge so that back-to-back transfers keep psel high
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'b0000;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    check(pready, "pready low in an access phase");
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Read and expect a value
  task automatic read_expect(logic [11:0] addr, logic [31:0] value, string name);
    logic [31:0] rdata;
    bit error;
    apb(0, addr, '0, '0, rdata, error);
    check(!error, $sformatf("read of %s answered an error", name));
    check(rdata == value, $sformatf("%s reads %08h, expected %08h", name, rdata, value));
  endtask

  // Write and expect the answer
  task automatic write_expect(logic [11:0] addr, logic [31:0] value, logic [3:0] strb,
                              bit expect_error, string name);
    logic [31:0] rdata;
    bit error;
    apb(1, addr, value, strb, rdata, error);
    check(error == expect_error, $sformatf(
          "write of %08h to %s: error %0d, expected %0d", value, name, error, expect_error));
  endtask

  // Read and expect an error
  task automatic read_error(logic [11:0] addr);
    logic [31:0] rdata;
    bit error;
    apb(0, addr, '0, '0, rdata, error);
    check(error, $sformatf("read of unmapped %03h answered no error", addr));
  endtask

  // Field of the configuration output for one register
  function automatic int unsigned cfg_field(logic [11:0] addr);
    unique case (addr)
      R_LATENCY: return cfg.latency;
      R_WINDOW: return cfg.window;
      R_CAL_DELAY: return cfg.cal_delay;
      R_CAL_TAG: return cfg.cal_tag;
      R_LANE_CTRL: return {cfg.monitor, cfg.prbs};
      R_FINE_CTRL: return {cfg.fine.gate, cfg.fine.send};
      R_GATE_START: return cfg.fine.start;
      R_GATE_LENGTH: return cfg.fine.length;
      default: return cfg.monitor_period;
    endcase
  endfunction

  // Add increments to the counters for a number of cycles
  task automatic count_cycles(int cycles);
    counter_inc_t value;
    for (int n = 0; n < cycles; n++) begin
      value = '0;
      value.lost_hits = 5'($urandom);
      value.late_hits = 4'($urandom);
      value.trig_lost = 1'($urandom);
      value.skipped = 1'($urandom);
      value.event_sent = 1'($urandom);
      value.corrected = 3'($urandom);
      value.uncorrectable = 3'($urandom);
      value.leaked = (COUNT_W + 2)'($urandom);
      value.truncated = 1'($urandom);
      value.scrub = 2'($urandom);
      value.gated = GATED_COUNT_W'($urandom_range(0, NUM_GROUPS));
      inc <= value;
      gated_count += value.gated;
      counts[0] += value.lost_hits;
      counts[1] += value.late_hits;
      counts[2] += value.trig_lost;
      counts[3] += value.skipped;
      counts[4] += value.event_sent;
      counts[5] += value.corrected;
      counts[6] += value.uncorrectable;
      counts[7] += value.leaked;
      counts[8] += value.truncated;
      counts[9] += value.scrub;
      @(posedge clk);
    end
    inc <= '0;
    @(posedge clk);
  endtask

  // Expected counter value
  function automatic logic [31:0] expect_count(int index);
    return (counts[index] > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : counts[index][31:0];
  endfunction

  function automatic logic [31:0] expect_gated();
    return (gated_count > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : gated_count[31:0];
  endfunction

  // Read every counter
  task automatic check_counters(string when);
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      read_expect(R_LOST_HITS + 12'(4 * index), expect_count(index), $sformatf(
                  "counter %03h %s", R_LOST_HITS + 12'(4 * index), when));
    end
    read_expect(R_GATED_HITS, expect_gated(), $sformatf("GATED_HITS %s", when));
  endtask

  // Clear the counters in the model
  function automatic void clear_counts();
    for (int index = 0; index < NUM_COUNTERS; index++) counts[index] = 0;
    gated_count = 0;
  endfunction

  // Pulse i_presetn alone and make an access in the first cycle after it
  // The setup phase lies in the last reset cycle.
  task automatic reset_then_access(input bit write, input logic [11:0] addr,
                                   input logic [31:0] wdata, input logic [31:0] rdata,
                                   input bit expect_error, input string name);
    @(posedge clk);
    presetn <= 1'b0;
    repeat (2) @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= write ? 4'hF : 4'h0;
    @(negedge clk);
    check(!pready, "pready high during reset");
    @(posedge clk);
    presetn <= 1'b1;
    penable <= 1'b1;
    @(negedge clk);
    check(pready, {name, ": pready low in the first cycle after reset"});
    check(pslverr == expect_error, $sformatf(
          "%s in the first cycle after reset: error %0d, expected %0d", name, pslverr, expect_error
          ));
    if (!write) begin
      check(prdata == rdata, $sformatf(
            "%s in the first cycle after reset reads %08h, expected %08h", name, prdata, rdata));
    end
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    pstrb <= 4'h0;
  endtask

  // Repair one forced configuration copy
  task automatic scrub_one(int which, int copy);
    logic [31:0] held_value;
    logic [31:0] voted_value;
    held_value   = cfg_field(rw_regs[which].addr);
    forced_value = ~held_value;
    @(negedge clk);
    unique case ({
      which[3:0], copy[1:0]
    })
      {4'd0, 2'd0} : force u_dut.u_latency.u_copy0.value_r = forced_value[8:0];
      {4'd1, 2'd1} : force u_dut.u_window.u_copy1.value_r = forced_value[2:0];
      {4'd2, 2'd2} : force u_dut.u_cal_delay.u_copy2.value_r = forced_value[8:0];
      {4'd3, 2'd0} : force u_dut.u_cal_tag.u_copy0.value_r = forced_value[4:0];
      {4'd4, 2'd1} : force u_dut.u_lane_ctrl.u_copy1.value_r = forced_value[1:0];
      {4'd5, 2'd2} : force u_dut.u_mon_period.u_copy2.value_r = forced_value[15:0];
      {4'd6, 2'd0} : force u_dut.u_fine_ctrl.u_copy0.value_r = forced_value[1:0];
      {4'd7, 2'd1} : force u_dut.u_gate_start.u_copy1.value_r = forced_value[9:0];
      default: force u_dut.u_gate_length.u_copy2.value_r = forced_value[10:0];
    endcase
    #1;
    unique case ({
      which[3:0], copy[1:0]
    })
      {4'd0, 2'd0} : release u_dut.u_latency.u_copy0.value_r;
      {4'd1, 2'd1} : release u_dut.u_window.u_copy1.value_r;
      {4'd2, 2'd2} : release u_dut.u_cal_delay.u_copy2.value_r;
      {4'd3, 2'd0} : release u_dut.u_cal_tag.u_copy0.value_r;
      {4'd4, 2'd1} : release u_dut.u_lane_ctrl.u_copy1.value_r;
      {4'd5, 2'd2} : release u_dut.u_mon_period.u_copy2.value_r;
      {4'd6, 2'd0} : release u_dut.u_fine_ctrl.u_copy0.value_r;
      {4'd7, 2'd1} : release u_dut.u_gate_start.u_copy1.value_r;
      default: release u_dut.u_gate_length.u_copy2.value_r;
    endcase
    #1;
    voted_value = cfg_field(rw_regs[which].addr);
    check(voted_value == held_value, $sformatf(
          "vote of %03h moved with one copy forced", rw_regs[which].addr));
    check(u_dut.mismatch != '0, "no mismatch with one copy forced");
    @(posedge clk);
    #1;
    check(u_dut.mismatch == '0, $sformatf("copy of %03h not repaired", rw_regs[which].addr));
    counts[SCRUBBED_INDEX]++;
    @(posedge clk);
  endtask

  initial begin
    logic [31:0] rdata;
    logic [31:0] value;
    bit error;
    int ticks;
    int first_index;
    rw_regs[0] = '{R_LATENCY, 16, 500, 500};
    rw_regs[1] = '{R_WINDOW, 1, 4, 4};
    rw_regs[2] = '{R_CAL_DELAY, 1, 511, 100};
    rw_regs[3] = '{R_CAL_TAG, 0, 31, 0};
    rw_regs[4] = '{R_LANE_CTRL, 0, 3, 0};
    rw_regs[5] = '{R_MON_PERIOD, 32, 65535, 1024};
    rw_regs[6] = '{R_FINE_CTRL, 0, 3, 0};
    rw_regs[7] = '{R_GATE_START, 0, 1023, 0};
    rw_regs[8] = '{R_GATE_LENGTH, 1, 1024, 1024};
    clear_counts();

    // Hold the reset and check that no transfer completes
    $display("tb_csr: reset");
    repeat (3) begin
      @(negedge clk);
      check(!pready, "pready high during reset");
    end
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= R_ID;
    @(negedge clk);
    check(!pready, "pready high during reset");
    @(posedge clk);
    presetn <= 1'b1;
    penable <= 1'b1;
    @(negedge clk);
    check(pready && !pslverr && prdata == 32'h5447_5231,
          "access in the first cycle after reset not answered with the ID");
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;

    // Read every register at its reset value
    $display("tb_csr: reset values");
    read_expect(R_ID, 32'h5447_5231, "ID");
    read_expect(R_STATUS, 32'd0, "STATUS");
    foreach (rw_regs[i]) read_expect(rw_regs[i].addr, rw_regs[i].reset, "reset value");
    read_expect(R_READBACK, 32'd0, "READBACK");
    read_expect(R_COUNTER_CLEAR, 32'd0, "COUNTER_CLEAR");
    check_counters("after reset");
    check(cfg ==
          '{9'd500, 3'd4, 9'd100, 5'd0, 1'b0, 1'b0, 16'd1024, '{1'b0, 1'b0, 10'd0, 11'd1024}},
          "configuration reset value");

    // Write and read every programmed register, inside and outside its range
    $display("tb_csr: programmed registers");
    foreach (rw_regs[i]) begin
      string name;
      name = $sformatf("register %03h", rw_regs[i].addr);
      write_expect(rw_regs[i].addr, rw_regs[i].low, 4'hF, 0, name);
      read_expect(rw_regs[i].addr, rw_regs[i].low, name);
      check(cfg_field(rw_regs[i].addr) == rw_regs[i].low, {name, " low value not in o_cfg"});
      write_expect(rw_regs[i].addr, rw_regs[i].high, 4'hF, 0, name);
      read_expect(rw_regs[i].addr, rw_regs[i].high, name);
      check(cfg_field(rw_regs[i].addr) == rw_regs[i].high, {name, " high value not in o_cfg"});
      value = $urandom_range(rw_regs[i].low, rw_regs[i].high);
      write_expect(rw_regs[i].addr, value, 4'hF, 0, name);
      read_expect(rw_regs[i].addr, value, name);
      if (rw_regs[i].low != 0) write_expect(rw_regs[i].addr, rw_regs[i].low - 1, 4'hF, 1, name);
      write_expect(rw_regs[i].addr, rw_regs[i].high + 1, 4'hF, 1, name);
      write_expect(rw_regs[i].addr, 32'hFFFF_FFFF, 4'hF, 1, name);
      write_expect(rw_regs[i].addr, 32'h8000_0000 | rw_regs[i].low, 4'hF, 1, name);
      write_expect(rw_regs[i].addr, rw_regs[i].low, 4'b0111, 1, {name, " with a partial strobe"});
      write_expect(rw_regs[i].addr, rw_regs[i].low, 4'b0000, 1, {name, " with no strobe"});
      read_expect(rw_regs[i].addr, value, {name, " after rejected writes"});
      write_expect(rw_regs[i].addr, rw_regs[i].reset, 4'hF, 0, name);
    end

    // Reject the out-of-range fine-time values named by the specification
    $display("tb_csr: fine-time ranges");
    write_expect(R_FINE_CTRL, 32'd3, 4'hF, 0, "FINE_CTRL with SEND and GATE");
    write_expect(R_FINE_CTRL, 32'd4, 4'hF, 1, "FINE_CTRL with bit 2");
    write_expect(R_FINE_CTRL, 32'd5, 4'hF, 1, "FINE_CTRL with bits 2 and 0");
    for (int bit_index = 2; bit_index < 32; bit_index++) begin
      write_expect(R_FINE_CTRL, 32'd1 << bit_index, 4'hF, 1, $sformatf(
                   "FINE_CTRL with bit %0d", bit_index));
    end
    read_expect(R_FINE_CTRL, 32'd3, "FINE_CTRL after rejected writes");
    check(cfg.fine.send && cfg.fine.gate, "FINE_CTRL bits not in o_cfg");
    write_expect(R_GATE_START, 32'd1023, 4'hF, 0, "GATE_START 1,023");
    write_expect(R_GATE_START, 32'd1024, 4'hF, 1, "GATE_START 1,024");
    write_expect(R_GATE_START, 32'd2047, 4'hF, 1, "GATE_START 2,047");
    read_expect(R_GATE_START, 32'd1023, "GATE_START after rejected writes");
    write_expect(R_GATE_LENGTH, 32'd1, 4'hF, 0, "GATE_LENGTH 1");
    write_expect(R_GATE_LENGTH, 32'd0, 4'hF, 1, "GATE_LENGTH 0");
    write_expect(R_GATE_LENGTH, 32'd1025, 4'hF, 1, "GATE_LENGTH 1,025");
    write_expect(R_GATE_LENGTH, 32'd2048, 4'hF, 1, "GATE_LENGTH 2,048");
    read_expect(R_GATE_LENGTH, 32'd1, "GATE_LENGTH after rejected writes");
    check(cfg.fine.start == 10'd1023 && cfg.fine.length == 11'd1, "gate not in o_cfg");
    write_expect(R_FINE_CTRL, 32'd0, 4'hF, 0, "FINE_CTRL");
    write_expect(R_GATE_START, 32'd0, 4'hF, 0, "GATE_START");
    write_expect(R_GATE_LENGTH, 32'd1024, 4'hF, 0, "GATE_LENGTH");

    // Reject writes to read-only registers
    $display("tb_csr: read-only and unmapped addresses");
    write_expect(R_ID, 32'h0, 4'hF, 1, "ID");
    write_expect(R_STATUS, 32'h7, 4'hF, 1, "STATUS");
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      write_expect(R_LOST_HITS + 12'(4 * index), 32'h0, 4'hF, 1, "counter");
    end
    write_expect(R_GATED_HITS, 32'h0, 4'hF, 1, "GATED_HITS");
    read_expect(R_ID, 32'h5447_5231, "ID after a write");
    read_expect(R_STATUS, 32'd0, "STATUS after a write");

    // Reject unmapped addresses
    foreach (unmapped[i]) begin
      read_error(unmapped[i]);
      write_expect(unmapped[i], 32'd1, 4'hF, 1, $sformatf("unmapped %03h", unmapped[i]));
    end

    // Show status inputs and hold the free-list error
    $display("tb_csr: status");
    sync <= 1'b1;
    prbs_active <= 1'b1;
    @(posedge clk);
    read_expect(R_STATUS, 32'h5, "STATUS with sync and PRBS");
    raw_active <= 1'b1;
    @(posedge clk);
    read_expect(R_STATUS, 32'hD, "STATUS with sync, PRBS and raw mode");
    raw_active  <= 1'b0;
    flist_error <= 1'b1;
    @(posedge clk);
    flist_error <= 1'b0;
    sync <= 1'b0;
    prbs_active <= 1'b0;
    @(posedge clk);
    read_expect(R_STATUS, 32'h2, "STATUS after a free-list error");
    read_expect(R_STATUS, 32'h2, "STATUS held");

    // Count increments, clear the counters
    $display("tb_csr: counters");
    count_cycles(500);
    check_counters("after increments");
    write_expect(R_COUNTER_CLEAR, 32'd2, 4'hF, 1, "COUNTER_CLEAR");
    write_expect(R_COUNTER_CLEAR, 32'd1, 4'b1110, 1, "COUNTER_CLEAR with a partial strobe");
    check_counters("after rejected clears");
    fork
      write_expect(R_COUNTER_CLEAR, 32'd1, 4'hF, 0, "COUNTER_CLEAR");
      begin
        // Raise increments in the access phase of the clear
        @(posedge clk);
        inc <= '1;
        @(posedge clk);
        inc <= '0;
      end
    join
    clear_counts();
    check_counters("after a clear with increments");
    read_expect(R_STATUS, 32'h0, "STATUS after a clear");

    // Count gated hits alone, one a cycle
    $display("tb_csr: GATED_HITS");
    inc.gated <= 1'b1;
    repeat (37) @(posedge clk);
    inc.gated <= 1'b0;
    gated_count = 37;
    repeat (2) @(posedge clk);
    check_counters("after gated hits alone");

    // Count several gated hits a cycle
    inc.gated <= GATED_COUNT_W'(NUM_GROUPS);
    repeat (10) @(posedge clk);
    inc.gated <= GATED_COUNT_W'(3);
    @(posedge clk);
    inc.gated <= '0;
    gated_count += 10 * NUM_GROUPS + 3;
    repeat (2) @(posedge clk);
    check_counters("after several gated hits a cycle");

    // Saturate GATED_HITS from a value deposited near the top
    @(negedge clk);
    u_dut.gated_hits_r = 32'hFFFF_FFF0;
    gated_count = 64'hFFFF_FFF0;
    read_expect(R_GATED_HITS, 32'hFFFF_FFF0, "GATED_HITS deposited");
    inc.gated <= 1'b1;
    repeat (15) @(posedge clk);
    inc.gated <= 1'b0;
    repeat (2) @(posedge clk);
    gated_count += 15;
    read_expect(R_GATED_HITS, 32'hFFFF_FFFF, "GATED_HITS at the top");
    inc.gated <= 1'b1;
    repeat (9) @(posedge clk);
    inc.gated <= 1'b0;
    repeat (2) @(posedge clk);
    gated_count += 9;
    read_expect(R_GATED_HITS, 32'hFFFF_FFFF, "GATED_HITS saturated");

    // Clear GATED_HITS while it counts
    fork
      write_expect(R_COUNTER_CLEAR, 32'd1, 4'hF, 0, "COUNTER_CLEAR of GATED_HITS");
      begin
        inc.gated <= 1'b1;
        repeat (2) @(posedge clk);
        inc.gated <= 1'b0;
      end
    join
    clear_counts();
    check_counters("after a clear of GATED_HITS");

    // Step GATED_HITS over the top with several hits a cycle
    @(negedge clk);
    u_dut.gated_hits_r = 32'hFFFF_FFF0;
    inc.gated <= GATED_COUNT_W'(NUM_GROUPS);
    repeat (3) @(posedge clk);
    inc.gated <= '0;
    repeat (2) @(posedge clk);
    read_expect(R_GATED_HITS, 32'hFFFF_FFF0 + 32'(3 * NUM_GROUPS), "GATED_HITS below the top");
    inc.gated <= GATED_COUNT_W'(2);
    @(posedge clk);
    inc.gated <= '0;
    repeat (2) @(posedge clk);
    read_expect(R_GATED_HITS, 32'hFFFF_FFF2 + 32'(3 * NUM_GROUPS), "GATED_HITS one below the top");
    inc.gated <= GATED_COUNT_W'(3);
    @(posedge clk);
    inc.gated <= '0;
    repeat (2) @(posedge clk);
    read_expect(R_GATED_HITS, 32'hFFFF_FFFF, "GATED_HITS saturated past the top");
    inc.gated <= GATED_COUNT_W'(NUM_GROUPS);
    @(posedge clk);
    inc.gated <= '0;
    repeat (2) @(posedge clk);
    read_expect(R_GATED_HITS, 32'hFFFF_FFFF, "GATED_HITS held at the top");
    write_expect(R_COUNTER_CLEAR, 32'd1, 4'hF, 0, "COUNTER_CLEAR after GATED_HITS saturated");
    clear_counts();
    check_counters("after a clear of the saturated GATED_HITS");

    // Saturate LEAKED with its largest increment
    $display("tb_csr: saturation");
    inc.leaked <= '1;
    repeat (((64'h1_0000_0000 + (1 << (COUNT_W + 2)) - 2) / ((1 << (COUNT_W + 2)) - 1)) - 2) begin
      @(posedge clk);
    end
    inc.leaked <= '0;
    @(posedge clk);
    @(negedge clk);
    check(u_dut.counter_r[LEAKED_INDEX] != 32'hFFFF_FFFF, "LEAKED saturated early");
    inc.leaked <= '1;
    repeat (4) @(posedge clk);
    inc.leaked <= '0;
    @(posedge clk);
    read_expect(R_LOST_HITS + 12'(4 * LEAKED_INDEX), 32'hFFFF_FFFF, "LEAKED saturated");
    counts[LEAKED_INDEX] = 64'h1_0000_0000;

    // Queue readback frames until the queue is full
    $display("tb_csr: readback queue");
    svc_ready <= 1'b0;
    write_expect(R_LATENCY, 32'd123, 4'hF, 0, "LATENCY");
    write_expect(R_READBACK, {20'd0, R_LATENCY}, 4'hF, 0, "READBACK of LATENCY");
    write_expect(R_READBACK, {20'd0, R_ID}, 4'hF, 0, "READBACK of ID");
    write_expect(R_READBACK, {20'd0, R_LOST_HITS + 12'(4 * LEAKED_INDEX)}, 4'hF, 0,
                 "READBACK of LEAKED");
    write_expect(R_READBACK, 32'h0000_0034, 4'hF, 1, "READBACK of an unmapped address");
    write_expect(R_READBACK, {20'd0, R_READBACK}, 4'hF, 1, "READBACK of READBACK");
    write_expect(R_READBACK, {20'd0, R_COUNTER_CLEAR}, 4'hF, 1, "READBACK of COUNTER_CLEAR");
    write_expect(R_READBACK, 32'h0001_0008, 4'hF, 1, "READBACK with high address bits");
    write_expect(R_READBACK, {20'd0, R_LATENCY}, 4'b0011, 1, "READBACK with a partial strobe");
    write_expect(R_READBACK, {20'd0, R_MON_PERIOD}, 4'hF, 0, "READBACK of MON_PERIOD");
    write_expect(R_READBACK, {20'd0, R_STATUS}, 4'hF, 1, "READBACK into a full queue");
    repeat (3) @(posedge clk);
    check(frames.size() == 0, "frame popped with the lane not ready");
    svc_ready <= 1'b1;
    repeat (8) @(posedge clk);
    check(frames.size() == 4, $sformatf("%0d readback frames, expected 4", frames.size()));
    if (frames.size() == 4) begin
      check(frames[0] == service_t'{SVC_READBACK, 16'h008, 32'd123}, "readback frame of LATENCY");
      check(frames[1] == service_t'{SVC_READBACK, 16'h000, 32'h5447_5231}, "readback frame of ID");
      check(frames[2] == service_t'{SVC_READBACK, 16'h05C, 32'hFFFF_FFFF},
            "readback frame of LEAKED");
      check(frames[3] == service_t'{SVC_READBACK, 16'h01C, 32'd1024},
            "readback frame of MON_PERIOD");
    end
    frames.delete();
    write_expect(R_LATENCY, 32'd500, 4'hF, 0, "LATENCY");

    // Read the fine-time registers and GATED_HITS back on the lane
    $display("tb_csr: readback of the fine-time registers");
    write_expect(R_FINE_CTRL, 32'd2, 4'hF, 0, "FINE_CTRL");
    write_expect(R_GATE_START, 32'd768, 4'hF, 0, "GATE_START");
    write_expect(R_GATE_LENGTH, 32'd200, 4'hF, 0, "GATE_LENGTH");
    inc.gated <= 1'b1;
    repeat (5) @(posedge clk);
    inc.gated <= 1'b0;
    repeat (2) @(posedge clk);
    gated_count += 5;
    svc_ready <= 1'b0;
    write_expect(R_READBACK, {20'd0, R_FINE_CTRL}, 4'hF, 0, "READBACK of FINE_CTRL");
    write_expect(R_READBACK, {20'd0, R_GATE_START}, 4'hF, 0, "READBACK of GATE_START");
    write_expect(R_READBACK, {20'd0, R_GATE_LENGTH}, 4'hF, 0, "READBACK of GATE_LENGTH");
    write_expect(R_READBACK, {20'd0, R_GATED_HITS}, 4'hF, 0, "READBACK of GATED_HITS");
    svc_ready <= 1'b1;
    repeat (8) @(posedge clk);
    check(frames.size() == 4, $sformatf("%0d fine-time readback frames, expected 4", frames.size()
          ));
    if (frames.size() == 4) begin
      check(frames[0] == service_t'{SVC_READBACK, 16'h028, 32'd2}, "readback frame of FINE_CTRL");
      check(frames[1] == service_t'{SVC_READBACK, 16'h02C, 32'd768},
            "readback frame of GATE_START");
      check(frames[2] == service_t'{SVC_READBACK, 16'h030, 32'd200},
            "readback frame of GATE_LENGTH");
      check(frames[3] == service_t'{SVC_READBACK, 16'h068, expect_gated()},
            "readback frame of GATED_HITS");
    end
    frames.delete();

    // Force one copy of each register and let the vote repair it
    $display("tb_csr: scrubbing");
    write_expect(R_COUNTER_CLEAR, 32'd1, 4'hF, 0, "COUNTER_CLEAR");
    clear_counts();
    for (int which = 0; which < NUM_RW; which++) scrub_one(which, which % 3);
    count_cycles(20);
    check_counters("after scrubbing");

    // Queue monitor frames every MON_PERIOD blocks
    $display("tb_csr: monitor frames");
    write_expect(R_MON_PERIOD, 32'd32, 4'hF, 0, "MON_PERIOD");
    write_expect(R_LANE_CTRL, 32'd2, 4'hF, 0, "LANE_CTRL");
    check(cfg.monitor && !cfg.prbs, "monitor bit not in o_cfg");
    ticks = 0;
    repeat (32 * 12) begin
      block_tick <= 1'b1;
      @(posedge clk);
      block_tick <= 1'b0;
      repeat (5) @(posedge clk);
      ticks++;
    end
    repeat (4) @(posedge clk);
    check(frames.size() == 12, $sformatf("%0d monitor frames in %0d blocks", frames.size(), ticks));
    foreach (frames[i]) begin
      check(frames[i].addr != 16'(R_GATED_HITS), "GATED_HITS in the monitor cycle");
      check(frames[i].kind == SVC_MONITOR, "monitor frame kind");
      check(frames[i].addr == 16'(R_LOST_HITS) + 16'(4 * (i % NUM_COUNTERS)), $sformatf(
            "monitor frame %0d address %03h", i, frames[i].addr));
      check(frames[i].value == expect_count(i % NUM_COUNTERS), $sformatf(
            "monitor frame %0d value %08h, expected %08h",
            i,
            frames[i].value,
            expect_count(
                i % NUM_COUNTERS
            )
            ));
    end
    frames.delete();

    // Skip monitor frames while the queue is full
    $display("tb_csr: monitor frames with the queue full");
    svc_ready <= 1'b0;
    repeat (32 * 6) begin
      block_tick <= 1'b1;
      @(posedge clk);
      block_tick <= 1'b0;
      @(posedge clk);
    end
    write_expect(R_READBACK, {20'd0, R_ID}, 4'hF, 1, "READBACK into a queue full of monitors");
    svc_ready <= 1'b1;
    repeat (8) @(posedge clk);
    check(frames.size() == 4, $sformatf("%0d monitor frames from a full queue", frames.size()));
    if (frames.size() == 4) begin
      first_index = int'(frames[0].addr - 16'(R_LOST_HITS)) / 4;
      foreach (frames[i]) begin
        check(frames[i].addr == 16'(R_LOST_HITS) + 16'(4 * ((first_index + i) % NUM_COUNTERS)),
              $sformatf("queued monitor frame %0d address %03h", i, frames[i].addr));
      end
    end
    frames.delete();

    // Stop monitoring
    write_expect(R_LANE_CTRL, 32'd0, 4'hF, 0, "LANE_CTRL");
    repeat (100) begin
      block_tick <= 1'b1;
      @(posedge clk);
      block_tick <= 1'b0;
      @(posedge clk);
    end
    check(frames.size() == 0, "monitor frame with monitoring off");

    // Reset again and check that everything returns
    $display("tb_csr: second reset");
    write_expect(R_CAL_TAG, 32'd9, 4'hF, 0, "CAL_TAG");
    presetn <= 1'b0;
    repeat (3) @(posedge clk);
    presetn <= 1'b1;
    clear_counts();
    read_expect(R_CAL_TAG, 32'd0, "CAL_TAG after reset");
    read_expect(R_MON_PERIOD, 32'd1024, "MON_PERIOD after reset");
    check_counters("after the second reset");

    // Reset the register file alone with the fine-time registers set
    // Each reset is followed by an access in its first cycle.
    $display("tb_csr: i_presetn with the fine-time registers set");
    write_expect(R_FINE_CTRL, 32'd3, 4'hF, 0, "FINE_CTRL");
    write_expect(R_GATE_START, 32'd17, 4'hF, 0, "GATE_START");
    write_expect(R_GATE_LENGTH, 32'd99, 4'hF, 0, "GATE_LENGTH");
    inc.gated <= 1'b1;
    repeat (3) @(posedge clk);
    inc.gated <= 1'b0;
    repeat (2) @(posedge clk);
    gated_count += 3;
    read_expect(R_GATED_HITS, expect_gated(), "GATED_HITS before the reset");
    reset_then_access(0, R_GATE_LENGTH, '0, 32'd1024, 0, "read of GATE_LENGTH");
    clear_counts();
    check(cfg.fine == '{1'b0, 1'b0, 10'd0, 11'd1024}, "fine-time settings after i_presetn");
    read_expect(R_FINE_CTRL, 32'd0, "FINE_CTRL after reset");
    read_expect(R_GATE_START, 32'd0, "GATE_START after reset");
    read_expect(R_GATED_HITS, 32'd0, "GATED_HITS after reset");
    reset_then_access(0, R_GATED_HITS, '0, 32'd0, 0, "read of GATED_HITS");
    reset_then_access(1, R_GATE_START, 32'd1000, '0, 0, "write of GATE_START");
    read_expect(R_GATE_START, 32'd1000, "GATE_START written in the first cycle after reset");
    reset_then_access(1, R_GATE_LENGTH, 32'd0, '0, 1, "write of GATE_LENGTH 0");
    read_expect(R_GATE_LENGTH, 32'd1024, "GATE_LENGTH after a rejected first write");
    reset_then_access(1, R_FINE_CTRL, 32'd4, '0, 1, "write of FINE_CTRL bit 2");
    reset_then_access(1, R_FINE_CTRL, 32'd1, '0, 0, "write of FINE_CTRL SEND");
    @(negedge clk);
    check(cfg.fine.send && !cfg.fine.gate, "SEND written in the first cycle after reset");
    read_expect(R_FINE_CTRL, 32'd1, "FINE_CTRL written in the first cycle after reset");

    $display("tb_csr: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
