#!/usr/bin/env bash
# Unit and top-level simulations, one build per file list; prints "N passed, N failed"
# usage: dv/run_tests.sh [--list] BUILD_DIR [PATTERN]
#   PATTERN is a regular expression over unit/NAME and SUITE/NAME (top/, reduced/, top3/ ...).
#   --list prints each selected run with its coverage file and builds nothing.
#   RDD_COVERAGE=0 builds without coverage. Otherwise each run writes its coverage file beside
#   its log, which make coverage reads.
#   RDD_SEEDS=N runs every selected top-level line N more times as NAME@SEED, without unit tests.
#   RDD_JOBS caps the jobs at once (nproc). RDD_JOBSERVER names a FIFO of job tokens to share
#   with another script instead.
set -u
list=0
if [ "${1:-}" = --list ]; then
  list=1
  shift
fi
out=${1:-build/sim}
only=${2:-}
jobs=${RDD_JOBS:-$(nproc)}
coverage=${RDD_COVERAGE:-1}
[ "$coverage" != 0 ] || coverage=
seeds=${RDD_SEEDS:-0}
# One C++ file per generated file (--output-groups 0), so the compiler cache misses only the
# files of a module that changed
vflags=(--binary --timing --assert --x-assign unique --x-initial unique --output-groups 0
  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD ${VFLAGS_EXTRA:-})
# Coverage counters stay out of the testbench and checkers (dv/coverage/scope.vlt), which keeps
# the runs faster and leaves only the cover points there.
[ -z "$coverage" ] || vflags+=(--coverage-line --coverage-expr --coverage-user dv/coverage/scope.vlt)
pass=0
fail=0
known=0
miss=0
failed=()

# Compiler cache
# Builds of one file list differ only in the modules that changed, so a mutant or a rebuild after
# a one-file edit compiles little more than that module. Paths below CCACHE_BASEDIR are hashed
# relative, which lets the mutants' copies of the tree share the cache.
if [ "$list" = 0 ] && [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "$(dirname "$out")/ccache")}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$(pwd)}
  # Verilator writes its headers and precompiled header right before compiling them
  export CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros,include_file_mtime,include_file_ctime}
fi

# Job tokens
# Every build and run holds tokens from one FIFO while it works. A build holds as many as its
# compile jobs, taken under a lock so that two builds never wait on each other's half.
if [ "$list" = 0 ]; then
  mkdir -p "$out"
  lock=$out/.tokens.lock
  if [ -n "${RDD_JOBSERVER:-}" ]; then
    exec 9<>"$RDD_JOBSERVER"
    lock=$RDD_JOBSERVER.lock
  else
    fifo=$(mktemp -u "${TMPDIR:-/tmp}/rdd_jobs.XXXXXX")
    mkfifo "$fifo"
    exec 9<>"$fifo"
    rm -f "$fifo"
    for ((k = 0; k < jobs; k++)); do echo >&9; done
  fi
fi
take() {
  local k lockfd
  exec {lockfd}>>"$lock"
  flock "$lockfd"
  for ((k = 0; k < $1; k++)); do read -r -u 9; done
  exec {lockfd}>&-
}
give() {
  local k
  for ((k = 0; k < $1; k++)); do echo >&9; done
}
# Two compile jobs a build. The largest file of a top-level build compiles for over a minute on
# its own, so more jobs gain little and hold tokens that unit builds and runs could use.
build_jobs=$((jobs < 2 ? 1 : 2))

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

# Plusarg that names a run's coverage file, empty without coverage
cov_arg() {
  [ -z "$coverage" ] || echo "+verilator+coverage+file+$1"
}

# Builds FILE_LIST with top module TOP into BDIR/obj/sim with JOBS compile jobs and any further
# options. BDIR/build.ok marks a good build, so a failed one never runs an older binary.
build_sim() {
  local flist=$1 top=$2 bdir=$3 build=$4
  shift 4
  rm -f "$bdir/build.ok"
  ${VERILATOR:-verilator} "${vflags[@]}" -j "$build" "$@" -f "$flist" --top-module "$top" \
    -Mdir "$bdir/obj" -o sim >"$bdir/build.log" 2>&1 && touch "$bdir/build.ok"
}

# Unit tests: dv/unit/NAME/test.f with top module tb_NAME, one token for the build and run.
# A unit run takes seconds and its build minutes, so the model is compiled without optimization,
# which halves the compile time.
unit_one() {
  local dir=$1 bdir=$2 seed
  seed=$(cat "$dir/seed" 2>/dev/null || echo 1)
  if build_sim "$dir/test.f" "tb_$(basename "$dir")" "$bdir" 1 -MAKEFLAGS OPT_FAST=-O0; then
    # shellcheck disable=SC2046
    timeout 600 "$bdir/obj/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" $(cov_arg "$bdir/run.dat") >"$bdir/run.log" 2>&1
    [ $? != 124 ] || echo "run stopped by its time limit of 600 s" >>"$bdir/run.log"
  else
    echo "build error, see $bdir/build.log" >"$bdir/run.log"
  fi
}

units=()
unit_suite() {
  local dir name
  for dir in dv/unit/*/; do
    [ -f "$dir/test.f" ] && [ "$seeds" = 0 ] || continue
    name=unit/$(basename "$dir")
    [ -z "$only" ] || [[ "$name" =~ ^($only)$ ]] || continue
    if [ "$list" = 1 ]; then
      echo "$name $out/$name/run.dat"
      continue
    fi
    units+=("$name")
    mkdir -p "$out/$name"
    rm -f "$out/$name/run.log" "$out/$name/run.dat"
    take 1
    { unit_one "$dir" "$out/$name"; give 1; } &
  done
}

# Top-level suites: one build per file list, one run per line of its test list. The run names
# of a suite go to BDIR/runs, in list order. The model is compiled with -O1, which runs as fast
# as the default -Os and compiles a fifth quicker.
suites=()
top_suite() {
  local prefix=$1 flist=$2 tlist=$3 bdir=$out/$1 tname args base k run runs name names=()
  [ -f "$flist" ] && [ -f "$tlist" ] || return 0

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
      names+=("$name" "$tname" "$run")
    done
  done <"$tlist"
  [ ${#names[@]} -gt 0 ] || return 0
  if [ "$list" = 1 ]; then
    for ((k = 0; k < ${#names[@]}; k += 3)); do echo "$prefix/${names[k]} $bdir/${names[k]}.dat"; done
    return 0
  fi
  suites+=("$prefix")
  mkdir -p "$bdir"
  : >"$bdir/runs"
  for ((k = 0; k < ${#names[@]}; k += 3)); do
    echo "${names[k]}" >>"$bdir/runs"
    rm -f "$bdir/${names[k]}.log" "$bdir/${names[k]}.dat"
  done

  # Build, then the runs in parallel as tokens come free
  {
    take "$build_jobs"
    build_sim "$flist" tb_top "$bdir" "$build_jobs" -MAKEFLAGS OPT_FAST=-O1
    give "$build_jobs"
    if [ -f "$bdir/build.ok" ]; then
      for ((k = 0; k < ${#names[@]}; k += 3)); do
        name=${names[k]}
        tname=${names[k + 1]}
        run=${names[k + 2]}
        take 1
        {
          [ "$seeds" = 0 ] || echo "# plusargs: $run" >"$bdir/$name.log"
          # shellcheck disable=SC2086,SC2046
          timeout 900 "$bdir/obj/sim" +verilator+rand+reset+2 +test=$tname $run \
            $(cov_arg "$bdir/$name.dat") >>"$bdir/$name.log" 2>&1
          [ $? != 124 ] || echo "run stopped by its time limit of 900 s" >>"$bdir/$name.log"
          give 1
        } &
      done
    fi
    wait
  } &
}

# Results of a suite, read back in list order
suite_results() {
  local prefix=$1 bdir=$out/$1 name ok
  while read -r name; do
    ok=0
    if [ -f "$bdir/build.ok" ] && check_log "$bdir/$name.log"; then
      ok=1
    elif [ -f "$bdir/build.ok" ] && missed_log "$bdir/$name.log"; then
      ok=2
    fi
    record "$prefix/$name" "$ok"
  done <"$bdir/runs"
}

# Suites of the full, reduced, triple and reduced triple builds. Top-level builds start first
# because their runs wait on them.
top_suite top dv/top/test.f dv/top/tests.txt
top_suite reduced dv/top/test_reduced.f dv/top/tests_reduced.txt
top_suite top3 dv/top/test_triple.f dv/top/tests_triple.txt
top_suite reduced3 dv/top/test_triple_reduced.f dv/top/tests_triple_reduced.txt
unit_suite
[ "$list" = 0 ] || exit 0
wait

for name in "${units[@]}"; do
  check_log "$out/$name/run.log" && ok=1 || ok=0
  record "$name" "$ok"
done
for prefix in "${suites[@]}"; do
  suite_results "$prefix"
done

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
