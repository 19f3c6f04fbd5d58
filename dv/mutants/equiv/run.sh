#!/usr/bin/env bash
# Equivalence proof of mutant m34: builds the mutated copy of rdd_stg_hold and runs the miter
set -euo pipefail
cd "$(dirname "$0")"
root=../../..
row=$(awk -F'\t' '$1 == "m34"' "$root/dv/mutants/mutants.tsv")
IFS=$'\t' read -r _ file line old new _ _ <<<"$row"
cp "$root/$file" rdd_stg_hold_m34.v
python3 "$root/dv/mutants/operators.py" apply rdd_stg_hold_m34.v "$line" "$old" "$new"
sed -i 's/^module rdd_stg_hold (/module rdd_stg_hold_m34 (/' rdd_stg_hold_m34.v
out=$root/build/mutants/equiv
mkdir -p "$out"
sby -f -d "$out/m34" m34.sby
rm -f rdd_stg_hold_m34.v
