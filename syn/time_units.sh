#!/usr/bin/env bash
# =============================================================================
# time_units.sh : port delays and OpenSTA timing of every synthesized unit
# =============================================================================
# Usage: syn/time_units.sh BUILD_DIR UNITS_FILE JOBS
set -euo pipefail

build=$1
units_file=$2
jobs=$3
passes=6
units=$(awk '!/^#/ && NF { print $1 }' "$units_file")

run_sta() {
  local pass=$1
  echo "$units" | xargs -P "$jobs" -I{} sh -c \
    "SYN_BUILD=$build/{} SYN_LIB=$build/lib SYN_UNIT=dtm_{} SYN_PASS=$pass \
       sta -no_init -exit syn/sta_unit.tcl > $build/{}/sta_$pass.log 2>&1 || \
     { echo 'sta failed on {}'; exit 255; }"
  if grep -l "^Error" "$build"/*/sta_$pass.log; then
    echo "sta reported errors in the $pass pass" >&2
    exit 1
  fi
}

# Arrivals are carried from unit to unit until no input delay moves
rm -f "$build"/*/arrivals.txt "$build"/*/delays.sdc "$build"/*/timing.rpt "$build/settled"
for pass in $(seq 1 $passes); do
  syn/port_delays.py "$build" "$units_file"
  if [ -f "$build/settled" ]; then
    break
  fi
  if [ "$pass" -eq "$passes" ]; then
    echo "port delays did not settle after $passes passes" >&2
    exit 1
  fi
  run_sta arrival
done

run_sta final
for unit in $units; do
  if ! grep -q "^wns " "$build/$unit/timing.rpt"; then
    echo "no timing report for $unit" >&2
    exit 1
  fi
done

# rst_n may reach recovery and removal checks only
status=0
for unit in $units; do
  paths=$(awk '$1 == "reset_data_paths" { print $2 }' "$build/$unit/timing.rpt")
  if [ -z "$paths" ] || [ "$paths" -ne 0 ]; then
    echo "data paths from rst_n in $unit: ${paths:-not reported}" >&2
    status=1
  fi
done
exit $status
