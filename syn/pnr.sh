#!/usr/bin/env bash
# make pnr: the stock OpenROAD flow to detailed routing for each unit, then the sign-off checks
set -euo pipefail

: "${FLOW_HOME:?must name the OpenROAD-flow-scripts flow directory}"
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-$root/build/syn}" && cd "${1:-$root/build/syn}" && pwd)

# The whole block is 216k cells, so each unit is laid out on its own. rdd_cps
# (65k cells) and rdd_vsb (44k) are past 40k at full size and run reduced,
# where their arrays are flops. rdd_cps_pool runs at full size as well, so the
# pool macros are placed and routed once.
units=${RDD_UNITS:-stg cmp sig ivl rcm rpl rbk err stc cps:reduced vsb:reduced cps_pool}

# Yosys's abc hangs with a long TMPDIR
export TMPDIR=/tmp
export NUM_CORES=${RDD_CORES:-3}
unset MAKEFLAGS MAKELEVEL MFLAGS

orfs() {
  local top=$1
  shift
  make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" \
    RDD_SIZE="$size" RDD_TOP="$top" WORK_HOME="$out/orfs" "$@"
}

orfs_var() {
  orfs "$1" "print-$2" | sed -n "s/^$2: *//p"
}

failed=0
summary=$out/pnr_summary.txt
: >"$summary"
for entry in $units; do
  unit=${entry%%:*}
  size=full
  [[ $entry == *:* ]] && size=${entry#*:}
  top=rdd_$unit
  log=$out/pnr_${size}_$unit.log
  report=$out/pnr_${size}_${unit}_check.log
  result=$out/pnr_${size}_$unit.txt
  rm -f "$result"

  # Flow through routing and the final report, which extracts parasitics
  echo "layout of $top ($size build), log in $log"
  logs=$(orfs_var "$top" LOG_DIR)
  results=$(orfs_var "$top" RESULTS_DIR)
  if ! orfs "$top" "$logs/6_report.log" >"$log" 2>&1; then
    tail -n 20 "$log"
    echo "$unit: FAIL flow stopped" | tee "$result" >>"$summary"
    failed=1
    continue
  fi

  # Sign-off checks on the routed unit
  cp "$root/syn/constraints.sdc" "$results/rdd_check.sdc"
  RDD_SPEF=$results/6_final.spef orfs "$top" run RUN_SCRIPT="$root/syn/pnr_check.tcl" \
    >"$report" 2>&1 || true
  if ! grep -q '^RDD check end' "$report"; then
    echo "$unit: FAIL checks did not complete, see $report" | tee "$result" >>"$summary"
    failed=1
    continue
  fi
  sed -n '/^RDD check begin/,/^RDD check end/p' "$report" | sed '1d;$d' |
    sed "s/^/$unit ($size): /" | tee "$result" >>"$summary"
  if grep -q ': FAIL' "$result"; then
    failed=1
  fi
done

echo
cat "$summary"
exit $failed
