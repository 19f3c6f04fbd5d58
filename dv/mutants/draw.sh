#!/usr/bin/env bash
# Draws the mutant lines once and writes mutants.tsv; with --add N, appends N more rows.
# usage: dv/mutants/draw.sh [--add N [--since COMMIT]], from anywhere
# --since draws only from lines added or changed since COMMIT
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
count=30
since=
if [ "${1:-}" = --add ]; then
  count=$2
  [ "${3:-}" != --since ] || since=$4
elif [ -f "$table" ]; then
  echo "$table exists; rows are only added (--add N)" >&2
  exit 1
fi
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
salt=$(grep -c . "$table" 2>/dev/null || true)
draw() { shuf -n "$1" --random-source=<(yes "redondo-mutants-$salt-$2") "$3"; }

# Candidate lines: unit RTL with at least one operator from the list
python3 dv/mutants/operators.py candidates "$table" $since >"$work/all"

# First one control and one data line per unit, so every unit has a share
if [ "$count" -ge 30 ]; then
  for unit in $(cut -d/ -f2 "$work/all" | sort -u); do
    for kind in control data; do
      grep "^rtl/$unit/.* $kind\$" "$work/all" >"$work/pool" || continue
      draw 1 "$unit-$kind" "$work/pool" >>"$work/first"
    done
  done
fi
touch "$work/first"

# Then fill up to half control, half data
for kind in control data; do
  have=$(grep -c " $kind\$" "$work/first" || true)
  grep " $kind\$" "$work/first" >>"$work/drawn" || true
  grep " $kind\$" "$work/all" | grep -vxFf "$work/first" >"$work/pool" || true
  draw $((count / 2 - have)) "$kind" "$work/pool" >>"$work/drawn"
done

cut -d' ' -f1 "$work/drawn" | python3 dv/mutants/operators.py table "$table"
