#!/usr/bin/env bash
# =============================================================================
# run_tests.sh
# Runs the top-level tests of one or more builds
# =============================================================================
#
# Usage: run_tests.sh BUILD BINARY [BUILD BINARY ...]
# TESTS selects tests by name (default all), JOBS runs that many at once.

set -u

root="$(cd "$(dirname "$0")/../.." && pwd)"
known_file="$root/dv/known_failures.txt"
jobs="${JOBS:-2}"

# Known failures: a test name, optionally name@build, then the reason
is_known() {
  local test="$1" build="$2"
  [[ -f "$known_file" ]] || return 1
  grep -Eq "^(${test}|${test}@${build})[[:space:]]" "$known_file"
}

# Slowest tests first, so that none of them starts last and holds up the run
slowest=(fairness fair_swap papr_full papr fair_backpressure fair_drift
  fair_corners latency_all edge_cycles stats_windows)

# Every test of every build
declare -a names logs builds binaries pids
while [[ $# -ge 2 ]]; do
  build="$1"
  binary="$2"
  shift 2
  if [[ ! -x "$binary" ]]; then
    echo "missing testbench $binary"
    exit 1
  fi
  list="${TESTS:-$("$binary" +list)}"
  logdir="$(dirname "$binary")/logs"
  mkdir -p "$logdir"
  for test in $list; do
    names+=("$test")
    builds+=("$build")
    binaries+=("$binary")
    logs+=("$logdir/$test.log")
  done
done

# Launch order
order=()
for slow in "${slowest[@]}"; do
  for index in "${!names[@]}"; do
    [[ ${names[$index]} == "$slow" ]] && order+=("$index")
  done
done
for index in "${!names[@]}"; do
  [[ " ${slowest[*]} " == *" ${names[$index]} "* ]] || order+=("$index")
done

# At most $jobs at once
for index in "${order[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  "${binaries[$index]}" "+test=${names[$index]}" > "${logs[$index]}" 2>&1 &
  pids[$index]=$!
done

# Verdicts in list order
passed=0
failed=0
known=0
for index in "${!names[@]}"; do
  wait "${pids[$index]}"
  status=$?
  test="${names[$index]}"
  build="${builds[$index]}"
  log="${logs[$index]}"
  if [[ $status -eq 0 ]] && grep -q "^PASS $test\$" "$log"; then
    echo "PASS $test ($build)"
    passed=$((passed + 1))
  elif is_known "$test" "$build"; then
    echo "KNOWN-FAIL $test ($build)"
    known=$((known + 1))
  else
    echo "FAIL $test ($build), log $log"
    grep -E '^  |%Error' "$log" | tail -n 4 | sed -E 's/^ */    /'
    failed=$((failed + 1))
  fi
done

if [[ $known -gt 0 ]]; then
  echo "$known known failures"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
