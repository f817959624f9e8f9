#!/usr/bin/env bash
# =============================================================================
# run_tests.sh
# Runs the DPD top-level tests of one or more builds
# =============================================================================
#
# Usage: run_tests.sh BUILD BINARY [BUILD BINARY ...]
# TESTS selects tests by name (default all), JOBS runs that many at once.
# SEEDS runs every test once on each seed given, in place of its own seed.
# TIME_LIMIT stops a run after that many seconds and fails it as a hang.

set -u

root="$(cd "$(dirname "$0")/../../.." && pwd)"
known_file="$root/dv/dpd/known_failures.txt"
jobs="${JOBS:-2}"
seeds="${SEEDS:-}"
time_limit="${TIME_LIMIT:-}"

# Known failures: a test name, optionally name@build, the targets that it may
# miss separated by commas, then the reason
known_targets() {
  local test="$1" build="$2"
  [[ -f "$known_file" ]] || return 0
  awk -v test="$test" -v build="$build" \
    '$1 == test || $1 == test "@" build { gsub(",", " ", $2); print $2 }' "$known_file"
}

# A failed run is a known failure only when its log reads as a finished test
# whose every failed check is a target miss that the list allows. Anything
# else, including a line that does not parse, leaves it a failure, so a
# listed test cannot hide a mismatch, an assertion, a stop or a crash.
reason=""
known_failure() {
  local test="$1" build="$2" status="$3" log="$4"
  local allowed missed target unparsed
  allowed=" $(known_targets "$test" "$build" | tr '\n' ' ') "
  if [[ -z ${allowed// /} ]]; then
    reason="not a known failure"
    return 1
  fi
  if [[ $status -ne 1 ]]; then
    reason="exit status $status"
    return 1
  fi
  if ! head -n 1 "$log" | grep -Eq "^TEST $test build $build seed [0-9]+\$"; then
    reason="no TEST line"
    return 1
  fi
  if [[ "$(tail -n 1 "$log")" != "FAIL $test" ]]; then
    reason="no verdict line"
    return 1
  fi

  # Notes are indented by two spaces, misses name their target
  unparsed="$(sed '1d;$d' "$log" | grep -Ev '^(  [^ ]|MISS [a-z_]+ )' | head -n 1)"
  if [[ -n $unparsed ]]; then
    reason="unexpected line: $unparsed"
    return 1
  fi
  missed="$(sed -n 's/^MISS \([a-z_]*\) .*/\1/p' "$log" | sort -u)"
  if [[ -z $missed ]]; then
    reason="failed without a target miss"
    return 1
  fi
  for target in $missed; do
    if [[ $allowed != *" $target "* ]]; then
      reason="target $target is not listed for this test"
      return 1
    fi
  done
}

# Slowest tests first, so that none of them starts last and holds up the run
slowest=(loop_two_carriers loop_one_carrier align_accuracy accuracy random_tables
  backpressure)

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
  if [[ $status -eq 0 ]] && grep -q "^PASS $test\$" "$log" &&
    ! grep -Eq '^(MISS|ERROR) |%Error' "$log"; then
    echo "PASS $test ($run)"
    passed=$((passed + 1))
  elif known_failure "$test" "$build" "$status" "$log"; then
    echo "KNOWN-FAIL $test ($run)"
    grep '^MISS ' "$log" | sed 's/^/    /'
    known=$((known + 1))
  else
    echo "FAIL $test ($run), log $log"
    [[ $reason == "not a known failure" ]] || echo "    known failure refused: $reason"
    [[ -n $time_limit && ($status -eq 124 || $status -eq 137) ]] &&
      echo "    stopped after $time_limit s"
    grep -E '^(ERROR|MISS) |%Error' "$log" | tail -n 4 | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done

if [[ $known -gt 0 ]]; then
  echo "$known known failures"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
