#!/usr/bin/env bash
# make synth: synthesis of one build on ASAP7 (RDD_SIZE, full or triple), then setup at WC and hold at BC
set -euo pipefail

: "${FLOW_HOME:?must name the OpenROAD-flow-scripts flow directory}"
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-$root/build/syn}" && cd "${1:-$root/build/syn}" && pwd)
size=${RDD_SIZE:-full}
paths=${RDD_PATHS:-30}

# Yosys's abc hangs with a long TMPDIR
export TMPDIR=/tmp
unset MAKEFLAGS MAKELEVEL MFLAGS

orfs() {
  make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" \
    RDD_SIZE="$size" WORK_HOME="$out/orfs" "$@"
}

orfs_var() {
  orfs "print-$1" | sed -n "s/^$1: *//p"
}

fail() {
  echo "make synth: $*" >&2
  exit 1
}

# Synthesis
echo "synthesis of the $size build, log in $out/synth_$size.log"
if ! orfs synth >"$out/synth_$size.log" 2>&1; then
  tail -n 30 "$out/synth_$size.log" >&2
  fail "synthesis failed"
fi

results=$(orfs_var RESULTS_DIR)
reports=$(orfs_var REPORTS_DIR)
netlist=$results/1_2_yosys.v
stat=$reports/synth_stat.txt
[[ -s $netlist ]] || fail "no netlist $netlist"
[[ -s $stat ]] || fail "no cell report $stat"

cells=$(awk '/^ +[0-9]+ +[0-9.eE+-]+ +cells$/ { n = $1 } END { print n }' "$stat")
area=$(awk '/Chip area for (top )?module/ { a = $NF } END { print a }' "$stat")
macros=$(grep -cE '^ +[0-9]+ +[0-9.eE+-]+ +fake' "$stat" || true)
[[ -n $cells && -n $area ]] || fail "cell count or area missing from $stat"

# Timing of the netlist, one corner per run
time_corner() {
  local corner=$1 check=$2 log=$out/timing_${size}_$1_$2.log
  RDD_CORNER=$corner RDD_CHECK=$check RDD_PATHS=$paths RDD_STAGE=synth \
    RDD_LIBS="$(orfs_var "${corner}_LIB_FILES")" RDD_NETLIST=$netlist RDD_TOP=rdd_top \
    RDD_SDC=$root/syn/constraints.sdc RDD_DETAIL=$out/paths_${size}_$1_$2.rpt \
    sta -no_init -no_splash -exit "$root/syn/timing.tcl" >"$log" 2>&1 ||
    fail "timing at $corner failed, see $log"
  grep -q '^RDD path table end' "$log" || fail "no path table in $log"
  grep -q '^RDD reg2reg table end' "$log" || fail "no register path table in $log"
  for key in endpoints worst tns failing; do
    grep -qE "^RDD $key -?[0-9]" "$log" || fail "no $key figure in $log"
  done
  echo "$log"
}
setup_log=$(time_corner WC max)
hold_log=$(time_corner BC min)

# Summary
figure() {
  awk -v key="$2" '$1 == "RDD" && $2 == key { print $3 }' "$1"
}
groups() {
  awk '$1 == "RDD" && $2 == "group" { printf "  %s %s", $3, $4 }' "$1"
}
table() {
  sed -n "/^RDD $2 table begin/,/^RDD $2 table end/p" "$1" | sed '1d;$d'
}
{
  echo "build          $size"
  echo "cells          $cells, of which memory macro types $macros"
  echo "area           $area um2"
  echo "setup at WC    worst $(figure "$setup_log" worst) ps, TNS $(figure "$setup_log" tns) ps, failing endpoints $(figure "$setup_log" failing) of $(figure "$setup_log" endpoints)"
  echo "               by group:$(groups "$setup_log")"
  echo "hold at BC     worst $(figure "$hold_log" worst) ps, TNS $(figure "$hold_log" tns) ps, failing endpoints $(figure "$hold_log" failing) of $(figure "$hold_log" endpoints)"
  echo "               by group:$(groups "$hold_log")"
  echo
  echo "Worst setup paths at WC (bus bits folded, 'paths' counts them)"
  table "$setup_log" path
  echo
  echo "Worst register-to-register setup paths at WC"
  table "$setup_log" reg2reg
  echo
  echo "Worst hold paths at BC"
  table "$hold_log" path | head -n 11
} | tee "$out/summary_$size.txt"
