#!/usr/bin/env bash
# =============================================================================
# run_tests.sh
# Runs the top-level tests of one or more builds
# =============================================================================
#
# Usage: run_tests.sh BUILD BINARY [BUILD BINARY ...]
# TESTS selects tests by name (default all), JOBS runs that many at once.
# SEEDS runs every test once on each seed given, in place of its own seed.
# TIME_LIMIT stops a run after that many seconds and fails it as a hang.

set -u

root="$(cd "$(dirname "$0")/../.." && pwd)"
known_file="$root/dv/known_failures.txt"
jobs="${JOBS:-2}"
seeds="${SEEDS:-}"
time_limit="${TIME_LIMIT:-}"

# Known failures: a test name, optionally name@build, then the reason
is_known() {
  local test="$1" build="$2"
  [[ -f "$known_file" ]] || return 1
  grep -Eq "^(${test}|${test}@${build})[[:space:]]" "$known_file"
}

# Slowest tests first, so that none of them starts last and holds up the run
slowest=(fairness fair_swap papr_full papr fair_backpressure fair_drift
  fair_corners latency_all edge_cycles stats_windows)

# Every test of every build, on each seed
declare -a names logs builds binaries pids runseeds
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
  for seed in ${seeds:-""}; do
    for test in $list; do
      names+=("$test")
      builds+=("$build")
      binaries+=("$binary")
      runseeds+=("$seed")
      logs+=("$logdir/$test${seed:+-$seed}.log")
    done
  done
done

# Launch order, seed by seed
order=()
for seed in ${seeds:-""}; do
  for slow in "${slowest[@]}"; do
    for index in "${!names[@]}"; do
      [[ ${runseeds[$index]} == "$seed" && ${names[$index]} == "$slow" ]] && order+=("$index")
    done
  done
  for index in "${!names[@]}"; do
    [[ ${runseeds[$index]} == "$seed" ]] || continue
    [[ " ${slowest[*]} " == *" ${names[$index]} "* ]] || order+=("$index")
  done
done

# At most $jobs at once
for index in "${order[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  command=("${binaries[$index]}" "+test=${names[$index]}")
  [[ -n ${runseeds[$index]} ]] && command+=("+seed=${runseeds[$index]}")
  [[ -n $time_limit ]] && command=(timeout -k 10 "$time_limit" "${command[@]}")
  # The exit status goes to a file, because bash can forget the status of a
  # job that wait -n has already reaped, and a later wait then reports 127
  status_file="${logs[$index]%.log}.status"
  rm -f "$status_file"
  { "${command[@]}" > "${logs[$index]}" 2>&1; echo $? > "$status_file"; } &
  pids[$index]=$!
done

# Verdicts in list order
passed=0
failed=0
known=0
for index in "${!names[@]}"; do
  wait "${pids[$index]}" 2> /dev/null
  status=$(cat "${logs[$index]%.log}.status" 2> /dev/null || echo 1)
  test="${names[$index]}"
  build="${builds[$index]}"
  log="${logs[$index]}"
  run="$build${runseeds[$index]:+, seed ${runseeds[$index]}}"
  if [[ $status -eq 0 ]] && grep -q "^PASS $test\$" "$log"; then
    echo "PASS $test ($run)"
    passed=$((passed + 1))
  elif is_known "$test" "$build"; then
    echo "KNOWN-FAIL $test ($run)"
    known=$((known + 1))
  else
    echo "FAIL $test ($run), log $log"
    [[ -n $time_limit && ($status -eq 124 || $status -eq 137) ]] &&
      echo "    stopped after $time_limit s"
    grep -E '^  |%Error' "$log" | tail -n 4 | sed -E 's/^ */    /'
    failed=$((failed + 1))
  fi
done

if [[ $known -gt 0 ]]; then
  echo "$known known failures"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
