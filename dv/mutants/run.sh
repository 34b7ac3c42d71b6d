#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its tests
# =============================================================================
# Usage: dv/mutants/run.sh [ID...]   (default: every row marked "ci")
# A mutant is killed when one of its tests fails, its cycle watchdog included.
# A build error or a time-out is never a kill.
#
# Each copy is built with the flags of make sim, so the generated files that
# its fault does not reach come from the cache entries of the main build.
set -u
cd "$(dirname "$0")/../.."
root=$PWD
build=${BUILD:-build}
table=dv/mutants/mutants.tsv
work=$root/$build/mutants
mkdir -p "$work"

export CCACHE_DIR=${CCACHE_DIR:-$root/$build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
export CCACHE_NOHASHDIR=1
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-4G}

# CPU-time limit of each test run, with a wall-clock backstop for a hang
cpu_limit=${MUTANT_CPU_LIMIT:-1200}
wall_limit=${MUTANT_WALL_LIMIT:-$((10 * cpu_limit))}

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(awk -F'\t' '$1 ~ /^M/ && $9 == "ci" { print $1 }' "$table")
fi

# -----------------------------------------------------------------------------
# Tests and testbenches of a row
# -----------------------------------------------------------------------------

# List entries named by a row's test column, with commas and shell patterns.
# A test of dv/known_failures.list fails without any mutant, so it is left
# out and cannot count as a kill.
test_names() {
  local pattern name
  for pattern in ${1//,/ }; do
    while read -r name _; do
      [[ "$name" == $pattern ]] || continue
      grep -qx "$name" <(grep -v '^\s*#' "$root/dv/known_failures.list") || echo "$name"
    done < <(grep -v '^\s*#' "$root/dv/tests.list" | grep -v '^\s*$')
  done
}

binaries_of() {
  local name
  for name in "$@"; do
    awk -v n="$name" -v b="$build" '$1 == n { print b "/" $2 }' "$root/dv/tests.list"
  done | sort -u
}

# The test that killed the mutant in the last recorded run goes first, so a
# mutant that is still caught usually stops after one test
killer_first() {
  local killer=$1 name
  shift
  for name in "$@"; do
    [ "$name" = "$killer" ] && echo "$name"
  done
  for name in "$@"; do
    [ "$name" = "$killer" ] || echo "$name"
  done
}

# -----------------------------------------------------------------------------
# Mutant copies
# -----------------------------------------------------------------------------

fresh_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  # Copy the committed sources, so edits in the work tree do not leak in
  git -C "$root" archive HEAD rtl dv sw syn Makefile | tar xf - -C "$1"
}

# The copy keeps the build folder name of the main build, because the
# compiler cache rewrites paths relative to the compile folder. Its sub-make
# gets one job, as the copies themselves run one per core.
build_copy() {
  # shellcheck disable=SC2086
  make -C "$1" BUILD="$build" JOBS="${MUTANT_BUILD_JOBS:-1}" $2 >"$1/build.log" 2>&1
}

# Generated files of the copy that differ from those of the main build
changed_files() {
  local copy=$1 binary folder file changed=0 total=0
  for binary in $2; do
    folder=$(dirname "$binary")
    [ -d "$root/$folder" ] || { echo "no main build"; return; }
    for file in "$copy/$folder"/*.cpp "$copy/$folder"/*.h; do
      total=$((total + 1))
      cmp -s "$file" "$root/$folder/${file##*/}" || changed=$((changed + 1))
    done
  done
  echo "$changed of $total generated files changed"
}

# Arguments: the row's id and then its test names
run_mutant() {
  local id=$1 row file line old new result copy
  shift
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
  IFS=$'\t' read -r _ _ file line old new _ result _ <<<"$row"
  copy=$work/$id
  fresh_copy "$copy"

  # Apply the fault where the line still reads as drawn. A line that moved is
  # found again by its text when that text is unique in the file.
  if [ "$(sed -n "${line}p" "$copy/$file" | sed 's/^ *//')" != "$old" ]; then
    local found
    found=$(awk -v text="$old" '{ sub(/^ */, "") } $0 == text { print NR }' "$copy/$file")
    if [ "$(wc -w <<<"$found")" -ne 1 ]; then
      echo "$id gone"
      return
    fi
    line=$found
  fi
  awk -v n="$line" -v text="$new" 'NR == n { match($0, /^ */); $0 = substr($0, 1, RLENGTH) text } { print }' \
    "$copy/$file" >"$copy/$file.new" && mv "$copy/$file.new" "$copy/$file"

  local names binaries changed
  mapfile -t names < <(killer_first "${result#killed by }" "$@")
  if [ ${#names[@]} -eq 0 ]; then
    echo "$id no-test"
    return
  fi
  binaries=$(binaries_of "${names[@]}" | tr '\n' ' ')
  if ! build_copy "$copy" "$binaries"; then
    echo "$id no-build"
    return
  fi
  changed=$(changed_files "$copy" "$binaries")

  # The testbenches are built with coverage, so each run writes its data
  # into the copy rather than the work tree.
  local name entry binary plusargs testarg code
  for name in "${names[@]}"; do
    entry=$(awk -v n="$name" '$1 == n' "$root/dv/tests.list")
    read -r _ binary plusargs <<<"$entry"
    testarg=$(sed -n 's/.*+test=\([^ ]*\).*/\1/p' <<<"$plusargs")
    # shellcheck disable=SC2086
    "$root/dv/cpu_limit.sh" "$cpu_limit" "$wall_limit" \
      "$copy/$build/$binary" $plusargs +verilator+rand+reset+2 \
      "+verilator+coverage+file+$copy/$name.dat" >"$copy/$name.log" 2>&1
    code=$?
    case $code in
      124 | 152)
        echo "$id timeout $name ($changed)"
        return
        ;;
    esac
    if [ $code -ne 0 ] || ! grep -q "^TEST $testarg PASS" "$copy/$name.log"; then
      echo "$id killed $name ($changed)"
      rm -rf "${copy:?}/$build"
      return
    fi
  done
  rm -rf "${copy:?}/$build"
  echo "$id survived ($changed)"
}
export -f run_mutant binaries_of fresh_copy build_copy changed_files killer_first
export root build work cpu_limit wall_limit

# -----------------------------------------------------------------------------
# Rows, one per core
# -----------------------------------------------------------------------------

declare -A row_names
for id in "${ids[@]}"; do
  row_names[$id]=$(test_names "$(awk -F'\t' -v id="$id" '$1 == id { print $7 }' "$table")" |
    tr '\n' ' ')
done

# Rows of the top-level testbenches start first, as they take longest to
# verilate, compile and run, and those of the full build before those of the
# reduced build
full=()
top=()
unit=()
for id in "${ids[@]}"; do
  # shellcheck disable=SC2086
  binaries=$(binaries_of ${row_names[$id]})
  if grep -q '/tb/Vdtm_tb$' <<<"$binaries"; then
    full+=("$id")
  elif grep -q 'Vdtm_tb$' <<<"$binaries"; then
    top+=("$id")
  else
    unit+=("$id")
  fi
done

# One row per line, joined from words, because xargs -L runs a line that
# ends in a blank on into the next one
# shellcheck disable=SC2086
results=$(for id in "${full[@]}" "${top[@]}" "${unit[@]}"; do echo "$id" ${row_names[$id]}; done |
  xargs -P "${MUTANT_JOBS:-$(nproc)}" -L 1 bash -c 'run_mutant "$@"' _)
echo "$results" | sort
killed=$(grep -c ' killed ' <<<"$results" || true)
others=$(grep -vc ' killed ' <<<"$results" || true)
echo "mutants: $killed passed, $others failed"
[ "$others" -eq 0 ]
