#!/usr/bin/env bash
# ==========================================================================
# prove.sh : Yosys equivalence proof of a surviving mutant
# ==========================================================================
# Usage: prove.sh ID MODULE FILELIST
# Builds MODULE from FILELIST once as it is and once with the mutant of row
# ID of mutants.tsv, matches their registers with equiv_make and proves
# every matched signal equal.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
module=$2
filelist=$3
work="$root/build/mutants/${id}_proof"
rm -rf "$work" && mkdir -p "$work/gold" "$work/gate"
export TMPDIR=/tmp

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
file=$(echo "$row" | cut -f3)
old=$(echo "$row" | cut -f7)
new=$(echo "$row" | cut -f8)

sources=()
while read -r path; do
  [[ -z "$path" ]] && continue
  sources+=("$path")
done < <(cat "$root/rtl/common/common.f"; echo "rtl/core/jsn_pkg.sv"; cat "$root/$filelist")

for side in gold gate; do
  for path in "${sources[@]}"; do
    mkdir -p "$work/$side/$(dirname "$path")"
    cp "$root/$path" "$work/$side/$path"
  done
done
grep -qF "$old" "$work/gate/$file"
OLD="$old" NEW="$new" perl -i -pe 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$work/gate/$file"

{
  for side in gold gate; do
    echo "read_slang -DSYNTHESIS ${sources[*]/#/$work/$side/} --top $module"
    echo "prep -top $module; flatten; memory -nomap; opt_clean"
    echo "rename $module $side; design -stash $side"
  done
  echo "design -copy-from gold -as gold gold; design -copy-from gate -as gate gate"
  echo "equiv_make gold gate equiv; hierarchy -top equiv; async2sync"
  echo "equiv_simple -seq 2; equiv_status -assert"
} > "$work/proof.ys"

yosys -q -l "$work/proof.log" "$work/proof.ys" > /dev/null
grep -q "Equivalence successfully proven" "$work/proof.log"
echo "PASS $id equivalent"
