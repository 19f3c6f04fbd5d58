#!/usr/bin/env bash
# Builds and runs the unit and top-level simulations; prints "N passed, N failed".
# usage: dv/run_tests.sh BUILD_DIR [PATTERN]   (PATTERN is a regular expression over unit/NAME, top/NAME and reduced/NAME)
# RDD_COVERAGE=1 adds line, expression and cover-point coverage; each run then writes NAME.dat beside its log.
set -u
out=${1:-build/sim}
only=${2:-}
jobs=${RDD_JOBS:-$(nproc)}
vflags=(--binary --timing --assert --x-assign unique --x-initial unique
  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -j "$jobs" ${VFLAGS_EXTRA:-})
coverage=${RDD_COVERAGE:-}
# Coverage counters stay out of the testbench and checkers (dv/coverage/scope.vlt), which keeps
# the runs faster and leaves only the cover points there.
[ -z "$coverage" ] || vflags+=(--coverage-line --coverage-expr --coverage-user dv/coverage/scope.vlt)
mkdir -p "$out"
pass=0
fail=0
known=0
failed=()

is_known() { grep -qE "^$1( |$)" dv/known_failures.txt 2>/dev/null; }

record() {
  local name=$1 ok=$2
  if [ "$ok" = 1 ]; then
    echo "PASS  $name"
    pass=$((pass + 1))
  elif is_known "$name"; then
    echo "KNOWN $name (listed in dv/known_failures.txt)"
    known=$((known + 1))
  else
    echo "FAIL  $name"
    fail=$((fail + 1))
    failed+=("$name")
  fi
}

check_log() {
  grep -q "TEST PASSED" "$1" && ! grep -qE "TEST FAILED|%Error|%Fatal|Assertion failed" "$1"
}

# Plusarg that names a run's coverage file, empty without RDD_COVERAGE
cov_arg() {
  [ -z "$coverage" ] || echo "+verilator+coverage+file+$1"
}

# Builds FILE_LIST with top module TOP into BDIR/obj/sim
build_sim() {
  ${VERILATOR:-verilator} "${vflags[@]}" -f "$1" --top-module "$2" \
    -Mdir "$3/obj" -o sim >"$3/build.log" 2>&1
}

# Unit tests: dv/unit/NAME/test.f with top module tb_NAME, built and run in parallel
unit_one() {
  local dir=$1 bdir=$2 seed
  seed=$(cat "$dir/seed" 2>/dev/null || echo 1)
  if build_sim "$dir/test.f" "tb_$(basename "$dir")" "$bdir"; then
    # shellcheck disable=SC2046
    timeout 600 "$bdir/obj/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" $(cov_arg "$bdir/run.dat") >"$bdir/run.log" 2>&1
  else
    echo "build error, see $bdir/build.log" >"$bdir/run.log"
  fi
}
units=()
for dir in dv/unit/*/; do
  [ -f "$dir/test.f" ] || continue
  name=unit/$(basename "$dir")
  [ -z "$only" ] || [[ "$name" =~ ^($only)$ ]] || continue
  units+=("$name")
  mkdir -p "$out/$name"
  rm -f "$out/$name/run.log" "$out/$name/run.dat"
  while [ "$(jobs -rp | wc -l)" -ge 4 ]; do wait -n; done
  unit_one "$dir" "$out/$name" &
done
wait
for name in "${units[@]}"; do
  check_log "$out/$name/run.log" && ok=1 || ok=0
  record "$name" "$ok"
done

# Top-level tests: one build per file list, one run per line of its test list.
# The full build runs dv/top/tests.txt, the reduced build dv/top/tests_reduced.txt.
top_suite() {
  local prefix=$1 flist=$2 tlist=$3 bdir=$out/$1 built tname args names=()
  [ -f "$flist" ] && [ -f "$tlist" ] || return 0
  [ -z "$only" ] || [[ "$only" == "$prefix"/* ]] || [[ "$only" == *"|"* ]] || return 0
  mkdir -p "$bdir"
  if build_sim "$flist" tb_top "$bdir"; then
    built=1
  else
    built=0
  fi

  # Runs go in parallel, results are read back in list order
  while read -r tname args; do
    case "$tname" in "" | \#*) continue ;; esac
    [ -z "$only" ] || [[ "$prefix/$tname" =~ ^($only)$ ]] || continue
    names+=("$tname")
    rm -f "$bdir/$tname.log" "$bdir/$tname.dat"
    [ "$built" = 1 ] || continue
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    # shellcheck disable=SC2086,SC2046
    timeout 900 "$bdir/obj/sim" +verilator+rand+reset+2 +test=$tname $args $(cov_arg "$bdir/$tname.dat") >"$bdir/$tname.log" 2>&1 &
  done <"$tlist"
  wait
  for tname in "${names[@]}"; do
    if [ "$built" = 1 ] && check_log "$bdir/$tname.log"; then ok=1; else ok=0; fi
    record "$prefix/$tname" "$ok"
  done
}
top_suite top dv/top/test.f dv/top/tests.txt
top_suite reduced dv/top/test_reduced.f dv/top/tests_reduced.txt

if [ $((pass + fail + known)) = 0 ]; then
  echo "no test ran"
  exit 1
fi
[ ${#failed[@]} = 0 ] || printf 'failed: %s\n' "${failed[@]}"
echo "known failures: $known"
echo "$pass passed, $fail failed"
[ "$fail" = 0 ]
