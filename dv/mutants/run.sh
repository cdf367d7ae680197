#!/usr/bin/env bash
# ==========================================================================
# run.sh : apply each mutant to a copy of the tree and run its test
# ==========================================================================
# Usage: run.sh [ID ...]   (all rows of mutants.tsv when no ID is given)
# A mutant is killed when its test prints a FAIL line or stops on the
# testbench's cycle watchdog. A build error or the wall-clock limit is not
# a kill. Results go to build/mutants/results.tsv.

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
work="$root/build/mutants"
limit=${MUTANT_TIMEOUT:-900}
mkdir -p "$work"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir="$work/$id"
  rm -rf "$dir" && mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$dir/"
  [[ -d "$root/model" ]] && cp -r "$root/model" "$dir/"
  local current
  current=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^[[:space:]]+//')
  if [[ "$current" != "$old" ]]; then
    printf '%s\tline changed\n' "$id"
    return
  fi
  local indent
  indent=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^([[:space:]]*).*/\1/')
  NEWLINE="$indent$new" perl -i -pe "if (\$. == $line) { \$_ = \$ENV{NEWLINE} . \"\\n\" }" "$dir/$file"
  (cd "$dir" && timeout "$limit" make --no-print-directory "$test" BUILD="$dir/build") > "$dir/run.log" 2>&1
  local rc=$?
  if grep -q '^FAIL \|watchdog' "$dir/run.log"; then
    printf '%s\tkilled\n' "$id"
  elif [[ $rc -eq 124 ]]; then
    printf '%s\ttime-out, not killed\n' "$id"
  elif grep -q '%Error' "$dir/run.log"; then
    printf '%s\tbuild error\n' "$id"
  else
    printf '%s\tsurvived\n' "$id"
  fi
}

export -f run_one
export root work limit

tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind op old new test result; do
  if [[ $# -gt 0 ]] && [[ ! " $* " =~ " $id " ]]; then continue; fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "${MUTANT_JOBS:-4}" bash -c 'run_one "$@"' _ | sort > "$work/results.tsv"

cat "$work/results.tsv"
killed=$(grep -c $'\tkilled' "$work/results.tsv")
total=$(wc -l < "$work/results.tsv")
echo "mutants: $killed of $total killed"
echo "$killed passed, $((total - killed)) failed"
[[ $killed -eq $total ]]
