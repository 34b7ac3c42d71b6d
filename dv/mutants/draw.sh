#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw RTL lines and faults for the mutant table
# =============================================================================
# Usage: dv/mutants/draw.sh COUNT SEED >> dv/mutants/mutants.tsv
# Half of the lines are drawn from control logic (conditions, handshakes,
# state) and half from the rest. The table only grows: a later draw appends
# rows with new numbers and leaves the old ones alone.
set -euo pipefail
count=${1:-30}
seed=${2:-1}
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
last=$(grep -o '^M[0-9]*' "$table" | tr -d M | sort -n | tail -1)
next=$(( 10#${last:-0} + 1 ))

# Unit sources, without the package, types, wrappers and top levels
units=$(ls rtl/dtm_*.sv | grep -Ev 'dtm_(pkg|top|top_reduced|ram_1r1w|fifo|skid|rr_arb|reset_sync)\.sv')

# Fault operators, tried in this order
from_text=(' == ' ' != ' ' && ' ' || ' ' < ' ' > ' " 1'b1" " 1'b0" ' + ' ' - ' 'if (' '~')
to_text=(' != ' ' == ' ' || ' ' && ' ' <= ' ' >= ' " 1'b0" " 1'b1" ' - ' ' + ' 'if (!' '')

# Candidate lines: logic outside assertions and comments
candidates() {
  for file in $units; do
    awk -v file="$file" '
      /`ifndef SYNTHESIS/ { skip = 1 }
      /`endif/            { skip = 0; next }
      skip                { next }
      /^[ \t]*\/\//       { next }
      /^[ \t]*(input|output|logic|localparam|parameter|typedef|import|for )/ { next }
      /begin : g_|if \(!rst_n\)/ { next }
      /(<=|=|if \(|\?)/   { printf "%s\t%d\n", file, NR }
    ' "$file"
  done
}

is_control() {
  grep -Eq 'if \(|case|\?|valid|ready|gnt|grant|state|full|empty|pending|urgent|accept|drop|last' <<<"$1"
}

pick() {
  local class=$1 want=$2 got=0
  while IFS=$'\t' read -r file line; do
    [ "$got" -lt "$want" ] || break
    text=$(sed -n "${line}p" "$file")
    if [ "$class" = control ]; then is_control "$text" || continue
    else is_control "$text" && continue; fi
    for index in "${!from_text[@]}"; do
      from=${from_text[$index]}
      to=${to_text[$index]}
      if [[ "$text" == *"$from"* ]]; then
        new=${text/"$from"/"$to"}
        test=top_r_uc_random,top_r_err_frames,top_r_len_mismatch,top_r_adm_drop
        case "$file" in
          *distributor*) test='unit_distributor_*' ;;
          *admission*)   test='unit_admission_*' ;;
          *qm_* | *desc_pool*) test='unit_qm_slice_*' ;;
          *read_sched*)  test='unit_read_sched_*' ;;
          *free_walker* | *link_memory*) test='unit_free_walker_*' ;;
          *mc_refcount*) test='unit_mc_refcount_*' ;;
        esac
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t\t\n' "$next" "$class" "$file" "$line" \
          "$(sed 's/^ *//' <<<"$text")" "$(sed 's/^ *//' <<<"$new")" "$test"
        next=$((next + 1))
        got=$((got + 1))
        break
      fi
    done
  done < <(candidates | shuf --random-source=<(yes "$seed"))
}

pick control $((count / 2))
pick data $((count - count / 2))
