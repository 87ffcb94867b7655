#!/usr/bin/env bash
# Model check of the list protocol

set -u

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)"
model_dir="${root}/dv/model"
build_dir="${root}/build/model"
time_limit=300
threads=2
passed=0
failed=0

# Check the tools
for tool in rumur cc timeout; do
  if ! command -v "${tool}" > /dev/null; then
    echo "model: ${tool} not found (install the rumur package)" >&2
    echo "0 passed, 1 failed"
    exit 1
  fi
done
mkdir -p "${build_dir}"

# Build one verifier from a model file
build() {
  local name="$1"
  local source="$2"
  rumur --quiet --threads "${threads}" --pack-state off \
    --output "${build_dir}/${name}.c" "${source}" &&
    cc -O2 -mcx16 -pthread -o "${build_dir}/${name}" "${build_dir}/${name}.c"
}

# Run one verifier and print its states and time
run() {
  local name="$1"
  local log="${build_dir}/${name}.log"
  local status
  local start
  start=$(date +%s)
  timeout "${time_limit}" "${build_dir}/${name}" > "${log}" 2>&1
  status=$?
  echo "model: ${name} exit ${status}, $(( $(date +%s) - start )) s wall," \
    "$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "${log}" | tail -n 1 | sed 's/^[[:space:]]*//')"
  if [ "${status}" -eq 124 ]; then
    echo "model: ${name} timed out after ${time_limit} s"
  fi
  return "${status}"
}

# Check a model that must find no error
check_clean() {
  local name="$1"
  local source="${2:-${model_dir}/${name}.m}"
  echo "model: checking ${name}"
  if ! build "${name}" "${source}"; then
    echo "model: FAIL ${name} (build)"
    failed=$((failed + 1))
    return
  fi
  if run "${name}" && grep -q 'No error found' "${build_dir}/${name}.log"; then
    echo "model: PASS ${name}"
    passed=$((passed + 1))
  else
    grep -A 2 'error trace for' "${build_dir}/${name}.log" | sed 's/^/model:   /'
    echo "model: FAIL ${name} (see ${build_dir#"${root}"/}/${name}.log)"
    failed=$((failed + 1))
  fi
}

# Check a model with one size changed that must find no error
check_size() {
  local name="$1"
  local base="$2"
  local constant="$3"
  local value="$4"
  local variant="${build_dir}/${name}.m"
  echo "model: setting ${constant} to ${value} for ${name}"
  sed "s/^  ${constant}: [0-9][0-9]*;/  ${constant}: ${value};/" \
    "${model_dir}/${base}.m" > "${variant}"
  if ! grep -q "^  ${constant}: ${value};" "${variant}"; then
    echo "model: FAIL ${name} (constant ${constant} not found)"
    failed=$((failed + 1))
    return
  fi
  check_clean "${name}" "${variant}"
}

# Check that a variant with a constant flipped finds its counterexample
check_counterexample() {
  local name="$1"
  local base="$2"
  local constant="$3"
  local expected="$4"
  local variant="${build_dir}/${name}.m"
  echo "model: checking ${name} (${constant} false, expects '${expected}')"
  sed "s/^  ${constant}: true;/  ${constant}: false;/" \
    "${model_dir}/${base}.m" > "${variant}"
  if cmp -s "${variant}" "${model_dir}/${base}.m"; then
    echo "model: FAIL ${name} (constant ${constant} not found)"
    failed=$((failed + 1))
    return
  fi
  if ! build "${name}" "${variant}"; then
    echo "model: FAIL ${name} (build)"
    failed=$((failed + 1))
    return
  fi
  run "${name}"
  if grep -A 2 'error trace for' "${build_dir}/${name}.log" | grep -q "${expected}"; then
    echo "model: PASS ${name} (counterexample found)"
    passed=$((passed + 1))
  else
    echo "model: FAIL ${name} (counterexample not found)"
    failed=$((failed + 1))
  fi
}

check_clean list_protocol
check_clean group_pipeline
check_size group_pipeline_pool3 group_pipeline POOL 3
check_counterexample list_protocol_tail_read list_protocol TAIL_JOINS_POOL "deadlock"
check_counterexample group_pipeline_tail_read group_pipeline TAIL_JOINS_POOL "deadlock"
check_counterexample group_pipeline_stale_slot group_pipeline FORWARD_RETIRED \
  "decided sublist does not match the appends"
check_counterexample group_pipeline_tail_follow group_pipeline READ_SPARES_TAIL \
  "prefetch reads the free-list tail"

echo "${passed} passed, ${failed} failed"
[ "${failed}" -eq 0 ]
