#!/usr/bin/env bash
# Equivalence of rdd_sig, dual and triple build, with its source at a git revision
# usage: formal/sig_equiv.sh REV
set -u
[ $# = 1 ] || { echo "usage: formal/sig_equiv.sh REV" >&2; exit 2; }
rev=$1
cd "$(dirname "$0")/.."
out=${BUILD_DIR:-build}/formal/sig_equiv
mkdir -p "$out/copies"
out=$(cd "$out" && pwd)
export RDD_SIG_COPIES=$out/copies
status=0

# Reference copies under the suffix _ref
for module in rdd_sig rdd_sig_acc; do
  git show "$rev:rtl/sig/$module.v" >"$out/$module.orig" || exit 1
  sed -E 's/\b(rdd_sig_acc|rdd_sig)( \(| #\(| u_)/\1_ref\2/' "$out/$module.orig" \
    >"$RDD_SIG_COPIES/${module}_ref.v"
done
if grep -qE '\b(rdd_sig_acc|rdd_sig)( \(| #\(| u_)' "$RDD_SIG_COPIES"/*_ref.v; then
  echo "FAIL  a module name of $rev was not renamed"
  exit 1
fi

# Two-lane compare behind the advance
# SAT-based solvers do not relate the inverse form of this compare to the signature after the
# lane-1 advance, because that takes Gaussian elimination over 64 bits. The dual proof runs on a
# copy with the compare written directly, and the inverse check shows that the two forms agree.
sed 's/|(rdd_sig_after0 ^ lane0_target)/|(rdd_sig_after1 ^ reference)/' rtl/sig/rdd_sig_acc.v \
  >"$RDD_SIG_COPIES/rdd_sig_acc.v"
if [ "$(diff rtl/sig/rdd_sig_acc.v "$RDD_SIG_COPIES/rdd_sig_acc.v" | grep -c '^>')" != 1 ]; then
  echo "FAIL  the two-lane compare of rtl/sig/rdd_sig_acc.v was not found"
  exit 1
fi

# Inverse advance
if iverilog -g2012 -I rtl/include -I rtl/include/full -o "$out/inverse.vvp" \
  formal/rdd_sig_inverse.sv rtl/sig/rdd_sig_acc.v >"$out/inverse.log" 2>&1 &&
  vvp -n "$out/inverse.vvp" >>"$out/inverse.log" 2>&1 && grep -q '^PASS' "$out/inverse.log"; then
  echo "PASS  inverse ($(grep '^PASS' "$out/inverse.log" | cut -c6-))"
else
  echo "FAIL  inverse (see $out/inverse.log)"
  status=1
fi

# Sequential equivalence
# Only an unbounded proof counts, and a task passes only when its status file and its log both
# say PASS. A failed or undecided proof, a timeout and a crash all fail.
modes=$(awk '$1 == "mode" || $2 == "mode" { print $NF }' formal/rdd_sig_equiv.sby | sort -u)
if [ "$modes" != prove ]; then
  echo "FAIL  formal/rdd_sig_equiv.sby must run mode prove only, it has: ${modes:-no mode}"
  exit 1
fi
for task in dual triple; do
  rm -rf "${out:?}/$task"
  start=$(date +%s)
  (cd formal && TMPDIR=/tmp timeout 1800 sby -f -d "$out/$task" rdd_sig_equiv.sby "$task") \
    >"$out/$task.log" 2>&1
  took=$(($(date +%s) - start))
  result= code=
  read -r result code _ 2>/dev/null <"$out/$task/status" || result=
  if [ "$result" = PASS ] && [ "$code" = 0 ] && grep -q 'DONE (PASS, rc=0)' "$out/$task.log"; then
    echo "PASS  $task (unbounded, abc scorr and pdr, $took s)"
  else
    echo "FAIL  $task (${result:-no status, timeout or crash}, $took s, see $out/$task.log)"
    status=1
  fi
done
exit $status
