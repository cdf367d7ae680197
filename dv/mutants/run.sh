#!/usr/bin/env bash
# ==========================================================================
# run.sh : apply each mutant to a copy of the tree and run its test
# ==========================================================================
# Usage: run.sh [--pick] [ID ...]   (all rows of mutants.tsv when no ID)
# Each row runs only the case named in its case column (make TEST
# CASE=NAME), or the whole target while that column holds "-". With --pick a row runs the cases of its unit one after the
# other, in the order of the whole suite, up to the first that kills it, and
# that case is printed for the table. A mutant is killed when its test
# prints a FAIL line from a check, an assertion or the testbench's cycle
# watchdog, for a test that is not on the known-failure list. A build error
# or the wall-clock limit is not a kill. The testbenches of the case are
# built first under MUTANT_BUILD_TIMEOUT (3,600 s), and MUTANT_TIMEOUT
# (900 s) holds the run alone. Results go to results.tsv (picks.tsv with
# --pick) in MUTANT_WORK (build/mutants by default). MUTANT_COVERAGE (0)
# builds the testbenches with coverage, as make ci does for its tests.

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
work=${MUTANT_WORK:-$root/build/mutants}
venv=${MUTANT_VENV:-$root/build/venv}
limit=${MUTANT_TIMEOUT:-900}
build_limit=${MUTANT_BUILD_TIMEOUT:-3600}
coverage=${MUTANT_COVERAGE:-0}
# Every copy compiles through the cache of the main build folder
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
pick=0
if [[ ${1:-} == --pick ]]; then
  pick=1
  shift
fi
mkdir -p "$work"

# --------------------------------------------------------------------------
# Copy of the tree with the row's line replaced
# --------------------------------------------------------------------------

apply_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5
  local dir="$work/$id"
  rm -rf "$dir" && mkdir -p "$dir"
  (cd "$root" && tar --exclude='./build' --exclude='./build_*' --exclude=./.git -cf - .) | (cd "$dir" && tar -xf -)
  local current
  current=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^[[:space:]]+//')
  # A line that moved is followed to its new place, the nearest one to the
  # row's line number where the same text now appears more than once
  if [[ "$current" != "$old" ]]; then
    local found
    found=$(awk -v text="$old" -v row="$line" '{ l = $0; sub(/^[ \t]+/, "", l) }
      l == text { d = NR - row; if (d < 0) d = -d; print d, NR }' "$dir/$file" | sort -n | head -n 1)
    if [[ -z "$found" ]]; then
      return 1
    fi
    line=${found#* }
  fi
  local indent
  indent=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^([[:space:]]*).*/\1/')
  NEWLINE="$indent$new" perl -i -pe "if (\$. == $line) { \$_ = \$ENV{NEWLINE} . \"\\n\" }" "$dir/$file"
  echo "$line" > "$dir/line.txt"
  # The copy shares the checkers' Python packages, so a missing package is
  # never taken for a kill
  mkdir -p "$dir/build"
  if [[ -d "$venv" ]]; then ln -s "$venv" "$dir/build/venv"; fi
}

# --------------------------------------------------------------------------
# One case of the row's unit: killed, survived, build error, time-out
# --------------------------------------------------------------------------

run_case() {
  local dir=$1 test=$2 case=$3
  local log="$dir/run-$case.log"
  # A row with no case yet ("-") runs the whole target
  local pick_case=$case
  [[ $case == - ]] && pick_case=

  # Testbenches first, under their own limit, so that the run limit holds
  # the simulation alone. A build that fails or runs out of time is no kill.
  local binaries
  binaries=$(cd "$dir" && make -pq --no-print-directory "$test" CASE="$pick_case" BUILD="$dir/build" \
    COVERAGE="$coverage" 2>/dev/null | awk -v target="$test:" '
      $1 == ".PHONY:" { for (i = 2; i <= NF; i++) phony[$i] = 1 }
      $1 == target    { for (i = 2; i <= NF && $i != "|"; i++) wanted[$i] = 1 }
      END             { for (name in wanted) if (!(name in phony)) print name }')
  if [[ -n $binaries ]]; then
    # Copies that build the same testbenches take turns, so that all but
    # the first find the unchanged files in the compiler cache. The wait
    # for the turn is outside the build limit.
    local bench
    bench=$(printf '%s\n' $binaries | sed "s|^$dir/||" | sort | md5sum | cut -c1-16)
    mkdir -p "$work/locks"
    # shellcheck disable=SC2086
    (cd "$dir" && flock "$work/locks/$bench" \
      timeout "$build_limit" make --no-print-directory $binaries BUILD="$dir/build" COVERAGE="$coverage") \
      > "$dir/build-$case.log" 2>&1
    case $? in
      0)   ;;
      124) echo "build time-out"; return ;;
      *)   echo "build error"; return ;;
    esac
  fi

  (cd "$dir" && timeout "$limit" make --no-print-directory "$test" CASE="$pick_case" BUILD="$dir/build" \
    COVERAGE="$coverage") \
    > "$log" 2>&1
  local rc=$?
  # A FAIL of a test on the known-failure list is no kill
  local known="$root/dv/tests/cases/known_failures.txt"
  grep '^FAIL ' "$log" | grep -v '^FAIL .*build error' | sed -E 's/^FAIL ([^ :]+).*/\1/' \
    | grep -vxF -f <(grep -v '^#' "$known" | awk 'NF {print $1}') > "$dir/kills-$case.txt"
  if grep -q '^ERROR .*: no case ' "$log"; then
    echo "no such case"
  elif grep -q '^%Error: Exiting due to\|^%Error: .*Cannot find\|^FAIL .*build error' "$log"; then
    echo "build error"
  elif [[ -s "$dir/kills-$case.txt" ]]; then
    echo "killed"
  elif [[ $rc -eq 124 ]]; then
    echo "time-out, not killed"
  else
    echo "survived"
  fi
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 case=$7
  if ! apply_mutant "$id" "$file" "$line" "$old" "$new"; then
    printf '%s\tline gone\n' "$id"
    return
  fi
  local dir="$work/$id"
  if [[ $pick -eq 0 ]]; then
    printf '%s\t%s\n' "$id" "$(run_case "$dir" "$test" "$case")"
    return
  fi
  local verdict
  for candidate in $(cd "$dir" && make --no-print-directory -s "cases-$test" BUILD="$dir/build"); do
    verdict=$(run_case "$dir" "$test" "$candidate")
    case "$verdict" in
      killed)   printf '%s\t%s\t%s\n' "$id" "$candidate" "killed"; return ;;
      survived) ;;
      *)        printf '%s\t-\t%s in %s\n' "$id" "$verdict" "$candidate"; return ;;
    esac
  done
  printf '%s\t-\tsurvived the whole suite\n' "$id"
}

export -f apply_mutant run_case run_one
export root work venv limit build_limit coverage pick

# --------------------------------------------------------------------------
# Rows side by side
# --------------------------------------------------------------------------

results="$work/results.tsv"
[[ $pick -eq 1 ]] && results="$work/picks.tsv"

# Rows of the same target are spread over the list, so that parallel jobs
# seldom wait for the same testbench
tail -n +2 "$table" | awk -F '\t' '{ print ++rank[$9] "\t" $0 }' | sort -s -t $'\t' -k1,1n | cut -f 2- |
while IFS=$'\t' read -r id unit file line kind op old new test case result; do
  if [[ $# -gt 0 ]] && [[ ! " $* " =~ " $id " ]]; then continue; fi
  # Rows proved equivalent or waived in the table are not run, except to
  # pick a case when their IDs are given
  if [[ $# -eq 0 ]]; then
    case "$result" in equivalent* | waived* | "known survivor"*) continue ;; esac
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "$case"
done | xargs -0 -r -n 7 -P "${MUTANT_JOBS:-$(nproc)}" bash -c 'run_one "$@"' _ | sort > "$results"

cat "$results"
killed=$(grep -c $'\tkilled' "$results")
total=$(wc -l < "$results")
echo "mutants: $killed of $total killed"
echo "$killed passed, $((total - killed)) failed"
[[ $total -gt 0 && $killed -eq $total ]]
