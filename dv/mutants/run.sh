#!/usr/bin/env bash
# Applies each enabled mutant to a copy of the tree and runs its test there.
# usage: dv/mutants/run.sh [ID...], from anywhere. RDD_JOBS caps the builds and runs at once, and
# RDD_JOBSERVER shares them with other scripts (dv/run_tests.sh). MUTANT_AFTER names a file whose
# appearance the simulations wait for, while the equivalence proofs start at once.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
out=${MUTANT_OUT:-$root/build/mutants}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
mkdir -p "$out"

# Job tokens for every copy's builds and runs, and one compiler cache for all copies
if [ -z "${RDD_JOBSERVER:-}" ]; then
  export RDD_JOBSERVER=$out/jobs.fifo
  rm -f "$RDD_JOBSERVER"
  mkfifo "$RDD_JOBSERVER"
  exec 9<>"$RDD_JOBSERVER"
  for ((k = 0; k < ${RDD_JOBS:-$(nproc)}; k++)); do echo >&9; done
else
  exec 9<>"$RDD_JOBSERVER"
fi
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}

take() {
  local lockfd
  exec {lockfd}>>"$RDD_JOBSERVER.lock"
  flock "$lockfd"
  read -r -u 9
  exec {lockfd}>&-
}
give() { echo >&9; }

enabled() { grep -qxF "$1" "${MUTANT_UNITS:-dv/mutants/enabled_units.txt}" 2>/dev/null; }

# The proofs write their mutated sources into dv/mutants/equiv while the copies are made
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude=./.git --exclude=./dv/mutants/equiv -cf - . |
    tar -C "$1" -xf -
}

# Log and build folder of a test in a copy
run_log() {
  case $2 in
    unit/*) echo "$1/build/sim/$2/run.log" ;;
    *) echo "$1/build/sim/$2.log" ;;
  esac
}
build_dir() {
  case $2 in
    unit/*) echo "$1/build/sim/$2" ;;
    *) echo "$1/build/sim/${2%%/*}" ;;
  esac
}

# A copy runs one test; the verdict goes into its result file
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 dir=$out/$1 log verdict=$base/${6//\//_}.verdict
  while [ ! -e "$verdict" ]; do sleep 1; done
  copy_tree "$dir"
  if [ "$(cat "$verdict")" != pass ]; then
    echo "not run, its test fails on the unmutated tree" >"$dir/result"
    return
  fi
  if ! python3 dv/mutants/operators.py apply "$dir/$file" "$line" "$old" "$new"; then
    echo gone >"$dir/result"
    return
  fi
  (cd "$dir" && make test BUILD_DIR=build NAME="$test") >"$dir/test.log" 2>&1
  log=$(run_log "$dir" "$test")
  if [ ! -f "$(build_dir "$dir" "$test")/build.ok" ]; then
    echo "build-error" >"$dir/result"
  elif grep -q "^PASS " "$dir/test.log"; then
    echo survived >"$dir/result"
  elif grep -q "stopped by its time limit" "$log" 2>/dev/null; then
    echo timeout >"$dir/result"
  elif grep -qE "TEST FAILED|%Error|%Fatal|Assertion failed" "$log" 2>/dev/null; then
    # a failed check or the testbench watchdog; a run cut off by the clock says neither
    echo killed >"$dir/result"
  else
    echo "no verdict (crash)" >"$dir/result"
  fi

  # A killed mutant's models are of no further use and take about 200 MB each
  [ "$(cat "$dir/result")" != killed ] || rm -rf "$dir"/build/sim/*/obj "$dir"/build/sim/unit/*/obj
}
export -f run_one copy_tree run_log build_dir
export root out base=$out/base

# Rows to run
rows=$(awk -F'\t' '!/^#/ && $1 != "id" && NF >= 7' "$table" | while IFS=$'\t' read -r id file line old new unit test; do
  enabled "$unit" || continue
  [ $# = 0 ] || printf '%s\n' "$@" | grep -qxF "$id" || continue
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test"
done)
if [ -z "$rows" ]; then
  echo "no enabled mutant"
  exit 1
fi

# The text after ID on its line of a waiver or proof list
note_for() { awk -v id="$2" '$1 == id { $1 = ""; print substr($0, 2) }' "$1" 2>/dev/null; }

# Equivalence proofs
# Every listed proof starts now with one token, because the longest runs for minutes and
# nothing waits for it before the report. Its verdict counts only for a mutant that survives.
# They run beside the simulations. The first task of m56 took 434 s on a loaded machine and 176 s
# on an idle one, so each task gets 900 s rather than the 600 s that equiv/run.sh allows alone.
export EQUIV_TIMEOUT=${EQUIV_TIMEOUT:-900}
proofs=$out/proofs
rm -rf "$proofs"
mkdir -p "$proofs"
while IFS=$'\t' read -r id _; do
  [ -n "$(note_for dv/mutants/equivalent.txt "$id")" ] || continue
  {
    take
    dv/mutants/equiv/run.sh "$id" </dev/null >"$proofs/$id.log" 2>&1
    echo $? >"$proofs/$id.status"
    give
  } &
done <<<"$rows"

if [ -n "${MUTANT_AFTER:-}" ]; then
  while [ ! -e "$MUTANT_AFTER" ]; do sleep 2; done
fi

# Every test must pass on the unmutated tree before a mutant runs it. The base run of a test
# also fills the compiler cache that its mutants then hit for every module but their own, and
# they start as soon as it has passed.
copy_tree "$base"
tests=$(cut -f6 <<<"$rows" | sort -u)
for test in $tests; do
  key=$base/${test//\//_}
  {
    (cd "$base" && make test BUILD_DIR=build NAME="$test") >"$key.log" 2>&1
    if grep -qxF "PASS  $test" "$key.log"; then echo pass; else echo fail; fi >"$key.tmp"
    mv "$key.tmp" "$key.verdict"
  } &
done

# Tokens bound the real work, so every mutant can wait for them at once
printf '%s\n' "$rows" | tr '\t' '\037' |
  xargs -d '\n' -P "$(wc -l <<<"$rows")" -I{} bash -c 'IFS=$'"'"'\037'"'"' read -r a b c d e f <<<"$1"; run_one "$a" "$b" "$c" "$d" "$e" "$f"' _ {}

base_failed=0
for test in $tests; do
  if [ "$(cat "$base/${test//\//_}.verdict")" != pass ]; then
    echo "test $test fails on the unmutated tree, see $base/${test//\//_}.log"
    base_failed=1
  fi
done
if [ "$base_failed" = 1 ]; then
  wait
  exit 1
fi

# Report, once the proofs are done
wait
killed=0
open=0
equivalent=0
waived=0
while IFS=$'\t' read -r id file line old new test; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo missing)
  reason=$(note_for dv/mutants/waived.txt "$id")
  proved=$(note_for dv/mutants/equivalent.txt "$id")
  case $result in
    killed) killed=$((killed + 1)) ;;
    survived)
      # A listed proof counts only when its run passes now, and a failed one leaves the row open
      if [ -n "$proved" ]; then
        if [ "$(cat "$proofs/$id.status" 2>/dev/null)" = 0 ]; then
          result="survived, $proved"
          equivalent=$((equivalent + 1))
        else
          result="survived, equivalence proof failed ($proofs/$id.log)"
          open=$((open + 1))
        fi
      elif [ -n "$reason" ]; then
        result="survived, waived: $reason"
        waived=$((waived + 1))
      else
        open=$((open + 1))
      fi
      ;;
    *) open=$((open + 1)) ;;
  esac
  printf '%-4s %-10s %-28s %s\n' "$id" "$test" "$file:$line" "$result"
done <<<"$rows"
echo "$killed killed, $equivalent proved equivalent, $waived waived, $open open"
if [ "$waived" -gt 2 ]; then
  echo "more than two waived rows"
  exit 1
fi
[ "$open" = 0 ]
