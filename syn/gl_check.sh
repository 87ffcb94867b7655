#!/usr/bin/env bash
# Gate-level reset check of tgr_top
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
work=$repo/build/syn/gl
netlist=$repo/build/syn/tgr_top/results/1_2_yosys.v
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell

# Check inputs
[ -f "$netlist" ] || { echo "gl: $netlist is missing, run make synth first"; exit 1; }
command -v iverilog >/dev/null || { echo "gl: iverilog is not on PATH"; exit 1; }
mkdir -p "$work"

# Write testbench
# Every input is held at a known value and the clock runs from time zero,
# so the netlist starts with every flop and macro output unknown.
cat > "$work/tb_gl.sv" <<'TB'
`timescale 1ns / 1ps

module tb_gl;
  localparam int RESET_CYCLES = 16;
  localparam int RUN_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [7:0] cg_ready;
  logic pready;
  logic pslverr;
  logic lane_valid;
  logic lane_raw;
  logic [31:0] prdata;
  logic [65:0] lane_block;
  int unknown = 0;

  always #1 clk = ~clk;

  tgr_top dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_presetn   (rst_n),
      .i_cg_valid  ('0),
      .o_cg_ready  (cg_ready),
      .i_cg_record ('0),
      .i_fc_strobe (1'b0),
      .i_fc_cmd    ('0),
      .i_fc_tag    ('0),
      .i_psel      (1'b0),
      .i_penable   (1'b0),
      .i_pwrite    (1'b0),
      .i_paddr     ('0),
      .i_pwdata    ('0),
      .i_pstrb     ('0),
      .i_pprot     ('0),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_lane_valid(lane_valid),
      .o_lane_block(lane_block),
      .i_lane_ready(1'b1),
      .i_lane_raw  (1'b0),
      .o_lane_raw  (lane_raw)
  );

  initial begin
    // Hold reset
    #0.5;
    $display("gl: control outputs at time zero: o_cg_ready=%b o_pready=%b o_pslverr=%b o_lane_valid=%b",
             cg_ready, pready, pslverr, lane_valid);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.2 rst_n = 1'b1;
    $display("gl: reset released after %0d cycles", RESET_CYCLES);

    // Sample control outputs after every edge
    // The reduction XOR is unknown when any bit is X or Z. It stands in for
    // $isunknown, which Icarus gets wrong on a concatenation.
    repeat (RUN_CYCLES) begin
      @(posedge clk);
      #0.5;
      if ((^{cg_ready, pready, pslverr, lane_valid}) === 1'bx) begin
        if (unknown < 10) begin
          $display("gl: unknown control output at %0t: o_cg_ready=%b o_pready=%b o_pslverr=%b o_lane_valid=%b",
                   $time, cg_ready, pready, pslverr, lane_valid);
        end
        unknown++;
      end
    end

    if (unknown == 0) $display("gl: 1 passed, 0 failed (control outputs known for %0d cycles)", RUN_CYCLES);
    else $display("gl: 0 passed, 1 failed (%0d cycles with an unknown control output)", unknown);
    $finish;
  end
endmodule
TB

# Compile netlist
echo "gl: compiling $netlist"
iverilog -g2012 -o "$work/tb_gl.vvp" -s tb_gl \
  "$work/tb_gl.sv" "$netlist" \
  "$cells"/*RVT*.v "$cells/empty.v" \
  "$repo/syn/models/fakeram_256x64.v" "$repo/syn/models/fakeregfile_128x64.v" \
  2>&1 | tee "$work/compile.log"

# Run and judge
echo "gl: simulating"
vvp -n "$work/tb_gl.vvp" | tee "$work/run.log"
grep -q "^gl: 1 passed, 0 failed" "$work/run.log"
