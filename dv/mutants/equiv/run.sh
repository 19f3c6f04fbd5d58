#!/usr/bin/env bash
# Equivalence proof of one mutant: builds the mutated copy of its module and runs ID.sby,
# a miter of the original against the copy, whose module name gets the suffix _ID.
# usage: dv/mutants/equiv/run.sh ID
set -euo pipefail
cd "$(dirname "$0")"
id=$1
root=../../..
[ -f "$id.sby" ] || { echo "no proof $id.sby"; exit 1; }
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
IFS=$'\t' read -r _ file line old new _ _ <<<"$row"
module=$(basename "$file" .v)
copy=${module}_$id.v
trap 'rm -f "$copy"' EXIT
cp "$root/$file" "$copy"
python3 "$root/dv/mutants/operators.py" apply "$copy" "$line" "$old" "$new"
sed -i "s/^module $module (/module ${module}_$id (/" "$copy"
out=$root/build/mutants/equiv
mkdir -p "$out"
sby -f -d "$out/$id" "$id.sby"
