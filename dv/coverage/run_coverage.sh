#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh : merge the coverage of a test run and check the figures
# =============================================================================
# Usage: run_coverage.sh LIST BUILD_DIR
# Every entry of the unit and reduced-build testbenches must have written its
# data file during make test. A run that stops on a failure writes none, so a
# test of dv/known_failures.list without data is named and left out.
set -u
list=$1
build=$2
data=$build/coverage_$(basename "$list" .list)
here=$(dirname "$0")

mapfile -t names < <(grep -v '^\s*#' "$list" | grep -v '^\s*$' |
  awk '$2 ~ /^(unit_[a-z_]+\/Vtb|tb_reduced\/Vdtm_tb)$/ { print $1 }')
if [ ${#names[@]} -eq 0 ]; then
  echo "coverage: no test list entries for the coverage builds"
  exit 1
fi

known=$(grep -v '^\s*#' dv/known_failures.list 2>/dev/null | awk '{print $1}')
missing=0
files=()
for name in "${names[@]}"; do
  if [ -s "$data/$name.dat" ]; then
    files+=("$data/$name.dat")
  elif echo "$known" | grep -qx "$name"; then
    echo "coverage: no data from $name, a known failure, left out"
  else
    echo "coverage: no data from $name"
    missing=$((missing + 1))
  fi
done
[ "$missing" -eq 0 ] || exit 1
verilator_coverage --write "$build/merged.dat" "${files[@]}" || exit 1
verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" || exit 1

python3 "$here/coverage_report.py" \
  --info "$build/merged.info" \
  --data "$build/merged.dat" \
  --exclusions "$here/exclusions.list" \
  --cover-points "$here/cover_points.list" \
  --limit 90 | tee "$build/report.txt"
exit "${PIPESTATUS[0]}"
