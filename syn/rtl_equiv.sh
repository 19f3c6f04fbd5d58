#!/usr/bin/env bash
# Yosys equivalence of one unit between an earlier commit and this tree, to carry a layout over
# Usage: syn/rtl_equiv.sh <commit> <full|triple> <unit> [old=new port renames...]
# A port that only this tree has must be constant in the build checked; name it as new= to drop it.
set -euo pipefail

commit=$1 size=$2 unit=$3
shift 3
root=$(cd "$(dirname "$0")/.." && pwd)
work=$(mktemp -d /tmp/rtl_equiv.XXXXXX)
trap 'rm -rf "$work"' EXIT

define=
[[ $size == triple ]] && define=-DRDD_TRIPLE
[[ $size == full || $size == triple ]] || { echo "rtl_equiv: build must be full or triple" >&2; exit 2; }

mkdir "$work/old"
git -C "$root" archive "$commit" rtl | tar -x -C "$work/old"

# Sources of the unit and the shared library, from the unit's own list
sources() {
  echo "$(cat "$1/rtl/$unit/files.f") rtl/lib/rdd_rst_stage.v rtl/lib/rdd_rst_sync.v rtl/lib/rdd_vote3.v" |
    tr ' ' '\n' | sed "s|^|$1/|" | tr '\n' ' '
}

gold_fix= gate_fix=
for rename in "$@"; do
  old=${rename%%=*} new=${rename#*=}
  if [[ -n $new ]]; then
    gold_fix+="rename $old $new; "
  else
    gate_fix+="delete -port w:$old; "
  fi
done

top=rdd_$unit
cat >"$work/equiv.ys" <<EOF
read_verilog -sv $define -I $work/old/rtl/include -I $work/old/rtl/include/full $(sources "$work/old")
hierarchy -top $top
proc; flatten; opt_clean; rename $top gold
cd gold; $gold_fix cd
design -stash gold
read_verilog -sv $define -I $root/rtl/include -I $root/rtl/include/full $(sources "$root")
hierarchy -top $top
proc; flatten; opt_clean; rename $top gate
cd gate; $gate_fix cd
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
EOF

log=$work/equiv.log
if TMPDIR=/tmp yosys -q -l "$log" "$work/equiv.ys" && grep -q 'Equivalence successfully proven' "$log"; then
  cells=$(sed -n 's/.*Of those cells \([0-9]*\) are proven.*/\1/p' "$log" | tail -n 1)
  echo "$top ($size): EQUIVALENT to $commit, $cells equivalence cells proven"
else
  grep -E 'ERROR|unproven' "$log" | tail -n 5 >&2 || true
  echo "$top ($size): NOT PROVEN against $commit" >&2
  exit 1
fi
