// tgr_agg mode controller testbench

module tb_agg_mode;
  import tgr_agg_pkg::*;

  localparam int MAX_DONE_DELAY = 24;
  localparam int SETTLE_CYCLES = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  agg_mode_t mode = '0;
  logic [NUM_SOURCES-1:0] level = '0;
  logic [NUM_SOURCES-1:0] fifo_empty;
  logic merge_busy;
  bond_state_t bond_state;
  logic raw_req;
  logic raw_to_fifo;
  scr_route_e scr_route;
  logic cmd_valid;
  bond_cmd_t cmd;
  logic cmd_done = 1'b0;
  agg_status_t status;

  // Environment state
  int fifo_count[NUM_SOURCES];
  int level_rate = 8;
  int done_wait = -1;
  bit busy_random = 1'b0;
  bit merge_busy_r = 1'b0;
  agg_mode_t bond_mode = '0;
  logic [NUM_LANES-1:0] bond_lanes = '1;
  bond_cmd_t commands[$];
  bond_cmd_t wanted[$];
  bit popped;
  logic start_cycle = 1'b0;
  agg_mode_t start_mode;

  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;

  tgr_agg_mode u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_mode       (mode),
      .i_src_raw    (level),
      .i_fifo_empty (fifo_empty),
      .i_merge_busy (merge_busy),
      .i_bond_state (bond_state),
      .o_raw_req    (raw_req),
      .o_raw_to_fifo(raw_to_fifo),
      .o_scr_route  (scr_route),
      .o_cmd_valid  (cmd_valid),
      .o_cmd        (cmd),
      .i_cmd_done   (cmd_done),
      .o_status     (status)
  );

  always #5 clk = !clk;

  // Record one check
  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_agg_mode: FAIL at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Lanes on in a mode
  function automatic logic [NUM_LANES-1:0] lanes_on(agg_mode_t value);
    if (!value.bonded || value.lanes == LANES_4) return 4'b1111;
    if (value.lanes == LANES_2) return 4'b0011;
    return 4'b0001;
  endfunction

  assign bond_state = '{mode: bond_mode, lane_on: bond_lanes};
  assign merge_busy = merge_busy_r;

  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      fifo_empty[source] = (fifo_count[source] == 0);
    end
  end

  // Model the instances, the FIFOs and the bond
  // A level moves toward the request at a random frame boundary. Raw blocks
  // queue while the FIFO route is on and drain while the bond is bonded.
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if ($urandom_range(level_rate) == 0) level[source] <= 1'b1;
      end
      bond_mode  <= '0;
      bond_lanes <= '1;
      done_wait = -1;
      cmd_done <= 1'b0;
      for (int source = 0; source < NUM_SOURCES; source++) fifo_count[source] = 0;
      merge_busy_r <= 1'b0;
    end else begin
      popped = 1'b0;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (level[source] != raw_req && $urandom_range(level_rate) == 0) begin
          level[source] <= raw_req;
        end
        if (level[source] && raw_to_fifo && fifo_count[source] < SRC_DEPTH && $urandom_range(
                3
            ) == 0) begin
          fifo_count[source]++;
        end
        if (bond_mode.bonded && fifo_count[source] > 0 && $urandom_range(2) == 0) begin
          fifo_count[source]--;
          popped = 1'b1;
        end
      end
      merge_busy_r <= busy_random && (popped || (merge_busy_r && $urandom_range(1) == 0));

      // Take one command and pulse done some cycles later
      cmd_done <= 1'b0;
      if (cmd_done) begin
        bond_mode  <= apply(cmd, bond_mode);
        bond_lanes <= lanes_on(apply(cmd, bond_mode));
      end
      if (cmd_valid && !cmd_done) begin
        if (done_wait < 0) begin
          commands.push_back(cmd);
          check_command(cmd);
          done_wait = $urandom_range(MAX_DONE_DELAY);
        end
        if (done_wait == 0) begin
          cmd_done <= 1'b1;
          done_wait = -1;
        end else begin
          done_wait--;
        end
      end
    end
  end

  // Mode after one command
  function automatic agg_mode_t apply(bond_cmd_t value, agg_mode_t prior);
    agg_mode_t result;
    result = prior;
    unique case (value.cmd)
      CMD_BOND: result = '{prbs: 1'b0, lanes: value.lanes, bonded: 1'b1};
      CMD_RESIZE: result.lanes = value.lanes;
      CMD_UNBOND: result = '0;
      CMD_PRBS_ON: result.prbs = 1'b1;
      default: result.prbs = 1'b0;
    endcase
    return result;
  endfunction

  // Check a command against the bond state and the environment
  function automatic void check_command(bond_cmd_t value);
    unique case (value.cmd)
      CMD_BOND: begin
        check(!bond_mode.bonded, "CMD_BOND while bonded");
        check(&level, "CMD_BOND before every level shows raw");
        check(value.lanes != 2'd3, "CMD_BOND with lanes code 3");
      end
      CMD_RESIZE: begin
        check(bond_mode.bonded && !bond_mode.prbs, "CMD_RESIZE outside plain bonded mode");
        check(value.lanes != bond_mode.lanes, "CMD_RESIZE to the lanes in force");
      end
      CMD_UNBOND: begin
        check(bond_mode.bonded && !bond_mode.prbs, "CMD_UNBOND outside plain bonded mode");
        check(level == '0, "CMD_UNBOND before every level shows scrambled");
        check(&fifo_empty && !merge_busy, "CMD_UNBOND before the FIFOs and merge drained");
      end
      CMD_PRBS_ON: check(bond_mode.bonded && !bond_mode.prbs, "CMD_PRBS_ON outside plain bonded");
      default: check(bond_mode.prbs, "CMD_PRBS_OFF without PRBS");
    endcase
  endfunction

  // Check the routing against the phase table in every cycle
  always @(negedge clk) begin
    if (rst_n && !status.change && !cmd_valid) begin
      if (bond_mode.bonded) begin
        check(raw_req && raw_to_fifo && scr_route == SCR_HOLD, "bonded routing");
      end else begin
        check(!raw_req && !raw_to_fifo && scr_route == SCR_LANE, "independent routing");
      end
    end
    if (rst_n && cmd_valid && cmd.cmd == CMD_UNBOND) begin
      check(!raw_req && raw_to_fifo && scr_route == SCR_HOLD, "Leave routing");
    end
    if (rst_n && cmd_valid && cmd.cmd inside {CMD_RESIZE, CMD_PRBS_ON, CMD_PRBS_OFF}) begin
      check(raw_req && raw_to_fifo && scr_route == SCR_HOLD, "resize or PRBS routing");
    end
    if (rst_n && !cmd_valid && !cmd_done) begin
      check(status.mode == bond_mode, "STATUS mode differs from the bond");
    end
  end

  // Run the controller until it rests, then compare with MODE
  task automatic settle(string when);
    int cycles;
    cycles = 0;
    while ((status.change || cmd_valid || status.mode != mode) && cycles < 20 * SETTLE_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    repeat (3) @(posedge clk);
    check(!status.change, $sformatf("CHANGE still set %s", when));
    check(bond_mode == (mode.bonded ? mode : '0), $sformatf(
          "mode in force %0h differs from MODE %0h %s", bond_mode, mode, when));
    check(status.mode == bond_mode, $sformatf("STATUS mode %0h %s", status.mode, when));
    check(status.lane_on == lanes_on(bond_mode), $sformatf("STATUS LANE_ON %s", when));
  endtask

  // Add one command to the expected list
  function automatic void want(bond_cmd_e value, lanes_e lanes);
    wanted.push_back('{cmd: value, lanes: lanes});
  endfunction

  // Compare the commands issued with the expected list
  task automatic expect_commands(string when);
    check(commands.size() == wanted.size(), $sformatf(
          "%0d commands %s, expected %0d", commands.size(), when, wanted.size()));
    foreach (wanted[i]) begin
      if (i < commands.size()) begin
        check(commands[i] == wanted[i], $sformatf(
              "command %0d %s is %0h, expected %0h", i, when, commands[i], wanted[i]));
      end
    end
    commands.delete();
    wanted.delete();
  endtask

  // Write MODE at a clock edge
  task automatic write_mode(logic bonded, lanes_e lanes, logic prbs);
    @(posedge clk);
    mode <= '{prbs: prbs, lanes: lanes, bonded: bonded};
    #1;
  endtask

  // Apply the core reset for some cycles
  task automatic core_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    agg_mode_t target;

    // Recover toward independent mode
    $display("tb_agg_mode: recovery toward independent mode");
    level = 4'b0101;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    check(raw_req && !raw_to_fifo && scr_route == SCR_DROP, "routing in the first cycle");
    check(status.change && !status.mode.bonded && status.lane_on == 4'b1111,
          "STATUS in the first cycle");
    while (level != 4'b1111) begin
      @(negedge clk);
      check(raw_req, "raw request cleared before every level showed raw");
    end
    settle("after recovery toward independent mode");
    expect_commands("in the recovery toward independent mode");

    // Enter, resize and PRBS steps
    $display("tb_agg_mode: steps");
    write_mode(1'b1, LANES_1, 1'b0);
    settle("after Enter");
    want(CMD_BOND, LANES_1);
    expect_commands("for Enter");
    write_mode(1'b1, LANES_4, 1'b1);
    settle("after Resize and PRBS on");
    want(CMD_RESIZE, LANES_4);
    want(CMD_PRBS_ON, LANES_4);
    expect_commands("for Resize and PRBS on");
    write_mode(1'b1, LANES_2, 1'b1);
    settle("after a resize in PRBS mode");
    want(CMD_PRBS_OFF, LANES_4);
    want(CMD_RESIZE, LANES_2);
    want(CMD_PRBS_ON, LANES_2);
    expect_commands("for a resize in PRBS mode");
    busy_random = 1'b1;
    write_mode(1'b0, LANES_1, 1'b0);
    repeat (50) @(posedge clk);
    busy_random = 1'b0;
    settle("after Leave from PRBS mode");
    want(CMD_PRBS_OFF, LANES_2);
    want(CMD_UNBOND, LANES_2);
    expect_commands("for Leave from PRBS mode");

    // Write MODE while a step runs
    $display("tb_agg_mode: MODE written during a step");
    write_mode(1'b1, LANES_2, 1'b0);
    while (!status.change) @(posedge clk);
    write_mode(1'b1, LANES_4, 1'b0);
    settle("after a write during Enter");
    want(CMD_BOND, LANES_2);
    want(CMD_RESIZE, LANES_4);
    expect_commands("for a write during Enter");
    write_mode(1'b0, LANES_1, 1'b0);
    while (!cmd_valid) @(posedge clk);
    write_mode(1'b1, LANES_1, 1'b0);
    settle("after a write during Leave");
    want(CMD_UNBOND, LANES_4);
    want(CMD_BOND, LANES_1);
    expect_commands("for a write during Leave");

    // Recover toward bonded mode with a MODE write in the recovery
    $display("tb_agg_mode: recovery toward bonded mode");
    write_mode(1'b1, LANES_2, 1'b1);
    settle("before the reset");
    commands.delete();
    level_rate = 30;
    core_reset(3);
    @(negedge clk);
    check(raw_req && raw_to_fifo && scr_route == SCR_DROP, "routing in the first cycle");
    @(negedge clk);
    check(raw_to_fifo && scr_route == SCR_DROP, "recovery routing toward bonded mode");
    write_mode(1'b1, LANES_4, 1'b0);
    settle("after recovery toward bonded mode");
    want(CMD_BOND, LANES_2);
    want(CMD_RESIZE, LANES_4);
    expect_commands("for recovery toward bonded mode");

    // Recover toward independent mode after bonded mode
    $display("tb_agg_mode: recovery from bonded mode toward independent mode");
    mode <= '0;
    core_reset(2);
    @(negedge clk);
    check(!raw_to_fifo && scr_route == SCR_DROP, "recovery routing toward independent mode");
    settle("after recovery from bonded mode");
    expect_commands("for recovery from bonded mode");

    // Random MODE writes, each left to settle
    $display("tb_agg_mode: random MODE writes");
    level_rate = 6;
    for (int round = 0; round < 60; round++) begin
      target = '{prbs: 1'($urandom), lanes: lanes_e'($urandom_range(2)), bonded: 1'($urandom)};
      if (!target.bonded) target.prbs = 1'b0;
      busy_random = 1'($urandom);
      write_mode(target.bonded, target.lanes, target.prbs);
      repeat ($urandom_range(30)) @(posedge clk);
      if ($urandom_range(3) == 0) begin
        target = '{prbs: 1'b0, lanes: lanes_e'($urandom_range(2)), bonded: 1'($urandom)};
        write_mode(target.bonded, target.lanes, target.prbs);
      end
      if ($urandom_range(7) == 0) core_reset($urandom_range(1, 4));
      repeat (50) @(posedge clk);
      busy_random = 1'b0;
      settle($sformatf("after random round %0d", round));
      commands.delete();
    end

    $display("tb_agg_mode: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
