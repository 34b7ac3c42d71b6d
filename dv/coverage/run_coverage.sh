#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh : run the coverage builds and check the figures
# =============================================================================
# Usage: run_coverage.sh LIST COV_BUILD JOBS
set -u
list=$1
build=$2
jobs=${3:-4}
data=$build/data
here=$(dirname "$0")

rm -rf "$data"
mkdir -p "$data"

# Entries of the unit and reduced-build binaries, each with its own data file
grep -v '^\s*#' "$list" | grep -v '^\s*$' |
  awk -v data="$data" '$2 ~ /^(unit_[a-z_]+\/Vtb|tb_reduced\/Vdtm_tb)$/ {
    print $0, "+verilator+coverage+file+" data "/" $1 ".dat" }' >"$build/tests.list"

if [ ! -s "$build/tests.list" ]; then
  echo "coverage: no test list entries for the coverage builds"
  exit 1
fi

start=$SECONDS
"$here/../run_tests.sh" "$build/tests.list" "$build" "$jobs"
tests_ok=$?
echo "coverage runs took $((SECONDS - start))s"

runs=$(wc -l <"$build/tests.list")
files=$(find "$data" -name '*.dat' | wc -l)
if [ "$files" -ne "$runs" ]; then
  echo "coverage: $runs runs wrote $files data files"
  exit 1
fi

verilator_coverage --write "$build/merged.dat" "$data"/*.dat || exit 1
verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" || exit 1

python3 "$here/coverage_report.py" \
  --info "$build/merged.info" \
  --data "$build/merged.dat" \
  --exclusions "$here/exclusions.list" \
  --cover-points "$here/cover_points.list" \
  --limit 90 | tee "$build/report.txt"
report_ok=${PIPESTATUS[0]}

[ "$tests_ok" -eq 0 ] && [ "$report_ok" -eq 0 ]
