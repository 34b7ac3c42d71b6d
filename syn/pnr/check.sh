#!/usr/bin/env bash
# =============================================================================
# check.sh : pass or fail one unit from its flow reports
# =============================================================================
# Usage: check.sh WORK_HOME UNIT_NICKNAME

set -u

work=$1
unit=$2
logs=$work/logs/asap7/$unit/base
reports=$work/reports/asap7/$unit/base
status=0

fail() {
  echo "FAIL $unit: $*"
  status=1
}

# Read one field, fail when the file or the line is missing
field() {
  local file=$1 pattern=$2 column=$3 value
  if [[ ! -f $file ]]; then
    fail "missing $file" >&2
    echo MISSING
    return
  fi
  value=$(awk -v pattern="$pattern" -v column="$column" \
    '$0 ~ pattern { value = $column } END { if (value != "") print value }' "$file")
  if [[ -z $value ]]; then
    fail "no '$pattern' in $file" >&2
    echo MISSING
    return
  fi
  echo "$value"
}

# -----------------------------------------------------------------------------
# Synthesis, area and run time
# -----------------------------------------------------------------------------

cells=$(field "$reports/synth_stat.txt" "^ +[0-9]+ +[0-9.E+]+ +cells$" 1)
macros=$(awk '/fakeregfile/ { count += $1 } END { print count + 0 }' "$reports/synth_stat.txt" 2>/dev/null)
area=$(field "$logs/6_report.log" "^Design area" 3)
utilization=$(field "$logs/6_report.log" "^Design area" 5)

if ls "$logs"/*.log >/dev/null 2>&1; then
  seconds=$(grep -h "^Elapsed time:" "$logs"/*.log |
    awk '{ time = $3; sub(/\[.*/, "", time); count = split(time, part, ":");
           total += part[count] + 60 * part[count - 1] + (count > 2 ? 3600 * part[count - 2] : 0) }
         END { printf "%d\n", total }')
else
  fail "no logs in $logs"
  seconds=0
fi

# -----------------------------------------------------------------------------
# Routing and DRC
# -----------------------------------------------------------------------------

drc=$(field "$logs/5_2_route.json" '"detailedroute__route__drc_errors"' 2)
drc=${drc%,}
nets=$(field "$reports/dtm_signoff.rpt" "^nets " 2)
unrouted=$(field "$reports/dtm_signoff.rpt" "^unrouted " 2)

[[ $drc == 0 ]] || fail "router DRC violations: $drc"
[[ $unrouted == 0 ]] || fail "unrouted nets: $unrouted"

# -----------------------------------------------------------------------------
# Slack at both corners
# -----------------------------------------------------------------------------

summary=""
for corner in WC BC; do
  for check in setup hold; do
    slack=$(field "$reports/dtm_signoff.rpt" "^$check $corner worst slack" 5)
    summary+=" $check.$corner=$slack"
    if [[ $slack == MISSING ]] || awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
      fail "$check slack at $corner: $slack"
    fi
  done
done

echo "$unit: cells=$cells macros=$macros area_um2=$area util=$utilization" \
  "nets=$nets unrouted=$unrouted drc=$drc$summary runtime_s=$seconds"
if [[ $status == 0 ]]; then
  echo "PASS $unit"
fi
exit $status
