#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : run every proof and summarize
# =============================================================================
# Usage: run_formal.sh BUILD_DIR JOBS
# A proof passes only when SymbiYosys reports PASS. A failure, an error, an
# undecided result or the time limit fails the run.
set -u
mkdir -p "$1"
build=$(cd "$1" && pwd)
jobs=${2:-4}
limit=${FORMAL_TIME_LIMIT:-540}
here=$(cd "$(dirname "$0")" && pwd)

command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }

run_one() {
  local sby=$1
  local unit
  unit=$(basename "$sby" .sby)
  local start=$SECONDS
  (cd "$(dirname "$sby")" && timeout "$limit" sby -f -d "$build/$unit" "$(basename "$sby")") \
    >"$build/$unit.log" 2>&1
  local code=$?
  local status
  status=$(cat "$build/$unit/status" 2>/dev/null | awk '{print $1}')
  local mode depth
  mode=$(awk '$1 == "mode" {print $2}' "$sby")
  depth=$(awk '$1 == "depth" {print $2}' "$sby")
  local scope="unbounded"
  [ "$mode" = bmc ] && scope="bounded, depth ${depth:-20}"
  [ "$mode" = cover ] && scope="every cover reached, depth ${depth:-20} at most"
  if [ $code -eq 0 ] && [ "$status" = PASS ]; then
    echo "pass $unit $((SECONDS - start))s ($scope)"
  else
    echo "FAIL $unit $((SECONDS - start))s (${status:-no status}, exit $code, log $build/$unit.log)"
  fi
}
export -f run_one
export build limit

results=$(ls "$here"/*/*.sby | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {})
echo "$results" | sort -k2
[ -n "$results" ] && ! echo "$results" | grep -q '^FAIL'
