#!/usr/bin/env bash
# make gls: one top-level test and the reset X check on the synthesized netlist
# usage: syn/gls/run.sh [NETLIST]   (default: the netlist of make synth in RDD_SYN_DIR, build/syn)
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
out=$(mkdir -p "${RDD_GLS_DIR:-build/gls}" && cd "${RDD_GLS_DIR:-build/gls}" && pwd)
test=${RDD_GLS_TEST:-program_copysum}
cycles=${RDD_GLS_CYCLES:-500}
steps=${RDD_GLS_STEPS:-test xcheck}
jobs=${RDD_GLS_JOBS:-3}
syn=$(realpath -m "${RDD_SYN_DIR:-build/syn}")
flow=${FLOW_HOME:-/opt/orfs/flow}
cells=$flow/platforms/asap7/verilog/stdcell
unset MAKEFLAGS MAKELEVEL MFLAGS

orfs_var() {
  make --no-print-directory -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" \
    RDD_SIZE=full WORK_HOME="$syn/orfs" "print-$1" | sed -n "s/^$1: *//p"
}

fail() {
  echo "make gls: $*" >&2
  exit 1
}

if [[ $# -ge 1 ]]; then
  netlist=$(realpath "$1")
else
  netlist=$(orfs_var RESULTS_DIR)/1_2_yosys.v
fi
[[ -s $netlist ]] || fail "no netlist $netlist (run make synth first)"
grep -q '^module rdd_top' "$netlist" || fail "$netlist holds no rdd_top"
echo "netlist $netlist"

# The PDK's cell models as they stand (four combinational files, then the
# flops), the project's macro models
models=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v
  rtl/macros/sim/fakeram7_128x64.v rtl/macros/sim/fakeregfile_64x64.v)
for model in "${models[@]}"; do
  [[ -s $model ]] || fail "no cell model $model"
done

status=0

# Top-level test in Verilator, with the bound checkers and cover points left
# out because they reach into the RTL hierarchy. Verilator inlines 200k cell
# instances far too slowly, so Yosys first flattens the netlist with the PDK's
# gate models and drops the nets that only joined cell pins. Their UDP flops are
# skipped (the PDK guards each table with a macro) and two-state flop models
# take their place.
run_test() {
  local dir=$out/test args log udp
  mkdir -p "$dir"
  args=$(awk -v name="$test" '$1 == name { $1 = ""; print; found = 1 } END { exit !found }' dv/top/tests.txt) ||
    fail "no test $test in dv/top/tests.txt"

  echo "test: flattening the netlist, log in $dir/flatten.log"
  SECONDS=0
  # The Yosys front end keeps `celldefine modules as black boxes, so it reads
  # the gate models with those two directives filtered out.
  mkdir -p "$dir/cells"
  for model in "${models[@]:0:4}"; do
    sed '/^`\(end\)\?celldefine/d' "$model" >"$dir/cells/$(basename "$model")"
  done
  udp=$(grep -ho '^`ifdef _udp_def_[A-Za-z0-9_]*' "$dir"/cells/*.v | sort -u | sed 's/^`ifdef /-D/' | tr '\n' ' ')
  # shellcheck disable=SC2086
  if ! TMPDIR=/tmp yosys -q -l "$dir/flatten.log" -p "read_slang $udp $(printf "%s " "$dir"/cells/*.v)syn/gls/flops_2state.v \
      rtl/macros/blackbox.v $netlist --top rdd_top; flatten; setattr -set keep 1 w:ivl_close_r2*; \
      opt_clean -purge; write_verilog -noattr $dir/rdd_top_flat.v" \
      >/dev/null 2>&1; then
    tail -n 20 "$dir/flatten.log"
    echo "FAIL  test $test: flattening failed"
    status=1
    return
  fi
  {
    echo "+incdir+rtl/include"
    echo "+incdir+rtl/include/full"
    echo "+define+RDD_GATE_LEVEL"
    printf '%s\n' "${models[@]:5}" "$dir/rdd_top_flat.v"
    grep '^dv/tb/' dv/top/test.f
  } >"$dir/test.f"

  echo "test: building the netlist testbench, log in $dir/build.log"
  # gcc takes hours over the model at -Os, so it is compiled without optimization
  if ! ${VERILATOR:-verilator} --binary --timing --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -j "$jobs" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
    -f "$dir/test.f" --top-module tb_top -Mdir "$dir/obj" -o sim >"$dir/build.log" 2>&1; then
    tail -n 20 "$dir/build.log"
    echo "FAIL  test $test: build failed"
    status=1
    return
  fi
  echo "test: flattened and built in ${SECONDS}s"

  log=$dir/$test.log
  SECONDS=0
  # shellcheck disable=SC2086
  timeout 3600 "$dir/obj/sim" +verilator+rand+reset+2 +test="$test" $args >"$log" 2>&1 || true
  if grep -q 'TEST PASSED' "$log" && ! grep -qE 'TEST FAILED|%Error|%Fatal|Assertion failed' "$log"; then
    echo "PASS  test $test on the netlist (${SECONDS}s)"
  else
    grep -E 'TEST FAILED|ERROR|%Error|%Fatal' "$log" | head -n 10
    echo "FAIL  test $test on the netlist, see $log"
    status=1
  fi
}

# Reset from X in Icarus
xcheck_build() {
  local dir=$out/xcheck
  iverilog -g2012 -Irtl/include -Irtl/include/full -I"$dir" "$@" -s tb_xcheck -o "$dir/sim.vvp" \
    syn/gls/tb_xcheck.v "$netlist" "${models[@]}" >"$dir/build.log" 2>&1
}

run_xcheck() {
  local dir=$out/xcheck log ports
  mkdir -p "$dir"
  log=$dir/xcheck.log
  echo "xcheck: building in Icarus, log in $dir/build.log"
  SECONDS=0
  if ! xcheck_build; then
    tail -n 20 "$dir/build.log"
    echo "FAIL  xcheck: build failed"
    status=1
    return
  fi
  vvp -n "$dir/sim.vvp" +cycles="$cycles" >"$log" 2>&1 || true
  grep -E '^(XREPORT|halt|[0-9]+ control)' "$log" || true
  if grep -q 'TEST PASSED' "$log"; then
    echo "PASS  xcheck: every control output known for $cycles cycles after reset (${SECONDS}s)"
    return
  fi
  echo "FAIL  xcheck, see $log"
  status=1

  # Find the flops behind each X output and print those that are X in its first X cycle
  ports=$(awk '$1 == "X" && $2 == "on" { print $3 }' "$log" | sort -u)
  [[ -n $ports ]] || return
  RDD_LIBS="$(orfs_var WC_LIB_FILES)" RDD_NETLIST=$netlist RDD_PORTS="$ports" \
    sta -no_init -no_splash -exit syn/gls/fanin.tcl >"$dir/fanin.log" 2>&1 || true
  grep -q '^FANIN end' "$dir/fanin.log" || fail "fan-in trace failed, see $dir/fanin.log"
  awk 'NR == FNR {
         if ($1 == "X" && $2 == "on") first[$3] = $6
         next
       }
       $1 == "FANIN" && $2 in first {
         pin = ""
         if ($3 ~ /^DFFASRHQN/) { pin = "QN"; kind = "" }
         else if ($3 ~ /^DFF/) { pin = "Q"; kind = ", no reset" }
         else if ($3 ~ /^fakeram/) { pin = "rd_out"; kind = ", macro" }
         else if ($3 ~ /^fakeregfile/) { pin = "rdata_out"; kind = ", macro" }
         if (pin != "")
           printf "if (cycle == %d && ^u_dut.\\%s .%s === 1'\''bx) $display(\"XSOURCE %s: %s (%s%s)\");\n",
             first[$2], $4, pin, $2, $4, $3, kind
       }' "$log" "$dir/fanin.log" >"$dir/probe.vh"
  if xcheck_build -DGLS_PROBE; then
    vvp -n "$dir/sim.vvp" +cycles="$cycles" >"$dir/probe.log" 2>&1 || true
    echo "X flops in the fan-in of each X output, in its first X cycle:"
    grep '^XSOURCE' "$dir/probe.log" | sort -u | sed 's/^XSOURCE /  /' || echo "  none found, see $dir/probe.log"
  else
    echo "probe build failed, see $dir/build.log"
  fi
}

for step in $steps; do
  case $step in
    test) run_test ;;
    xcheck) run_xcheck ;;
    *) fail "unknown step $step" ;;
  esac
done
exit $status
