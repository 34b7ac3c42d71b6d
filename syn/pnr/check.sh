#!/usr/bin/env bash
# =============================================================================
# check.sh : pass or fail one unit from its flow reports
# =============================================================================
# Usage: check.sh WORK_HOME UNIT_NICKNAME
#
# Every figure is read from a report of the run. A missing report or section,
# or a value that is not a number, fails the unit and is printed as MISSING or
# as found, never as zero.

set -u

work=$1
unit=$2
logs=$work/logs/asap7/$unit/base
reports=$work/reports/asap7/$unit/base
results=$work/results/asap7/$unit/base
status=0

fail() {
  echo "FAIL $unit: $*"
  status=1
}

is_number() {
  [[ $1 =~ ^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$ ]]
}

# Set variable NAME from the last line of FILE matching PATTERN, field COLUMN
read_field() {
  local name=$1 file=$2 pattern=$3 column=$4 value
  printf -v "$name" MISSING
  if [[ ! -f $file ]]; then
    fail "missing $file"
    return
  fi
  value=$(awk -v pattern="$pattern" -v column="$column" \
    '$0 ~ pattern { value = $column } END { print value }' "$file")
  value=${value%,}
  if [[ -z $value ]]; then
    fail "no '$pattern' in $file"
    return
  fi
  printf -v "$name" '%s' "$value"
  is_number "$value" || fail "'$value' for '$pattern' in $file is not a number"
}

# -----------------------------------------------------------------------------
# Stages, run time and peak memory
# -----------------------------------------------------------------------------
# A stage has finished when its result database exists. Run time is the sum
# of the elapsed times of every stage log, peak memory the largest of them.
# The signoff script runs outside the stage timer and is not counted.

stages="1_synth 2_1_floorplan 2_2_floorplan_macro 2_3_floorplan_tapcell
        2_4_floorplan_pdn 3_1_place_gp_skip_io 3_2_place_iop 3_3_place_gp
        3_4_place_resized 3_5_place_dp 4_1_cts 5_1_grt 5_2_route 5_3_fillcell
        6_1_fill 6_report"

last_stage=none
for stage in $stages; do
  database=$results/$stage.odb
  [[ $stage == 6_report ]] && database=$results/6_final.odb
  if [[ -f $database && -f $logs/$stage.log ]]; then
    last_stage=$stage
  else
    break
  fi
done

seconds=MISSING
peak_mb=MISSING
stage_logs=$(ls "$logs"/[0-9]*.log 2>/dev/null)
if [[ -n $stage_logs ]]; then
  for log in $stage_logs; do
    grep -q "^Elapsed time:.*Peak memory: [0-9]*KB" "$log" ||
      fail "no elapsed time and peak memory in $log"
  done
  seconds=$(grep -h "^Elapsed time:" $stage_logs |
    awk '{ time = $3; sub(/\[.*/, "", time); count = split(time, part, ":");
           total += part[count] + 60 * part[count - 1] + (count > 2 ? 3600 * part[count - 2] : 0) }
         END { printf "%d\n", total }')
  peak_mb=$(grep -h -o "Peak memory: [0-9]*KB" $stage_logs |
    awk '{ kb = $3 + 0; if (kb > peak) peak = kb } END { printf "%d\n", peak / 1024 }')
else
  fail "no logs in $logs"
fi

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

read_field cells "$reports/synth_stat.txt" "^ +[0-9]+ +[0-9.E+]+ +cells$" 1

# -----------------------------------------------------------------------------
# Unfinished run: figures of the last finished stage
# -----------------------------------------------------------------------------
# Slack in the stage metrics is the worse of the two corners.

if [[ $last_stage != 6_report ]]; then
  fail "flow not finished, last finished stage $last_stage"
  if [[ $last_stage != none ]]; then
    json=$logs/$last_stage.json
    stage_instances=none
    stage_area=none
    stage_setup=none
    stage_hold=none
    if grep -q '__design__instance__count"' "$json" 2>/dev/null; then
      read_field stage_instances "$json" '__design__instance__count"' 2
      read_field stage_area "$json" '__design__die__area"' 2
    fi
    if grep -q '__timing__setup__ws"' "$json" 2>/dev/null; then
      read_field stage_setup "$json" '__timing__setup__ws"' 2
      read_field stage_hold "$json" '__timing__hold__ws"' 2
    fi
    echo "$unit: cells=$cells last_stage=$last_stage instances=$stage_instances" \
      "die_um2=$stage_area setup.worse=$stage_setup hold.worse=$stage_hold" \
      "runtime_s=$seconds peak_mb=$peak_mb"
  else
    echo "$unit: cells=$cells last_stage=none runtime_s=$seconds peak_mb=$peak_mb"
  fi
  exit 1
fi

# -----------------------------------------------------------------------------
# Routing, DRC and area of the finished run
# -----------------------------------------------------------------------------

signoff=$reports/dtm_signoff.rpt
read_field drc "$logs/5_2_route.json" '"detailedroute__route__drc_errors"' 2
read_field nets "$signoff" "^nets " 2
read_field unrouted "$signoff" "^unrouted " 2
read_field macros "$signoff" "^macros " 2
read_field die_area "$signoff" "^die area " 3
read_field utilization "$signoff" "^utilization " 2

[[ $drc == 0 ]] || fail "router DRC violations: $drc"
[[ $unrouted == 0 ]] || fail "unrouted nets: $unrouted"

# The synthesized macros must all be in the routed block
synth_macros=$(awk '$3 ~ /^fakeregfile_/ { count += $1 } END { print count + 0 }' \
  "$reports/synth_stat.txt" 2>/dev/null)
[[ $macros == "$synth_macros" ]] ||
  fail "$macros macros placed, $synth_macros synthesized"

# -----------------------------------------------------------------------------
# Slack at both corners
# -----------------------------------------------------------------------------

summary=""
for corner in WC BC; do
  for check in setup hold; do
    read_field slack "$signoff" "^$check $corner worst slack" 5
    summary+=" $check.$corner=$slack"
    if is_number "$slack" && awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
      fail "$check slack at $corner: $slack"
    fi
  done
done

echo "$unit: cells=$cells macros=$macros die_um2=$die_area util=$utilization" \
  "nets=$nets unrouted=$unrouted drc=$drc$summary runtime_s=$seconds peak_mb=$peak_mb"
if [[ $status == 0 ]]; then
  echo "PASS $unit"
fi
exit $status
