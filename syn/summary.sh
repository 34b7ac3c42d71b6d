#!/usr/bin/env bash
# =============================================================================
# summary.sh : worst slack and area per unit from the synthesis reports
# =============================================================================
# Usage: syn/summary.sh BUILD_DIR
# A unit is the first u_ instance below the top in a path or module name.
set -euo pipefail
dir=$1

echo "Worst setup slack per unit (ps)"
awk '$NF ~ /^-?[0-9.]+$/ && NF >= 4 && $1 ~ /\// {
       unit = "top"
       if (match($1, /u_[a-z_]+/)) unit = substr($1, RSTART, RLENGTH)
       if (!(unit in worst) || $NF + 0 < worst[unit]) worst[unit] = $NF + 0
     }
     END { for (unit in worst) printf "  %-20s %10.1f\n", unit, worst[unit] }' \
  "$dir/timing.rpt" | sort -k2 -n

echo "Area per unit (um2) and cells"
awk '/^=== / { module = $2 }
     /Chip area for module/ { area[module] = $NF }
     /^ +[0-9]+ +[0-9.]+ +cells$/ { cells[module] = $1 }
     /Number of cells:/ { cells[module] = $NF }
     END {
       for (module in area) {
         unit = "top"
         if (match(module, /u_[a-z_]+/)) unit = substr(module, RSTART, RLENGTH)
         sum[unit] += area[module]
         count[unit] += cells[module]
       }
       for (unit in sum) printf "  %-20s %12.1f %10d\n", unit, sum[unit], count[unit]
     }' "$dir/area.rpt" | sort -k2 -n -r
