#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# Usage: dv/mutants/run.sh [ID...]   (default: every row marked "ci")
# A mutant is killed when its test fails, its cycle watchdog included. A build
# error or a time-out is not a kill.
#
# Mutant testbenches are compiled through the compiler cache of the build
# folder, so each mutant recompiles only the generated files that its changed
# line touches. The full-build testbench is compiled as make sim compiles it,
# so its other files come from the cache entries of the main build. The other
# testbenches are compiled without coverage or C++ optimization, and an
# unmutated copy of every one that several rows share is built first.
set -u
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
work=$root/build/mutants
mkdir -p "$work"

export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
export CCACHE_NOHASHDIR=1
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE=4G
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
fi

# CPU-time limit of each test run, with a wall-clock backstop for a hang
cpu_limit=${MUTANT_CPU_LIMIT:-1200}
wall_limit=${MUTANT_WALL_LIMIT:-$((10 * cpu_limit))}

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(awk -F'\t' '$1 ~ /^M/ && $9 == "ci" { print $1 }' "$table")
fi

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
    awk -v n="$name" '$1 == n { print "build/" $2 }' "$root/dv/tests.list"
  done | sort -u
}

fresh_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  # Copy the committed sources, so edits in the work tree do not leak in
  git -C "$root" archive HEAD rtl dv sw syn Makefile | tar xf - -C "$1"
}

build_copy() {
  local binary full=() other=()
  for binary in $2; do
    if [ "$binary" = build/tb/Vdtm_tb ]; then full+=("$binary"); else other+=("$binary"); fi
  done
  {
    if [ ${#full[@]} -gt 0 ]; then
      make -C "$1" BUILD=build JOBS="${MUTANT_BUILD_JOBS:-2}" "${full[@]}" || return 1
    fi
    if [ ${#other[@]} -gt 0 ]; then
      make -C "$1" BUILD=build JOBS="${MUTANT_BUILD_JOBS:-2}" CXX_OPT=-O0 UNIT_OPT=-O0 TASK_OPT= \
        COV= "${other[@]}" || return 1
    fi
  } >"$1/build.log" 2>&1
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

  local names
  mapfile -t names < <(killer_first "${result#killed by }" "$@")
  if [ ${#names[@]} -eq 0 ]; then
    echo "$id no-test"
    return
  fi
  if ! build_copy "$copy" "$(binaries_of "${names[@]}" | tr '\n' ' ')"; then
    echo "$id no-build"
    return
  fi

  local name entry binary plusargs testarg code
  for name in "${names[@]}"; do
    entry=$(awk -v n="$name" '$1 == n' "$root/dv/tests.list")
    read -r _ binary plusargs <<<"$entry"
    testarg=$(sed -n 's/.*+test=\([^ ]*\).*/\1/p' <<<"$plusargs")
    # shellcheck disable=SC2086
    "$root/dv/cpu_limit.sh" "$cpu_limit" "$wall_limit" \
      "$copy/build/$binary" $plusargs +verilator+rand+reset+2 >"$copy/$name.log" 2>&1
    code=$?
    case $code in
      124 | 152)
        echo "$id timeout $name"
        return
        ;;
    esac
    if [ $code -ne 0 ] || ! grep -q "^TEST $testarg PASS" "$copy/$name.log"; then
      echo "$id killed $name"
      rm -rf "$copy/build"
      return
    fi
  done
  rm -rf "$copy/build"
  echo "$id survived"
}
export -f run_mutant binaries_of fresh_copy build_copy killer_first
export root work cpu_limit wall_limit

# Test names of each row
declare -A row_names
for id in "${ids[@]}"; do
  row_names[$id]=$(test_names "$(awk -F'\t' -v id="$id" '$1 == id { print $7 }' "$table")" |
    tr '\n' ' ')
done

# Warm the cache with the unmutated testbenches that two or more rows need.
# A testbench of a single row is left to that row's copy, where a warm-up
# would only compile it twice.
shared=$(for id in "${ids[@]}"; do
  # shellcheck disable=SC2086
  binaries_of ${row_names[$id]}
done | sort | uniq -c | awk '$1 > 1 { print $2 }' | tr '\n' ' ')
if [ -n "$shared" ]; then
  fresh_copy "$work/base"
  if ! MUTANT_BUILD_JOBS=${MUTANT_BASE_JOBS:-$(nproc)} build_copy "$work/base" "$shared"; then
    echo "unmutated copy does not build, see $work/base/build.log"
    exit 1
  fi
fi

# Rows that build a testbench of their own start first, as they take longest
first=()
rest=()
for id in "${ids[@]}"; do
  own=0
  # shellcheck disable=SC2086
  for binary in $(binaries_of ${row_names[$id]}); do
    [[ " $shared " == *" $binary "* ]] || own=1
  done
  if [ $own -eq 1 ]; then first+=("$id"); else rest+=("$id"); fi
done

# One row per line, joined from words, because xargs -L runs a line that
# ends in a blank on into the next one
# shellcheck disable=SC2086
results=$(for id in "${first[@]}" "${rest[@]}"; do echo "$id" ${row_names[$id]}; done |
  xargs -P "${MUTANT_JOBS:-$(( ($(nproc) + 1) / 2 ))}" -L 1 bash -c 'run_mutant "$@"' _)
echo "$results" | sort
killed=$(grep -c ' killed ' <<<"$results" || true)
others=$(grep -vc ' killed ' <<<"$results" || true)
echo "mutants: $killed passed, $others failed"
[ "$others" -eq 0 ]
