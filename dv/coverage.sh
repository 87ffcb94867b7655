#!/usr/bin/env bash
# RTL coverage over the test lists
set -u
cd "$(dirname "$0")/.."

OUT=build/coverage
JOBS=${JOBS:-$(nproc)}
FLAGS="--binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique
  -O2 -j 2 -CFLAGS -O1 --coverage-line --coverage-user"
LISTS="dv/tests.list"
CROSSINGS_MAX=20000

# Check the tools
for tool in verilator verilator_coverage python3 timeout; do
  command -v "$tool" > /dev/null || { echo "coverage: $tool not found"; echo "0 passed, 1 failed"; exit 1; }
done

rm -rf "$OUT"
mkdir -p "$OUT/obj" "$OUT/dat" "$OUT/logs"

# Collect the tests, first entry of a name wins
for list in $LISTS; do
  [ -f "$list" ] || { echo "coverage: $list not found"; echo "0 passed, 1 failed"; exit 1; }
done
for list in $LISTS; do
  sed 's/#.*//' "$list"
done | awk -v bad="$OUT/unparsed.txt" 'NF > 0 && NF < 3 { print > bad } NF >= 3 && !seen[$1]++' > "$OUT/tests.txt"
echo "coverage: $(wc -l < "$OUT/tests.txt") tests from $LISTS"

build() {
  local top=$1 list=$2 dir
  dir=$OUT/obj/${top}__$(basename "$list" .f)
  echo "build: $top from $list"
  if verilator $FLAGS --top-module "$top" -f "$list" -Mdir "$dir" -o "$top" > "$dir.log" 2>&1; then
    echo "build: $top from $list ok"
  else
    echo "build: $top from $list FAILED, see $dir.log"
  fi
}

run() {
  local name=$1 top=$2 list=$3 seed=1 limit=1200 known="" log=$OUT/logs/$1.log
  local binary=$OUT/obj/${top}__$(basename "$list" .f)/$top plusargs=() option status
  shift 3
  for option in "$@"; do
    case $option in
      +crossings=*)
        # Cap long hit-loss runs to keep the target inside the CI budget
        if [ "${option#+crossings=}" -gt "$CROSSINGS_MAX" ]; then
          option=+crossings=$CROSSINGS_MAX
          echo "run: $name shortened to $option"
        fi
        plusargs+=("$option") ;;
      +*) plusargs+=("$option") ;;
      seed=*) seed=${option#seed=} ;;
      timeout=*) limit=${option#timeout=} ;;
      known) known=" (known)" ;;
    esac
  done
  if [ ! -x "$binary" ]; then
    status="FAILED$known: build failed"
  else
    timeout "$limit" "$binary" +verilator+rand+reset+2 "+verilator+seed+$seed" "${plusargs[@]}" \
      "+verilator+coverage+file+$OUT/dat/$name.dat" > "$log" 2>&1
    local code=$?
    if [ "$code" -ne 0 ]; then
      status="FAILED$known: exit code $code"
    elif grep -q "FAIL\|%Error" "$log"; then
      status="FAILED$known: error line in log"
    elif ! grep -q " 0 failed$" "$log"; then
      status="FAILED$known: no line ending in ' 0 failed'"
    elif [ ! -s "$OUT/dat/$name.dat" ]; then
      status="FAILED$known: no coverage data"
    else
      status="passed$known"
    fi
  fi
  echo "$status" > "$OUT/logs/$name.status"
  echo "run: $name $status"
}
export -f build run
export OUT FLAGS CROSSINGS_MAX

# Build each top and file list once
awk '{ print $2, $3 }' "$OUT/tests.txt" | sort -u | xargs -P "$(( (JOBS + 1) / 2 ))" -n 2 bash -c 'build "$@"' _

# Run the tests
xargs -P "$JOBS" -L 1 bash -c 'run "$@"' _ < "$OUT/tests.txt"

# Merge and annotate
dats=("$OUT"/dat/*.dat)
if [ -s "${dats[0]}" ]; then
  verilator_coverage --write "$OUT/merged.dat" "${dats[@]}" > "$OUT/merge.log" 2>&1 || echo "coverage: merge failed, see $OUT/merge.log"
  verilator_coverage --annotate "$OUT/annotate" "$OUT/merged.dat" > "$OUT/annotate.log" 2>&1 || echo "coverage: annotate failed, see $OUT/annotate.log"
fi

# Score lines, branches and cover points
exec python3 - "$OUT" << 'EOF'
import collections, glob, os, re, sys

out = sys.argv[1]
target = 90.0
passed = failed = 0

def item(ok, text):
    global passed, failed
    passed += ok
    failed += not ok
    print(("pass  " if ok else "FAIL  ") + text)

# Tally the test runs
for path in sorted(glob.glob(os.path.join(out, "logs", "*.status"))):
    status = open(path).read().strip()
    if "(known)" in status:
        print(f"known {os.path.basename(path)[:-7]}: {status}")
    else:
        item(status == "passed", f"test {os.path.basename(path)[:-7]}: {status}")
tests = [line.split()[0] for line in open(os.path.join(out, "tests.txt"))]
if os.path.exists(os.path.join(out, "unparsed.txt")):
    for line in open(os.path.join(out, "unparsed.txt")):
        item(False, f"test list line not understood: {line.strip()}")
for name in tests:
    if not os.path.exists(os.path.join(out, "logs", name + ".status")):
        item(False, f"test {name}: never ran")

# Read the merged database and fold instances together
points = collections.defaultdict(int)
unparsed = 0
merged = os.path.join(out, "merged.dat")
if os.path.exists(merged):
    for line in open(merged, errors="replace"):
        match = re.match(r"C '(.*)' (\d+)$", line.strip())
        if not match:
            unparsed += not line.startswith("#")
            continue
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part)
        key = tuple(fields.get(name, "") for name in ("f", "l", "n", "t", "o", "S"))
        points[key] += int(match.group(2))

annotated = glob.glob(os.path.join(out, "annotate", "*"))
item(bool(points) and not unparsed and bool(annotated),
     f"merged database ({len(points)} points, {unparsed} lines not understood) "
     f"and annotated report ({len(annotated)} files)")

# Score every file under rtl/
lines = collections.defaultdict(dict)
branches = collections.defaultdict(lambda: [0, 0])
missed = collections.defaultdict(list)
for (file, number, _, kind, comment, span), count in points.items():
    if not file.startswith("rtl/"):
        continue
    # A line counts as reached only when every block and arm around it ran
    if kind in ("line", "branch") and span:
        for part in span.split(","):
            first, _, last = part.partition("-")
            for line in range(int(first), int(last or first) + 1):
                lines[file][line] = lines[file].get(line, True) and count > 0
    if kind == "branch":
        branches[file][0] += count > 0
        branches[file][1] += 1
        if count == 0:
            missed[file].append(f"{number} {comment}")

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0

print(f"{'file':36} {'lines':>15} {'branches':>15}")
totals = [0, 0, 0, 0]
for file in sorted(set(lines) | set(branches)):
    line_hit = sum(lines[file].values())
    line_all = len(lines[file])
    branch_hit, branch_all = branches[file]
    totals = [a + b for a, b in zip(totals, (line_hit, line_all, branch_hit, branch_all))]
    print(f"{file:36} {line_hit:5}/{line_all:<5}{percent(line_hit, line_all):5.1f}% "
          f"{branch_hit:5}/{branch_all:<5}{percent(branch_hit, branch_all):5.1f}%")

for file in sorted(glob.glob("rtl/**/*.sv", recursive=True)):
    if file not in lines and file not in branches:
        print(f"{file:36} no procedural code or branch")

# List what was never reached
with open(os.path.join(out, "missed.txt"), "w") as report:
    for file in sorted(lines):
        unhit = sorted(line for line, hit in lines[file].items() if not hit)
        if unhit:
            report.write(f"{file} lines: {' '.join(map(str, unhit))}\n")
        if missed[file]:
            report.write(f"{file} branch arms: {', '.join(missed[file])}\n")
print(f"coverage: lines and branch arms never reached are listed in {out}/missed.txt")

line_total = percent(totals[0], totals[1])
branch_total = percent(totals[2], totals[3])
item(totals[1] > 0 and line_total >= target,
     f"total line coverage {totals[0]}/{totals[1]} = {line_total:.1f}% (target {target:.0f}%)")
item(totals[3] > 0 and branch_total >= target,
     f"total branch coverage {totals[2]}/{totals[3]} = {branch_total:.1f}% (target {target:.0f}%)")

# Print the cover properties and bins of the RTL and testbenches
counters = collections.defaultdict(int)
for (file, number, _, kind, comment, _), count in sorted(points.items()):
    if kind not in ("line", "branch", "expr", "toggle"):
        print(f"cover {file}:{number} {comment}: {count}")
        counters[comment] += count

# Add the counters that the top-level testbench prints
tb_counters = collections.defaultdict(int)
for name in tests:
    log = os.path.join(out, "logs", name + ".log")
    if not os.path.exists(log):
        continue
    for line in open(log, errors="replace"):
        if ": cover: " in line:
            for part in line.split(": cover: ", 1)[1].split(","):
                match = re.match(r"\s*(.*\S)\s+(\d+)\s*$", part)
                if match:
                    counters[match.group(1)] += int(match.group(2))
                    tb_counters[match.group(1)] += int(match.group(2))
for name, count in sorted(tb_counters.items()):
    print(f"cover testbench {name}: {count}")

# Judge every cover point of the test plan
plan_counters = {
    "Record taken in the closing strobe's cycle": ["stored at close"],
    "Record taken in the cycle after the closing strobe": ["late after close"],
    "Record late by its stamp (unresolved or unsynced)": ["late unsynced", "late unresolved"],
    "Trigger skipped before synchronization": ["skip unsynced"],
    "Trigger skipped because its window is closed": ["skip closed"],
    "Trigger skipped for capacity": ["capacity skip"],
    "Trigger lost with the skip queue full": ["lost"],
    "Close schedule kept for the old values after a BCR": ["old-schedule closes"],
    "Served trigger open across a BCR raising LATENCY": ["served across a LATENCY raise"],
    "Two BCRs 20 crossings apart": ["close BCR pairs"],
    "Stamp resolved in an older epoch": ["older epoch"],
    "Calibration trigger and TRIG on one strobe": ["calibration with TRIG"],
    "CAL while a calibration trigger is armed": ["CAL ignored"],
    "Readback frame": ["readback frames"],
    "Every group out of entries": ["groups out of entries"],
    "Single-bit link error corrected in a walk": ["corrected events"],
    "Uncorrectable link error in a walk": ["uncorrectable walks", "truncated events"],
    "Uncorrectable link error in a free list": ["free-list errors"],
    "Link read discarded behind a free-list cut": ["reads behind a free-list cut"],
    "COUNTER_CLEAR while counters increment": ["clears while counting"],
    "READBACK refused with four frames queued": ["readbacks refused"],
    "Readback frame of every readable register": ["all registers read back"],
    "Monitor frames cycling through the counters": ["monitor frames"],
    "CAL on the strobe where the calibration trigger fires": ["CAL on firing strobe"],
    "ECR on the strobe where the calibration trigger fires": ["ECR on firing strobe"],
    "ECR directly before and after a TRIG": ["ECR next to TRIG"],
    "Configuration copy repaired, also on a BCR strobe": ["repairs on BCR"],
    "PRBS mode entered and left": ["PRBS exits"],
    "First block after a core reset": ["first blocks after reset"],
    "Late record taken in the cycle before a core reset": ["late before reset"],
    "Readback frame dropped at a register-file reset": ["frames dropped at a register-file reset"],
    "Held frame sent after a register-file reset": ["old frames after a register-file reset"],
    "Two frames held on a raw lane at a reset": ["two raw frames after a register-file reset"],
    "Event sent with the fine time": ["events with the fine time"],
    "Hit with fine time 0 or 255 sent": ["hits at fine time 0 or 255 sent"],
    "Event built with the gate": ["gated events"],
    "Hit on an edge of the gate": ["hits on a gate edge"],
    "Event with every hit gated": ["events with every hit gated"],
    "Gate reaching past the window": ["gates past the window"],
    "Skipped event with fine-time flags": ["skipped events with flags"],
    "Settings changed at a BCR with triggers in flight": ["settings changed with triggers in flight"],
}
plan = []
try:
    text = open("doc/test_plan.rst").read().split("\nCover points\n", 1)[1]
    rules = [number for number, line in enumerate(text.splitlines()) if line.startswith("=====")]
    rows = text.splitlines()[rules[1] + 1:rules[2]]
    width = text.splitlines()[rules[0]].index(" ")
    plan = [row[:width].strip() for row in rows if row[:width].strip()]
except (OSError, IndexError, ValueError):
    pass
item(bool(plan), f"cover point table of doc/test_plan.rst read ({len(plan)} points)")
for point in plan:
    names = plan_counters.get(point)
    if names is None:
        item(False, f"cover point '{point}': no counter assigned")
    elif not any(name in counters for name in names):
        item(False, f"cover point '{point}': counter '{' or '.join(names)}' not reported")
    else:
        hits = sum(counters.get(name, 0) for name in names)
        item(hits > 0, f"cover point '{point}': {hits} hits")

print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed else 0)
EOF
