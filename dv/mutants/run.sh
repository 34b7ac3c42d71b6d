#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# Usage: dv/mutants/run.sh [ID...]   (default: every row marked "ci")
# A mutant is killed when its test fails, its cycle watchdog included. A build
# error or a wall-clock time-out is not a kill. Mutant testbenches are compiled
# without C++ optimization, because their tests are short and the compile
# dominates.
set -u
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
work=build/mutants
mkdir -p "$work"

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(awk -F'\t' '$1 ~ /^M/ && $9 == "ci" { print $1 }' "$table")
fi

run_mutant() {
  local id=$1 row file line old new test copy
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
  IFS=$'\t' read -r _ _ file line old new test _ <<<"$row"
  copy=$root/build/mutants/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  # Copy the committed sources, so edits in the work tree do not leak in
  git -C "$root" archive HEAD rtl dv sw syn Makefile | tar xf - -C "$copy"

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

  # The test column names list entries, with commas and shell patterns
  local names=() pattern name
  for pattern in ${test//,/ }; do
    while read -r name _; do
      [[ "$name" == $pattern ]] && names+=("$name")
    done < <(grep -v '^\s*#' "$root/dv/tests.list" | grep -v '^\s*$')
  done
  if [ ${#names[@]} -eq 0 ]; then
    echo "$id no-test"
    return
  fi

  local targets
  targets=$(for name in "${names[@]}"; do
    awk -v n="$name" '$1 == n { print "build/" $2 }' "$root/dv/tests.list"
  done | sort -u)
  # shellcheck disable=SC2086
  if ! make -C "$copy" BUILD=build JOBS="${MUTANT_BUILD_JOBS:-2}" CXX_OPT=-O0 $targets \
    >"$copy/build.log" 2>&1; then
    echo "$id no-build"
    return
  fi

  local entry binary plusargs testarg code
  for name in "${names[@]}"; do
    entry=$(awk -v n="$name" '$1 == n' "$root/dv/tests.list")
    read -r _ binary plusargs <<<"$entry"
    testarg=$(sed -n 's/.*+test=\([^ ]*\).*/\1/p' <<<"$plusargs")
    # shellcheck disable=SC2086
    timeout 1200 "$copy/build/$binary" $plusargs +verilator+rand+reset+2 >"$copy/$name.log" 2>&1
    code=$?
    if [ $code -eq 124 ]; then
      echo "$id timeout $name"
      return
    fi
    if [ $code -ne 0 ] || ! grep -q "^TEST $testarg PASS" "$copy/$name.log"; then
      echo "$id killed $name"
      return
    fi
  done
  echo "$id survived"
}
export -f run_mutant
export root

results=$(printf '%s\n' "${ids[@]}" | xargs -P "${MUTANT_JOBS:-$(( ($(nproc) + 1) / 2 ))}" -I{} bash -c 'run_mutant {}')
echo "$results" | sort
killed=$(grep -c ' killed ' <<<"$results" || true)
others=$(grep -vc ' killed ' <<<"$results" || true)
echo "mutants: $killed passed, $others failed"
[ "$others" -eq 0 ]
