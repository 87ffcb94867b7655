// Trigger source and chip command decoder model

module tb_fast_cmd
  import tgr_pkg::*;
  import tb_pkg::*;
(
    input  logic              i_clk,
    output logic              o_strobe,
    output logic [       2:0] o_cmd,
    output logic [ TAG_W-1:0] o_tag,
    output logic [BCID_W-1:0] o_strobe_bcid
);

  typedef struct {
    logic [2:0] cmd;
    logic [TAG_W-1:0] tag;
  } command_t;

  // Controls
  bit random_triggers = 0;
  int burst_left = 0;
  int period = 0;
  command_t directed[$];

  // State
  int phase = 0;
  logic [BCID_W-1:0] chip_bcid = 0;
  longint unsigned strobes = 0;
  longint unsigned triggers_sent = 0;
  int since_trigger = 0;
  longint unsigned pushed = 0;
  longint unsigned popped = 0;

  initial begin
    o_strobe = 0;
    o_cmd = 0;
    o_tag = 0;
    o_strobe_bcid = 0;
  end

  // Pick the command of the next strobe
  function automatic command_t next_command();
    command_t command;
    command.cmd = FC_NOP;
    command.tag = TAG_W'($urandom);
    if (directed.size() > 0) begin
      command = directed.pop_front();
      popped++;
    end else if (burst_left > 0) begin
      command.cmd = FC_TRIG;
      burst_left--;
    end else if (period > 0) begin
      if (since_trigger + 1 >= period) command.cmd = FC_TRIG;
    end else if (random_triggers && urange(1, trig_spacing) == 1) begin
      command.cmd = FC_TRIG;
    end
    return command;
  endfunction

  // Strobe once per crossing; the command lines carry noise in between
  always @(negedge i_clk) begin
    command_t command;
    if (phase == 0) begin
      command   = next_command();
      chip_bcid = (command.cmd == FC_BCR) ? '0 : chip_bcid + 1'b1;
      o_strobe <= 1'b1;
      o_cmd <= command.cmd;
      o_tag <= command.tag;
      o_strobe_bcid <= chip_bcid;
      strobes++;
      if (command.cmd == FC_TRIG) begin
        triggers_sent++;
        since_trigger = 0;
      end else begin
        since_trigger++;
      end
    end else begin
      o_strobe <= 1'b0;
      o_cmd <= 3'($urandom);
      o_tag <= TAG_W'($urandom);
    end
    phase = (phase + 1) % CROSSING_CYCLES;
  end

  // Queue one command for the next free strobe
  function automatic longint unsigned push(logic [2:0] cmd, logic [TAG_W-1:0] tag = '0);
    command_t command;
    command.cmd = cmd;
    command.tag = tag;
    directed.push_back(command);
    pushed++;
    return pushed;
  endfunction

  // Send one command and return at the edge that samples its strobe
  task automatic send(logic [2:0] cmd, logic [TAG_W-1:0] tag = '0);
    longint unsigned number;
    number = push(cmd, tag);
    while (popped < number) @(posedge i_clk);
  endtask

  // Wait for a number of sampled strobes
  task automatic wait_strobes(int count);
    for (int i = 0; i < count; i++) begin
      do @(posedge i_clk); while (!o_strobe);
    end
  endtask

endmodule
