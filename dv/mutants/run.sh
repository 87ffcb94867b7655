#!/usr/bin/env bash
# Mutant runner

set -u
cd "$(dirname "$0")/../.."

jobs=${MUTANT_JOBS:-$(($(nproc) / 2))}
units=""
table=dv/mutants/mutants.tsv

# Read the options
while [ $# -gt 0 ]; do
  case "$1" in
    --units) units=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --table) table=$2; shift 2 ;;
    *) echo "mutants: unknown option $1"; echo "0 passed, 1 failed"; exit 2 ;;
  esac
done
[ "$jobs" -ge 1 ] || jobs=1

# Check the table and the simulator
if [ ! -f "$table" ]; then
  echo "mutants: $table is missing"
  echo "0 passed, 1 failed"
  exit 1
fi
if ! command -v verilator > /dev/null; then
  echo "mutants: verilator is not on PATH"
  echo "0 passed, 1 failed"
  exit 1
fi

mkdir -p build/mutants

# Build every copy in its own folder, since a shared test build would mix the mutants
unset TGR_TEST_BUILD

# Prove the survivors marked equivalent
for proof in dv/mutants/equivalent/*.eqy; do
  [ -e "$proof" ] || continue
  name=$(basename "$proof" .eqy)
  echo "mutants: proving $name equivalent with eqy"
  rm -rf "build/mutants/eqy/$name"
  mkdir -p build/mutants/eqy
  if ! (cd build/mutants/eqy && eqy -f "../../../$proof" > "$name.log" 2>&1); then
    echo "mutants: equivalence proof of $name failed, log build/mutants/eqy/$name.log"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

echo "mutants: table $table, units '${units:-all}', $jobs jobs"
exec python3 dv/mutants/apply.py --table "$table" --units "$units" --jobs "$jobs"
