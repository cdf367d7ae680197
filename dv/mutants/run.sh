#!/usr/bin/env bash
# ==========================================================================
# run.sh : apply each mutant to a copy of the tree and run its test
# ==========================================================================
# Usage: run.sh [ID ...]   (all rows of mutants.tsv when no ID is given)
# A mutant is killed when its test prints a FAIL line from a check, an
# assertion or the testbench's cycle watchdog, for a test that is not on the
# known-failure list. A build error or the wall-clock limit is not a kill.
# Results go to results.tsv in MUTANT_WORK (build/mutants by default).

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
work=${MUTANT_WORK:-$root/build/mutants}
venv=${MUTANT_VENV:-$root/build/venv}
limit=${MUTANT_TIMEOUT:-900}
mkdir -p "$work"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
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
      printf '%s\tline gone\n' "$id"
      return
    fi
    line=${found#* }
  fi
  local indent
  indent=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^([[:space:]]*).*/\1/')
  NEWLINE="$indent$new" perl -i -pe "if (\$. == $line) { \$_ = \$ENV{NEWLINE} . \"\\n\" }" "$dir/$file"
  # The copy shares the checkers' Python packages, so a missing package is
  # never taken for a kill
  mkdir -p "$dir/build"
  if [[ -d "$venv" ]]; then ln -s "$venv" "$dir/build/venv"; fi
  (cd "$dir" && timeout "$limit" make --no-print-directory "$test" BUILD="$dir/build" COVERAGE=0) \
    > "$dir/run.log" 2>&1
  local rc=$?
  # A FAIL of a test on the known-failure list is no kill
  local known="$root/dv/tests/cases/known_failures.txt"
  grep '^FAIL ' "$dir/run.log" | sed -E 's/^FAIL ([^ :]+).*/\1/' \
    | grep -vxF -f <(grep -v '^#' "$known" | awk 'NF {print $1}') > "$dir/kills.txt"
  if grep -q '^%Error: Exiting due to\|^%Error: .*Cannot find\|^FAIL .*build error' "$dir/run.log"; then
    printf '%s\tbuild error\n' "$id"
  elif [[ -s "$dir/kills.txt" ]]; then
    printf '%s\tkilled\n' "$id"
  elif [[ $rc -eq 124 ]]; then
    printf '%s\ttime-out, not killed\n' "$id"
  else
    printf '%s\tsurvived\n' "$id"
  fi
}

export -f run_one
export root work venv limit

tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind op old new test result; do
  if [[ $# -gt 0 ]] && [[ ! " $* " =~ " $id " ]]; then continue; fi
  # Rows proved equivalent or waived in the table are not run
  case "$result" in equivalent* | waived* | "known survivor"*) continue ;; esac
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -r -n 6 -P "${MUTANT_JOBS:-$(nproc)}" bash -c 'run_one "$@"' _ | sort > "$work/results.tsv"

cat "$work/results.tsv"
killed=$(grep -c $'\tkilled' "$work/results.tsv")
total=$(wc -l < "$work/results.tsv")
echo "mutants: $killed of $total killed"
echo "$killed passed, $((total - killed)) failed"
[[ $total -gt 0 && $killed -eq $total ]]
