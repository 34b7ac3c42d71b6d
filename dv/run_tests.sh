#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run the listed simulations in parallel and summarize
# =============================================================================
# Usage: run_tests.sh LIST BUILD_DIR JOBS
# A list line is: <name> <binary under BUILD_DIR> +test=<test> [plusargs...]
# A run passes when it exits 0 and prints "TEST <test> PASS". Runs named in
# dv/known_failures.list are run and reported, but do not fail the run. Each
# list keeps its own results, named after the list file (tests for
# dv/tests.list), so one list never overwrites those of another. A testbench
# built with coverage writes its data to BUILD_DIR/coverage_LIST/NAME.dat.
#
# Entries start in list order, and the list keeps the longest runs first, so
# the last runs to finish are short ones. Each result line gives the wall and
# CPU seconds of its run, and BUILD_DIR/logs/times_LIST.txt collects them.
#
# A run is stopped after TEST_CPU_LIMIT seconds of CPU time, so a slow or
# crowded machine does not fail a run that would pass. The wall-clock limit
# is only a backstop for a run that hangs without using the CPU.
set -u
list=$1
build=$2
jobs=${3:-4}
cpu_limit=${TEST_CPU_LIMIT:-1500}
wall_limit=${TEST_WALL_LIMIT:-$((10 * cpu_limit))}
suite=$(basename "$list" .list)
logs=$build/logs
coverage=$build/coverage_$suite
times=$logs/times_$suite.txt
limit=$(cd "$(dirname "$0")" && pwd)/cpu_limit.sh
rm -rf "$coverage"
mkdir -p "$logs" "$coverage"

run_one() {
  local name=$1 binary=$2
  shift 2
  local log=$logs/$name.log
  local start=$SECONDS
  local test code cpu
  test=$(printf '%s\n' "$@" | sed -n 's/^+test=//p')
  # User plus system time of the run, from the shell's own timer
  local TIMEFORMAT='%U %S'
  cpu=$({ time "$limit" "$cpu_limit" "$wall_limit" "$build/$binary" "$@" \
    +verilator+rand+reset+2 "+verilator+coverage+file+$coverage/$name.dat" >"$log" 2>&1; } 2>&1
    echo "$?")
  code=$(tail -n 1 <<<"$cpu")
  cpu=$(head -n 1 <<<"$cpu" | awk '{ printf "%d", $1 + $2 + 0.5 }')

  local reason="exit $code"
  case $code in
    124) reason="wall-clock limit of ${wall_limit} s" ;;
    152) reason="CPU limit of ${cpu_limit} s" ;;
  esac
  if [ "$code" -eq 0 ] && grep -q "^TEST ${test:-$name} PASS" "$log"; then
    echo "pass $name $((SECONDS - start))s cpu ${cpu}s"
  else
    echo "FAIL $name $((SECONDS - start))s cpu ${cpu}s ($reason, log $log)"
  fi
}
export -f run_one
export logs build coverage limit cpu_limit wall_limit

results=$(grep -v '^\s*#' "$list" | grep -v '^\s*$' |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _)
echo "$results" | sort -k2
awk '{ sub(/s$/, "", $3); sub(/s$/, "", $5); print $2, $3, $5 }' <<<"$results" |
  sort -k3,3nr >"$times"

known=$(grep -v '^\s*#' dv/known_failures.list 2>/dev/null | awk '{print $1}')
passed=0
failed=0
expected=0
while read -r status name _; do
  [ -n "$name" ] || continue
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
  elif echo "$known" | grep -qx "$name"; then
    expected=$((expected + 1))
    echo "known failure, listed in the README: $name"
  else
    failed=$((failed + 1))
  fi
done <<<"$results"

echo "known failures: $expected"
echo "tests: $passed passed, $failed failed"
[ $passed -gt 0 ] && [ $failed -eq 0 ]
