#!/usr/bin/env bash
# Gate-level reset check
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
top=${GL_TOP:-tgr_top}
harness=${GL_HARNESS:-tb_gl_top}
work=$repo/build/syn/${GL_WORK:-gl}
netlist=${GL_NETLIST:-$repo/build/syn/$top/results/1_2_yosys.v}
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell

# Check inputs
[ -f "$netlist" ] || { echo "gl: $netlist is missing, synthesize $top first"; exit 1; }
grep -q "^module $top(" "$netlist" || { echo "gl: $top not found in $netlist"; exit 1; }
command -v iverilog >/dev/null || { echo "gl: iverilog is not on PATH"; exit 1; }
mkdir -p "$work"

# Compile netlist
# The harness holds every input at a known value and the clock runs from
# time zero, so the netlist starts with every flop and macro output unknown.
echo "gl: compiling $netlist with $harness"
start=$SECONDS
iverilog -g2012 -o "$work/tb_gl.vvp" -s tb_gl -DGL_HARNESS="$harness" \
  "$repo/dv/gl/tb_gl.sv" "$repo/dv/gl/$harness.sv" "$netlist" \
  "$cells"/*RVT*.v "$cells/empty.v" \
  "$repo/syn/models/fakeram_256x64.v" "$repo/syn/models/fakeregfile_128x64.v" \
  2>&1 | tee "$work/compile.log"
echo "gl: compiled in $((SECONDS - start)) s"

# Run and judge
echo "gl: simulating"
start=$SECONDS
vvp -n "$work/tb_gl.vvp" | tee "$work/run.log"
echo "gl: simulated in $((SECONDS - start)) s"
grep -q "^gl: 1 passed, 0 failed" "$work/run.log"
