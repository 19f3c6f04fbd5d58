#!/usr/bin/env bash
# Equivalence of rdd_sig in the dual build with its copy at a git revision
# usage: dv/mutants/equiv/sig_dual.sh REV
set -euo pipefail
rev=$1
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$root/build/mutants/equiv/sig_dual
mkdir -p "$out"
cd "$root"

# Copies under other module names
# The _direct copy compares a two-lane signature after the lane-1 advance instead of comparing lane
# 0 with the inverse advance. SAT cannot relate the two matrix forms, so Yosys proves the revision
# equal to the direct copy, and a check of A^255 times A^-255 shows the direct copy equal to the
# source.
for module in rdd_sig rdd_sig_acc; do
  git show "$rev:rtl/sig/$module.v" |
    sed -E 's/\b(rdd_sig_acc|rdd_sig)( \(| #\(| u_)/\1_old\2/' >"$out/${module}_old.v"
  sed -E 's/\b(rdd_sig_acc|rdd_sig)( \(| #\(| u_)/\1_direct\2/' "rtl/sig/$module.v" |
    sed 's/|(rdd_sig_after0 ^ lane0_target)/|(rdd_sig_after1 ^ reference)/' >"$out/${module}_direct.v"
done
grep -q 'rdd_sig_after1 ^ reference' "$out/rdd_sig_acc_direct.v" || {
  echo "the two-lane compare of rtl/sig/rdd_sig_acc.v was not found"
  exit 1
}

# Revision against the direct copy, by induction over the matched registers
# The flatten of two designs keeps both only without a top attribute.
TMPDIR=/tmp yosys -q -l "$out/equiv.log" -p "
  read_slang -I rtl/include -I rtl/include/full rtl/lib/rdd_rst_stage.v \
    $out/rdd_sig_acc_old.v $out/rdd_sig_old.v $out/rdd_sig_acc_direct.v $out/rdd_sig_direct.v \
    --top rdd_sig_old --top rdd_sig_direct
  proc
  setattr -mod -unset top
  flatten
  async2sync
  opt_clean
  equiv_make rdd_sig_old rdd_sig_direct equiv
  hierarchy -top equiv
  opt_clean
  equiv_struct
  equiv_simple -seq 2
  equiv_induct
  equiv_status -assert
"
echo "rdd_sig at $rev equal to the direct copy"

# Inverse advance
iverilog -g2012 -I rtl/include -I rtl/include/full -o "$out/inverse.vvp" \
  dv/mutants/equiv/sig_inverse.sv rtl/sig/rdd_sig_acc.v
vvp -n "$out/inverse.vvp" | tee "$out/inverse.log"
grep -q '^PASS' "$out/inverse.log"
