// tgr_agg register file testbench

module tb_agg_csr;
  import tgr_agg_pkg::*;

  // Register map from the specification
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_STATUS = 12'h004;
  localparam logic [11:0] R_MODE = 12'h008;
  localparam logic [11:0] R_AM_PERIOD = 12'h00C;
  localparam logic [11:0] R_START_LEVEL = 12'h010;
  localparam logic [11:0] R_COUNTER_CLEAR = 12'h024;
  localparam logic [11:0] R_FRAMES0 = 12'h040;
  localparam logic [11:0] R_PROTO_ERRORS0 = 12'h050;
  localparam logic [11:0] R_ABORTS = 12'h060;
  localparam logic [11:0] R_MARKER_ROUNDS = 12'h064;
  localparam logic [11:0] R_SCRUBBED = 12'h068;
  localparam logic [31:0] ID = 32'h5447_5241;
  localparam int NUM_COUNTERS = 11;
  localparam int SCRUBBED_INDEX = 10;
  localparam int SATURATE_INDEX = 9;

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
  agg_config_t config_value;
  agg_status_t status = '0;
  agg_inc_t inc = '0;
  logic [31:0] forced_value;

  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;
  longint unsigned counts[NUM_COUNTERS];
  rw_reg_t rw_regs[3];
  logic [11:0] unmapped[10] = '{
      12'h014,
      12'h018,
      12'h020,
      12'h028,
      12'h03C,
      12'h06C,
      12'hFFC,
      12'h001,
      12'h042,
      12'h066
  };
  logic [31:0] bad_modes[6] = '{
      32'h0000_0007,
      32'h0000_0006,
      32'h0000_0008,
      32'h0000_000C,
      32'h0000_0010,
      32'h8000_0001
  };

  tgr_agg_csr u_dut (
      .i_clk    (clk),
      .i_presetn(presetn),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_pstrb  (pstrb),
      .i_pprot  (pprot),
      .o_pready (pready),
      .o_prdata (prdata),
      .o_pslverr(pslverr),
      .o_config (config_value),
      .i_status (status),
      .i_inc    (inc)
  );

  always #5 clk = !clk;

  always @(posedge clk) cycle++;

  // Record one check
  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_agg_csr: FAIL at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Run one APB transfer
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit error);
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
    @(negedge clk);
    check(prdata == '0 && !pslverr, "response outside an access phase");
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
    check(rdata == '0, $sformatf("read of unmapped %03h returned data", addr));
  endtask

  // Field of the configuration output for one register
  function automatic int unsigned config_field(logic [11:0] addr);
    unique case (addr)
      R_MODE: begin
        return {config_value.mode.prbs, 2'(config_value.mode.lanes), config_value.mode.bonded};
      end
      R_AM_PERIOD: return config_value.am_period;
      default: return config_value.start_level;
    endcase
  endfunction

  // Address of one counter
  function automatic logic [11:0] counter_addr(int index);
    return R_FRAMES0 + 12'(4 * index);
  endfunction

  // Expected counter value
  function automatic logic [31:0] expect_count(int index);
    return (counts[index] > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : counts[index][31:0];
  endfunction

  // Clear the counters in the model
  function automatic void clear_counts();
    for (int index = 0; index < NUM_COUNTERS; index++) counts[index] = 0;
  endfunction

  // Read every counter
  task automatic check_counters(string when);
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      read_expect(counter_addr(index), expect_count(index), $sformatf(
                  "counter %03h %s", counter_addr(index), when));
    end
  endtask

  // Add random increments for a number of cycles
  task automatic count_cycles(int cycles);
    agg_inc_t value;
    for (int n = 0; n < cycles; n++) begin
      value = agg_inc_t'($urandom);
      inc <= value;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        counts[source] += value.frame_sent[source];
        counts[NUM_SOURCES+source] += value.proto_error[source];
      end
      counts[8] += value.abort_sent;
      counts[9] += value.marker_round;
      counts[SCRUBBED_INDEX] += value.scrub;
      @(posedge clk);
    end
    inc <= '0;
    @(posedge clk);
  endtask

  // Expected STATUS word from the register layout
  function automatic logic [31:0] status_word(agg_status_t value);
    return {
      19'd0,
      value.mode.prbs,
      value.lane_on,
      value.raw,
      value.change,
      2'(value.mode.lanes),
      value.mode.bonded
    };
  endfunction

  // Corrupt one copy of a voted register and let the vote repair it
  task automatic scrub_one(int which, int copy);
    int unsigned held_value;
    held_value   = config_field(rw_regs[which].addr);
    forced_value = ~held_value;
    @(negedge clk);
    unique case ({
      which[1:0], copy[1:0]
    })
      {2'd0, 2'd0} : force u_dut.u_mode.u_copy0.value_r = forced_value[MODE_W-1:0];
      {2'd1, 2'd1} : force u_dut.u_am_period.u_copy1.value_r = forced_value[AM_PERIOD_W-1:0];
      default: force u_dut.u_start_level.u_copy2.value_r = forced_value[SRC_LEVEL_W-1:0];
    endcase
    #1;
    unique case ({
      which[1:0], copy[1:0]
    })
      {2'd0, 2'd0} : release u_dut.u_mode.u_copy0.value_r;
      {2'd1, 2'd1} : release u_dut.u_am_period.u_copy1.value_r;
      default: release u_dut.u_start_level.u_copy2.value_r;
    endcase
    #1;
    check(config_field(rw_regs[which].addr) == held_value, $sformatf(
          "vote of %03h moved with one copy corrupted", rw_regs[which].addr));
    check(u_dut.mismatch != '0, "no mismatch with one copy corrupted");
    @(posedge clk);
    #1;
    check(u_dut.mismatch == '0, $sformatf("copy of %03h not repaired", rw_regs[which].addr));
    counts[SCRUBBED_INDEX]++;
    @(posedge clk);
  endtask

  initial begin
    logic [31:0] value;
    agg_status_t status_value;
    rw_regs[0] = '{R_MODE, 0, 15, 0};
    rw_regs[1] = '{R_AM_PERIOD, 16, 65535, 1024};
    rw_regs[2] = '{R_START_LEVEL, 1, 32, 8};
    clear_counts();

    // Hold the reset and check that no transfer completes
    $display("tb_agg_csr: reset");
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
    check(pready && !pslverr && prdata == ID,
          "access in the first cycle after reset not answered with the ID");
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;

    // Read every register at its reset value
    $display("tb_agg_csr: reset values");
    read_expect(R_ID, ID, "ID");
    read_expect(R_STATUS, 32'd0, "STATUS");
    foreach (rw_regs[i]) read_expect(rw_regs[i].addr, rw_regs[i].reset, "reset value");
    read_expect(R_COUNTER_CLEAR, 32'd0, "COUNTER_CLEAR");
    check_counters("after reset");
    check(
        config_value.mode == '0 && config_value.am_period == 16'd1024 &&
              config_value.start_level == 6'd8,
        "configuration reset value");

    // Write every programmed register inside and outside its range
    $display("tb_agg_csr: programmed registers");
    foreach (rw_regs[i]) begin
      string name;
      name = $sformatf("register %03h", rw_regs[i].addr);
      if (rw_regs[i].addr != R_MODE) begin
        write_expect(rw_regs[i].addr, rw_regs[i].low, 4'hF, 0, name);
        read_expect(rw_regs[i].addr, rw_regs[i].low, name);
        check(config_field(rw_regs[i].addr) == rw_regs[i].low, {name, " low value not in o_config"
              });
        write_expect(rw_regs[i].addr, rw_regs[i].high, 4'hF, 0, name);
        read_expect(rw_regs[i].addr, rw_regs[i].high, name);
        check(config_field(rw_regs[i].addr) == rw_regs[i].high, {name, " high value not in o_config"
              });
        value = $urandom_range(rw_regs[i].low, rw_regs[i].high);
        write_expect(rw_regs[i].addr, value, 4'hF, 0, name);
        read_expect(rw_regs[i].addr, value, name);
        write_expect(rw_regs[i].addr, rw_regs[i].low - 1, 4'hF, 1, name);
        write_expect(rw_regs[i].addr, rw_regs[i].high + 1, 4'hF, 1, name);
        write_expect(rw_regs[i].addr, 32'hFFFF_FFFF, 4'hF, 1, name);
        write_expect(rw_regs[i].addr, 32'h8000_0000 | rw_regs[i].low, 4'hF, 1, name);
        write_expect(rw_regs[i].addr, rw_regs[i].low, 4'b0111, 1, {name, " with a partial strobe"});
        write_expect(rw_regs[i].addr, rw_regs[i].low, 4'b0000, 1, {name, " with no strobe"});
        read_expect(rw_regs[i].addr, value, {name, " after rejected writes"});
        write_expect(rw_regs[i].addr, rw_regs[i].reset, 4'hF, 0, name);
      end
    end

    // Write every legal MODE and reject the others
    $display("tb_agg_csr: MODE");
    for (int code = 0; code < 16; code++) begin
      bit legal;
      legal = (code[2:1] != 2'd3) && (!code[3] || code[0]);
      write_expect(R_MODE, 32'(code), 4'hF, !legal, $sformatf("MODE %0h", code));
      if (legal) begin
        read_expect(R_MODE, 32'(code), "MODE");
        check(config_field(R_MODE) == code, $sformatf("MODE %0h not in o_config", code));
      end
    end
    write_expect(R_MODE, 32'h5, 4'hF, 0, "MODE");
    foreach (bad_modes[i]) begin
      write_expect(R_MODE, bad_modes[i], 4'hF, 1, $sformatf("MODE %08h", bad_modes[i]));
    end
    write_expect(R_MODE, 32'h3, 4'b1110, 1, "MODE with a partial strobe");
    read_expect(R_MODE, 32'h5, "MODE after rejected writes");
    write_expect(R_MODE, 32'h0, 4'hF, 0, "MODE");

    // Reject writes to read-only registers and unmapped addresses
    $display("tb_agg_csr: read-only and unmapped addresses");
    write_expect(R_ID, 32'h0, 4'hF, 1, "ID");
    write_expect(R_STATUS, 32'h1, 4'hF, 1, "STATUS");
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      write_expect(counter_addr(index), 32'h0, 4'hF, 1, "counter");
    end
    read_expect(R_ID, ID, "ID after a write");
    foreach (unmapped[i]) begin
      read_error(unmapped[i]);
      write_expect(unmapped[i], 32'd1, 4'hF, 1, $sformatf("unmapped %03h", unmapped[i]));
    end
    foreach (rw_regs[i]) read_expect(rw_regs[i].addr, rw_regs[i].reset, "value after errors");

    // Show the status fields in their places
    $display("tb_agg_csr: status");
    for (int n = 0; n < 20; n++) begin
      status_value = agg_status_t'($urandom);
      status <= status_value;
      @(posedge clk);
      read_expect(R_STATUS, status_word(status_value), "STATUS");
    end
    status <= '0;

    // Count increments and clear the counters
    $display("tb_agg_csr: counters");
    count_cycles(600);
    check_counters("after increments");
    write_expect(R_COUNTER_CLEAR, 32'd2, 4'hF, 1, "COUNTER_CLEAR");
    write_expect(R_COUNTER_CLEAR, 32'd0, 4'hF, 1, "COUNTER_CLEAR");
    write_expect(R_COUNTER_CLEAR, 32'd1, 4'b0111, 1, "COUNTER_CLEAR with a partial strobe");
    check_counters("after rejected clears");
    fork
      write_expect(R_COUNTER_CLEAR, 32'd1, 4'hF, 0, "COUNTER_CLEAR");
      begin
        // Raise increments from the setup phase of the clear to the cycle after it
        inc <= '1;
        repeat (3) @(posedge clk);
        inc <= '0;
      end
    join
    repeat (2) @(posedge clk);
    clear_counts();
    for (int index = 0; index < SCRUBBED_INDEX; index++) counts[index] = 1;
    counts[SCRUBBED_INDEX] = 3;
    check_counters("after a clear with increments");
    write_expect(R_COUNTER_CLEAR, 32'd1, 4'hF, 0, "COUNTER_CLEAR");
    clear_counts();
    check_counters("after a clear");

    // Saturate MARKER_ROUNDS from just below the top
    $display("tb_agg_csr: saturation");
    @(negedge clk);
    u_dut.counter_r[SATURATE_INDEX] = 32'hFFFF_FFFD;
    counts[SATURATE_INDEX] = 64'hFFFF_FFFD;
    inc.marker_round <= 1'b1;
    repeat (6) @(posedge clk);
    inc.marker_round <= 1'b0;
    repeat (2) @(posedge clk);
    counts[SATURATE_INDEX] += 6;
    read_expect(R_MARKER_ROUNDS, 32'hFFFF_FFFF, "MARKER_ROUNDS saturated");
    check_counters("after saturation");

    // Corrupt one copy of each register and count the repairs
    $display("tb_agg_csr: scrubbing");
    write_expect(R_COUNTER_CLEAR, 32'd1, 4'hF, 0, "COUNTER_CLEAR");
    clear_counts();
    write_expect(R_MODE, 32'h3, 4'hF, 0, "MODE");
    write_expect(R_AM_PERIOD, 32'd777, 4'hF, 0, "AM_PERIOD");
    write_expect(R_START_LEVEL, 32'd21, 4'hF, 0, "START_LEVEL");
    for (int round = 0; round < 4; round++) begin
      for (int which = 0; which < 3; which++) scrub_one(which, which);
    end
    read_expect(R_MODE, 32'h3, "MODE after repairs");
    read_expect(R_AM_PERIOD, 32'd777, "AM_PERIOD after repairs");
    read_expect(R_START_LEVEL, 32'd21, "START_LEVEL after repairs");
    check_counters("after scrubbing");
    count_cycles(50);
    check_counters("after scrubbing and increments");

    // Reset again and check that everything returns
    $display("tb_agg_csr: second reset");
    presetn <= 1'b0;
    repeat (3) @(posedge clk);
    presetn <= 1'b1;
    clear_counts();
    foreach (rw_regs[i]) read_expect(rw_regs[i].addr, rw_regs[i].reset, "value after reset");
    check_counters("after the second reset");

    $display("tb_agg_csr: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
