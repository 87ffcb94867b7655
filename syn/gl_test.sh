#!/usr/bin/env bash
# Gate-level test of a synthesized block
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
top=${GL_TOP:-tgr_top}
bench=${GL_BENCH:-tb_top}
bench_list=${GL_LIST:-dv/tb/tb_top.f}
work=$repo/build/${GL_WORK:-gl}
netlist=${GL_NETLIST:-$repo/build/syn/$top/results/1_2_yosys.v}
test=${TEST:-smoke}
seeds=${SEED:-1}
jobs=${JOBS:-3}
libs=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM

# Check inputs
[ -f "$netlist" ] || { echo "gl-test: $netlist is missing, synthesize $top first"; exit 1; }
for tool in yosys verilator; do
  command -v $tool >/dev/null || { echo "gl-test: $tool is not on PATH"; exit 1; }
done
mkdir -p "$work/include"
cd "$repo"

# Write cell models from the RVT liberty functions
# Logic functions are the same at every corner, so the slow corner is read.
echo "gl-test: writing cell models"
cell_libs=()
for group in AO INVBUF OA SIMPLE SEQ; do
  files=("$libs"/asap7sc7p5t_"$group"_RVT_SS_nldm_*.lib*)
  [ -f "${files[0]}" ] || { echo "gl-test: no $group RVT liberty in $libs"; exit 1; }
  cell_libs+=("${files[0]}")
done
yosys -q -l "$work/cells.log" \
  -p "read_liberty -ignore_miss_func ${cell_libs[*]}; write_verilog -noattr $work/cells.v"

# Rename the netlist top so the wrapper can take its name
sed "s/^module $top(/module ${top}_netlist(/" "$netlist" > "$work/${top}_netlist.v"
[ "$(grep -c "^module ${top}_netlist(" "$work/${top}_netlist.v")" -eq 1 ] ||
  { echo "gl-test: $top not found in $netlist"; exit 1; }

# Point the fault paths of tb_top at placeholders
# The netlist keeps no link RAM array, named copy or counter register, so the
# tests that write into the design fail on their placeholder check. The steering
# check and the free-count cover are left out of the netlist build. The tgr_quad
# bench reads no fault path.
cat > "$work/include/tb_paths.svh" <<'PATHS'
`ifndef TB_PATHS_SVH
`define TB_PATHS_SVH
`define TGR_LINK_PATH_PLACEHOLDER
`define TGR_LINK_WORD(group, entry) tb_top.link_word_placeholder[group][entry]
`define TGR_LATENCY_PATH_PLACEHOLDER
`define TGR_LATENCY_COPY0 tb_top.link_word_placeholder[0][0]
`define TGR_ACTIVE_LATENCY_COPY1 tb_top.link_word_placeholder[0][1]
`define TGR_ACTIVE_WINDOW_COPY2 tb_top.link_word_placeholder[0][2]
`define TGR_COUNTER_PATH_PLACEHOLDER
`define TGR_COUNTER(index) tb_top.counter_placeholder[index]
`define TGR_STEER_PATH_PLACEHOLDER
`define TGR_GATED_HITS_PATH_PLACEHOLDER
`define TGR_GATED_HITS tb_top.gated_hits_placeholder
`endif
PATHS

# Collect sources
# The nested lists of the testbench are followed, and the RTL sources in
# GL_RTL give way to the wrapper and the netlist. By default these are the
# sources of tgr_top other than its packages.
rtl=${GL_RTL:-$(grep -v '_pkg\.sv$' rtl/tgr_top.f)}
list() {
  while read -r word rest; do
    case "$word" in
      -f) list < "$rest" ;;
      *) grep -qxF -e "$word" <<< "$rtl" || echo "$word" ;;
    esac
  done
}
{
  echo "-I$work/include"
  list < "$bench_list"
  echo "dv/gl/$top.sv"
  echo "$work/${top}_netlist.v"
  echo "$work/cells.v"
  echo syn/models/fakeram_256x64.v
  echo syn/models/fakeregfile_128x64.v
} > "$work/${bench}_gl.f"

# Build
echo "gl-test: building the testbench around the netlist, log in $work/build.log"
start=$SECONDS
verilator --binary --timing --assert -Wno-fatal \
  --x-initial unique --x-assign unique \
  -O2 -j "$jobs" --build-jobs "$jobs" -CFLAGS -O1 \
  --top-module "$bench" -f "$work/${bench}_gl.f" \
  -Mdir "$work/obj" -o "$bench" > "$work/build.log" 2>&1 ||
  { tail -20 "$work/build.log"; echo "gl-test: build failed"; exit 1; }
echo "gl-test: built in $((SECONDS - start)) s"

# Run from random initial state, once a seed
failed=0
for seed in $seeds; do
  echo "gl-test: running $test with seed $seed"
  start=$SECONDS
  status=0
  log=$work/${test}_seed$seed.log
  "$work/obj/$bench" +verilator+rand+reset+2 +verilator+seed+"$seed" +test="$test" \
    2>&1 | tee "$log" || status=$?
  echo "gl-test: ran in $((SECONDS - start)) s"
  if [ "$status" -eq 0 ] && grep -qE "^$test: [0-9]+ passed, 0 failed$" "$log"; then
    echo "gl-test: $test passed on the netlist with seed $seed"
  else
    echo "gl-test: $test failed on the netlist with seed $seed (exit $status), log in $log"
    failed=$((failed + 1))
  fi
done

# Judge
[ "$failed" -eq 0 ] || { echo "gl-test: $failed of the seeds failed"; exit 1; }
echo "gl-test: $test passed on every seed ($seeds)"
