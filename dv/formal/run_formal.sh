#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : run every proof and summarize
# =============================================================================
# Usage: [FORMAL_UNITS="qm_slice ..."] run_formal.sh BUILD_DIR JOBS
# A proof passes only when SymbiYosys reports PASS within its CPU limit. A
# failure, an error, an undecided result or an exceeded limit fails the run.
#
# The limit counts the CPU seconds of all processes of one proof, not wall
# time, so that load or a 2-core machine cannot fail a correct proof. Every
# process also runs under ulimit -t to stop a runaway solver early, and the
# wall-clock guard only catches a hung run.
set -u
mkdir -p "$1"
build=$(cd "$1" && pwd)
jobs=${2:-4}
cpu_limit=${FORMAL_CPU_LIMIT:-900}
wall_limit=${FORMAL_WALL_LIMIT:-$((cpu_limit * 10))}
here=$(cd "$(dirname "$0")" && pwd)

command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }

run_one() {
  local sby=$1
  local unit
  unit=$(basename "$sby" .sby)
  rm -f "$build/$unit.cpu"

  # Bash reports the CPU of the waited-for process tree
  local TIMEFORMAT="%U %S %R"
  {
    time bash -c 'exec >"$1" 2>&1
      ulimit -t "$2"
      cd "$3" && exec timeout "$4" sby -f -d "$5" "$6"' _ \
      "$build/$unit.log" "$cpu_limit" "$(dirname "$sby")" "$wall_limit" \
      "$build/$unit" "$(basename "$sby")"
  } 2>"$build/$unit.cpu"
  local code=$?

  local user system wall cpu
  read -r user system wall <"$build/$unit.cpu" 2>/dev/null
  cpu=$(awk -v u="${user:-}" -v s="${system:-}" 'BEGIN {
    if (u == "" || s == "") print "unknown"; else printf "%.0f", u + s }')
  local status
  status=$(awk '{print $1}' "$build/$unit/status" 2>/dev/null)
  local mode depth
  mode=$(awk '$1 == "mode" {print $2}' "$sby")
  depth=$(awk '$1 == "depth" {print $2}' "$sby")
  local scope="unbounded"
  [ "$mode" = bmc ] && scope="bounded, depth ${depth:-20}"
  [ "$mode" = cover ] && scope="every cover reached, depth ${depth:-20} at most"

  local times="${cpu} s CPU, ${wall%.*} s wall"
  if [ "$cpu" = unknown ]; then
    echo "FAIL $unit (CPU time not measured, exit $code, log $build/$unit.log)"
  elif [ "$cpu" -ge "$cpu_limit" ]; then
    echo "FAIL $unit $times (CPU limit of $cpu_limit s, ${status:-no status}, log $build/$unit.log)"
  elif [ $code -eq 0 ] && [ "$status" = PASS ]; then
    echo "pass $unit $times ($scope)"
  else
    echo "FAIL $unit $times (${status:-no status}, exit $code, log $build/$unit.log)"
  fi
}
export -f run_one
export build cpu_limit wall_limit

# FORMAL_UNITS names the harness folders to run, all of them when unset
sby_files=()
for folder in "$here"/*/; do
  unit=$(basename "$folder")
  if [ -z "${FORMAL_UNITS:-}" ] || [[ " $FORMAL_UNITS " == *" $unit "* ]]; then
    sby_files+=("$folder"*.sby)
  fi
done
[ ${#sby_files[@]} -gt 0 ] || { echo "formal: no proof in ${FORMAL_UNITS:-$here}"; exit 1; }

results=$(printf '%s\n' "${sby_files[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {})
echo "$results" | sort -k2
total=$(echo "$results" | awk '$5 == "CPU," {cpu += $3} END {print cpu + 0}')
echo "formal: $total s CPU in all proofs, limit $cpu_limit s per proof"
[ -n "$results" ] && ! echo "$results" | grep -q '^FAIL'
