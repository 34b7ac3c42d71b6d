#!/usr/bin/env bash
# =============================================================================
# check.sh : layout results of every unit in one table
# =============================================================================
# Usage: check.sh WORK_HOME UNIT...
#
# Every figure is read from a report of the run. A missing report or section,
# or a value that is not a number, fails the unit and is printed as MISSING or
# as found, never as zero. A unit without logs is shown as not run and fails.
# A unit laid out as partitions (<block>_main and <block>_*) gets a row of
# its own after them, which passes only when every partition passes.

set -u

work=$1
shift
units=("$@")
status=0
failures=()

is_number() {
  [[ $1 =~ ^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$ ]]
}

fail() {
  failures+=("FAIL $unit: $*")
  result=FAIL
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

# One decimal for a number, anything else as found
decimal() {
  if is_number "$1"; then
    printf '%.1f' "$1"
  else
    printf '%s' "$1"
  fi
}

negative() {
  is_number "$1" && awk -v value="$1" 'BEGIN { exit !(value < 0) }'
}

# -----------------------------------------------------------------------------
# Stages
# -----------------------------------------------------------------------------
# A stage has finished when its result database and its log exist. A stage
# that was stopped leaves only its temporary log.

stages="1_synth 2_1_floorplan 2_2_floorplan_macro 2_3_floorplan_tapcell
        2_4_floorplan_pdn 3_1_place_gp_skip_io 3_2_place_iop 3_3_place_gp
        3_4_place_resized 3_5_place_dp 4_1_cts 5_1_grt 5_2_route 5_3_fillcell
        6_1_fill 6_report"

last_finished() {
  local stage database
  last_stage=none
  for stage in $stages; do
    database=$results/$stage.odb
    [[ $stage == 6_report ]] && database=$results/6_final.odb
    [[ -f $database && -f $logs/$stage.log ]] || break
    last_stage=$stage
  done
}

# -----------------------------------------------------------------------------
# Run time and peak memory
# -----------------------------------------------------------------------------
# Run time is the sum of the elapsed times of the stage logs, peak memory the
# largest of them. A stage that failed or was killed keeps its log and is
# counted, but one still running has only its temporary log and is not. The
# signoff script is not counted.

usage() {
  local log stage_logs
  seconds=MISSING
  peak_mb=MISSING
  stage_logs=$(ls "$logs"/[0-9]*.log 2>/dev/null | grep -v '\.tmp\.log$')
  if [[ -z $stage_logs ]]; then
    fail "no stage logs in $logs"
    return
  fi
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
}

# -----------------------------------------------------------------------------
# Finished run
# -----------------------------------------------------------------------------

finished_figures() {
  local signoff=$reports/dtm_signoff.rpt corner check slack nets unrouted placed

  read_field drc "$logs/5_2_route.json" '"detailedroute__route__drc_errors"' 2
  read_field nets "$signoff" "^nets " 2
  read_field unrouted "$signoff" "^unrouted " 2
  read_field placed "$signoff" "^macros " 2
  read_field die_area "$signoff" "^die area " 3

  [[ $drc == 0 ]] || fail "router DRC violations: $drc"
  [[ $unrouted == 0 ]] || fail "unrouted nets: $unrouted of $nets"
  [[ $placed == "$macros" ]] || fail "$placed macros placed, $macros synthesized"

  for corner in WC BC; do
    for check in setup hold; do
      read_field slack "$signoff" "^$check $corner worst slack" 5
      printf -v "${check}_$corner" '%s' "$slack"
      negative "$slack" && fail "$check slack at $corner: $slack"
    done
  done
}

# -----------------------------------------------------------------------------
# Unfinished run
# -----------------------------------------------------------------------------
# Not every stage reports area and timing, so each is taken from the latest
# finished stage that does. The stage metrics give the worse of the two
# corners only, and that value is printed in the WC column and marked.

latest_json() {
  local pattern=$1 stage json
  found=none
  for stage in $stages; do
    json=$logs/$stage.json
    grep -q "$pattern" "$json" 2>/dev/null && found=$json
    [[ $stage == "$last_stage" ]] && break
  done
}

unfinished_figures() {
  local slack
  fail "flow not finished, last finished stage $last_stage"
  [[ $last_stage == none ]] && return
  latest_json '__design__die__area"'
  if [[ $found != none ]]; then
    read_field die_area "$found" '__design__die__area"' 2
  fi
  latest_json '__timing__setup__ws"'
  if [[ $found != none ]]; then
    read_field slack "$found" '__timing__setup__ws"' 2
    setup_WC="$(decimal "$slack")*"
    read_field slack "$found" '__timing__hold__ws"' 2
    hold_WC="$(decimal "$slack")*"
  fi
}

# -----------------------------------------------------------------------------
# Partitioned units
# -----------------------------------------------------------------------------
# A unit's row sums the cells, macros, die area, violations and run time of its
# partitions, each laid out once, and takes the least advanced last stage, the
# worst slack and the largest peak memory. A value that a partition lacks
# leaves the sum or minimum marked with ?.

declare -A row

stage_rank() {
  local stage rank=0
  if [[ $1 == - ]]; then
    echo -1
    return
  fi
  for stage in none $stages; do
    [[ $stage == "$1" ]] && break
    rank=$((rank + 1))
  done
  echo $rank
}

combine() {
  local how=$1 total= corner= missing= value
  shift
  for value in "$@"; do
    [[ $value == *'*' ]] && corner='*'
    value=${value%'*'}
    if ! is_number "$value"; then
      missing='?'
      continue
    fi
    if [[ -z $total ]]; then
      total=$value
    else
      total=$(awk -v how="$how" -v a="$total" -v b="$value" \
        'BEGIN { print (how == "sum") ? a + b : (how == "min") ? (b < a ? b : a) : (b > a ? b : a) }')
    fi
  done
  printf '%s%s%s' "${total:--}" "$corner" "$missing"
}

unit_row() {
  local block=$1 part field values last rank best result=PASS run=0
  shift
  last=6_report
  best=$(stage_rank 6_report)
  for part in "$@"; do
    [[ ${row[$part,result]} == PASS ]] || result=FAIL
    [[ ${row[$part,result]} == "NOT RUN" ]] || run=1
    rank=$(stage_rank "${row[$part,last_stage]}")
    if ((rank < best)); then
      best=$rank
      last=${row[$part,last_stage]}
    fi
  done
  ((run)) || result="NOT RUN"
  [[ $result == PASS ]] || status=1
  for field in cells macros die_area drc seconds; do
    values=()
    for part in "$@"; do values+=("${row[$part,$field]}"); done
    printf -v "sum_$field" '%s' "$(combine sum "${values[@]}")"
  done
  for field in setup_WC setup_BC hold_WC hold_BC; do
    values=()
    for part in "$@"; do values+=("${row[$part,$field]}"); done
    printf -v "min_$field" '%s' "$(combine min "${values[@]}")"
  done
  values=()
  for part in "$@"; do values+=("${row[$part,peak_mb]}"); done
  printf "$row_format" "$block ($#)" "$sum_cells" "$sum_macros" "$(decimal "$sum_die_area")" \
    "$last" "$min_setup_WC" "$min_setup_BC" "$min_hold_WC" "$min_hold_BC" "$sum_drc" \
    "$sum_seconds" "$(combine max "${values[@]}")" "$result"
}

# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
# The logs and reports of a run are read from the flow's folders in the work
# folder, or from the copies that make pnr keeps in the unit's results folder.

row_format="%-18s %7s %6s %9s %-19s %8s %8s %7s %7s %6s %7s %7s  %s\n"
printf "$row_format" Unit Cells Macros "Die um2" "Last stage" \
  "Setup WC" "Setup BC" "Hold WC" "Hold BC" DRC "Run s" "Peak MB" Result

for unit in "${units[@]}"; do
  nickname=dtm_$unit
  logs=$work/logs/asap7/$nickname/base
  reports=$work/reports/asap7/$nickname/base
  results=$work/results/asap7/$nickname/base
  if [[ ! -d $logs && -d $results/logs ]]; then
    logs=$results/logs
    reports=$results/reports
  fi
  cells=- macros=- die_area=- last_stage=- drc=- seconds=- peak_mb=-
  setup_WC=- setup_BC=- hold_WC=- hold_BC=-
  result=PASS

  if [[ ! -d $logs ]]; then
    result="NOT RUN"
    failures+=("FAIL $unit: not run")
  else
    last_finished
    usage
    if [[ -f $reports/synth_stat.txt ]]; then
      read_field cells "$reports/synth_stat.txt" "^ +[0-9]+ +[0-9.E+]+ +cells$" 1
      macros=$(awk '$3 ~ /^fakeregfile_/ { count += $1 } END { print count + 0 }' \
        "$reports/synth_stat.txt")
    fi
    if [[ $last_stage == 6_report ]]; then
      finished_figures
    else
      unfinished_figures
    fi
  fi

  [[ $result == PASS ]] || status=1
  setup_WC=$(decimal "$setup_WC") setup_BC=$(decimal "$setup_BC")
  hold_WC=$(decimal "$hold_WC") hold_BC=$(decimal "$hold_BC")
  printf "$row_format" "$unit" "$cells" "$macros" "$(decimal "$die_area")" "$last_stage" \
    "$setup_WC" "$setup_BC" "$hold_WC" "$hold_BC" "$drc" "$seconds" "$peak_mb" "$result"

  for field in cells macros die_area last_stage setup_WC setup_BC hold_WC hold_BC drc \
    seconds peak_mb result; do
    row[$unit,$field]=${!field}
  done
done

for unit in "${units[@]}"; do
  [[ $unit == *_main ]] || continue
  block=${unit%_main}
  parts=()
  for part in "${units[@]}"; do
    [[ $part == "${block}"_* ]] && parts+=("$part")
  done
  unit_row "$block" "${parts[@]}"
done

echo "Slack in ps. A value marked * is the worse corner at the latest finished stage that reports it."
echo "A unit row in parentheses covers its partitions. A value marked ? lacks a partition's figure."
for line in "${failures[@]}"; do
  echo "$line"
done
exit $status
