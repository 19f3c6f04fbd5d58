#!/usr/bin/env bash
# Builds and runs the unit and top-level simulations; prints "N passed, N failed".
# usage: dv/run_tests.sh BUILD_DIR [PATTERN]   (PATTERN is a regular expression over unit/NAME, top/NAME and reduced/NAME)
# RDD_COVERAGE=1 adds line, expression and cover-point coverage; each run then writes NAME.dat beside its log.
# RDD_SEEDS=N runs every selected top-level line N more times as NAME@SEED and skips the unit tests.
set -u
out=${1:-build/sim}
only=${2:-}
jobs=${RDD_JOBS:-$(nproc)}
vflags=(--binary --timing --assert --x-assign unique --x-initial unique
  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -j "$jobs" ${VFLAGS_EXTRA:-})
coverage=${RDD_COVERAGE:-}
seeds=${RDD_SEEDS:-0}
# Coverage counters stay out of the testbench and checkers (dv/coverage/scope.vlt), which keeps
# the runs faster and leaves only the cover points there.
[ -z "$coverage" ] || vflags+=(--coverage-line --coverage-expr --coverage-user dv/coverage/scope.vlt)
mkdir -p "$out"
pass=0
fail=0
known=0
miss=0
failed=()

# A sweep run NAME@SEED is known when its line is
is_known() { grep -qE "^${1%@*}( |$)" dv/known_failures.txt 2>/dev/null; }

# OK is 1 for a pass, 2 for a run that failed only because its case was not reached
record() {
  local name=$1 ok=$2
  if [ "$ok" = 1 ]; then
    echo "PASS  $name"
    pass=$((pass + 1))
  elif is_known "$name"; then
    echo "KNOWN $name (listed in dv/known_failures.txt)"
    known=$((known + 1))
  elif [ "$ok" = 2 ]; then
    # A missed case fails the fixed-seed suite, because there the stream is tuned to reach it
    echo "MISS  $name (case not reached)"
    miss=$((miss + 1))
    if [ "$seeds" = 0 ]; then
      fail=$((fail + 1))
      failed+=("$name")
    fi
  else
    echo "FAIL  $name"
    fail=$((fail + 1))
    failed+=("$name")
  fi
}

check_log() {
  grep -q "TEST PASSED" "$1" && ! grep -qE "TEST FAILED|%Error|%Fatal|Assertion failed" "$1"
}

# Only the $fatal of a missed case and its $stop may stand beside TEST MISSED
missed_log() {
  grep -q "TEST MISSED" "$1" && ! grep -vE 'finish_test: .* missed its case$|Verilog \$stop$' "$1" |
    grep -qE "TEST PASSED|TEST FAILED|%Error|%Fatal|Assertion failed"
}

# Instructions in the line's stream, less a margin so that a fault point leaves time to
# recover. A line without a stream length gets no limit.
stream_limit() {
  local arg count=0
  for arg in "$@"; do
    case "$arg" in
      +trace=*) count=$(sed -n 's/^# [0-9]* records, \([0-9]*\) instructions$/\1/p' "${arg#+trace=}") ;;
      +synthetic_count=*) count=${arg#*=} ;;
    esac
  done
  [ "${count:-0}" -gt 0 ] || count=1000000000
  echo $((count - 500))
}

# Plusargs of one sweep run. The seed replaces the line's own, and each fault point (+at,
# +store, +after, +corrupt_at) is drawn from the seed between half and one and a half times
# its listed value, so +at=20 of no_target stays ahead of the first complete checkpoint.
sweep_args() {
  local seed=$1 arg key value low high limit hash
  shift
  limit=$(stream_limit "$@")
  for arg in "$@"; do
    case "$arg" in
      +seed=*) arg=+seed=$seed ;;
      +at=* | +store=* | +after=* | +corrupt_at=*)
        key=${arg%%=*}
        value=${arg#*=}
        if [[ "$value" =~ ^[0-9]+$ ]]; then
          low=$(((value + 1) / 2))
          high=$((value + value / 2))
          [ "$key" = +store ] || [ "$high" -le "$limit" ] || high=$limit
          [ "$high" -ge "$low" ] || high=$low
          hash=$(((seed * 2654435761) & 0xffffffff))
          hash=$((((hash ^ (hash >> 15)) * 2246822519) & 0xffffffff))
          arg=$key=$((low + (hash >> 8) % (high - low + 1)))
        fi
        ;;
    esac
    printf '%s ' "$arg"
  done
  [[ " $* " == *" +seed="* ]] || printf '+seed=%s ' "$seed"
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
  [ -f "$dir/test.f" ] && [ "$seeds" = 0 ] || continue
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
# The full build runs dv/top/tests.txt, the reduced build dv/top/tests_reduced.txt and the
# triple build dv/top/tests_triple.txt.
top_suite() {
  local prefix=$1 flist=$2 tlist=$3 bdir=$out/$1 built tname args base k run runs name names=()
  [ -f "$flist" ] && [ -f "$tlist" ] || return 0
  [ -z "$only" ] || [[ "$only" == "$prefix"/* ]] || [[ "$only" == *"|"* ]] || return 0

  # No build for a list that the pattern leaves empty
  if [ -n "$only" ]; then
    k=0
    while read -r tname args; do
      case "$tname" in "" | \#*) continue ;; esac
      [[ "$prefix/$tname" =~ ^($only)$ ]] && k=1
    done <"$tlist"
    [ "$k" = 1 ] || return 0
  fi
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

    # A sweep derives seed*1000+k (k from 1) from the line's seed
    runs=("$args")
    if [ "$seeds" != 0 ]; then
      [[ "$args" =~ \+seed=([0-9]+) ]] && base=${BASH_REMATCH[1]} || base=1
      runs=()
      for ((k = 1; k <= seeds; k++)); do
        # shellcheck disable=SC2086
        runs+=("$(sweep_args $((base * 1000 + k)) $args)")
      done
    fi

    for run in "${runs[@]}"; do
      name=$tname
      [ "$seeds" = 0 ] || name=$tname@$([[ "$run" =~ \+seed=([0-9]+) ]] && echo "${BASH_REMATCH[1]}")
      names+=("$name")
      rm -f "$bdir/$name.log" "$bdir/$name.dat"
      [ "$built" = 1 ] || continue
      while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
      [ "$seeds" = 0 ] || echo "# plusargs: $run" >"$bdir/$name.log"
      # shellcheck disable=SC2086,SC2046
      timeout 900 "$bdir/obj/sim" +verilator+rand+reset+2 +test=$tname $run $(cov_arg "$bdir/$name.dat") >>"$bdir/$name.log" 2>&1 &
    done
  done <"$tlist"
  wait
  for name in "${names[@]}"; do
    ok=0
    if [ "$built" = 1 ] && check_log "$bdir/$name.log"; then
      ok=1
    elif [ "$built" = 1 ] && missed_log "$bdir/$name.log"; then
      ok=2
    fi
    record "$prefix/$name" "$ok"
  done
}
top_suite top dv/top/test.f dv/top/tests.txt
top_suite reduced dv/top/test_reduced.f dv/top/tests_reduced.txt
top_suite top3 dv/top/test_triple.f dv/top/tests_triple.txt
top_suite reduced3 dv/top/test_triple_reduced.f dv/top/tests_triple_reduced.txt

if [ $((pass + fail + known + miss)) = 0 ]; then
  echo "no test ran"
  exit 1
fi
[ ${#failed[@]} = 0 ] || printf 'failed: %s\n' "${failed[@]}"
echo "known failures: $known"
if [ "$seeds" = 0 ]; then
  echo "$pass passed, $fail failed"
else
  echo "$pass passed, $fail failed, $miss missed their case"
fi
[ "$fail" = 0 ]
