#!/usr/bin/env bash
# Applies each enabled mutant to a copy of the tree and runs its test there.
# usage: dv/mutants/run.sh [ID...], from anywhere; MUTANT_JOBS and MUTANT_TIMEOUT tune it
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
out=${MUTANT_OUT:-$root/build/mutants}
jobs=${MUTANT_JOBS:-4}
limit=${MUTANT_TIMEOUT:-1200}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
mkdir -p "$out"

enabled() { grep -qxF "$1" "${MUTANT_UNITS:-dv/mutants/enabled_units.txt}" 2>/dev/null; }

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$1" -xf -
}

run_log() {
  case $2 in
    top/*) echo "$1/build/sim/top/${2#top/}.log" ;;
    *) echo "$1/build/sim/$2/run.log" ;;
  esac
}

# A copy runs one test; the verdict goes into its result file
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 dir=$out/$1 status
  copy_tree "$dir"
  if ! python3 dv/mutants/operators.py apply "$dir/$file" "$line" "$old" "$new"; then
    echo gone >"$dir/result"
    return
  fi
  (cd "$dir" && timeout "$limit" make test BUILD_DIR=build NAME="$test") >"$dir/test.log" 2>&1
  status=$?
  if [ $status = 124 ]; then
    echo timeout >"$dir/result"
  elif grep -q "build error" "$dir/build/sim/$test/run.log" 2>/dev/null ||
      { [[ $test == top/* ]] && [ ! -x "$dir/build/sim/top/obj/sim" ]; }; then
    echo "build-error" >"$dir/result"
  elif grep -q "^PASS " "$dir/test.log"; then
    echo survived >"$dir/result"
  elif grep -qE "TEST FAILED|%Error|%Fatal|Assertion failed" "$(run_log "$dir" "$test")" 2>/dev/null; then
    # a failed check or the testbench watchdog; a run cut off by the clock says neither
    echo killed >"$dir/result"
  else
    echo "no verdict (time-out or crash)" >"$dir/result"
  fi
}
export -f run_one copy_tree run_log
export root out limit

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

# Every test must pass on the unmutated tree first
base=$out/base
copy_tree "$base"
for test in $(cut -f6 <<<"$rows" | sort -u); do
  log=$base/$(tr / _ <<<"$test").log
  (cd "$base" && timeout "$limit" make test BUILD_DIR=build NAME="$test") >"$log" 2>&1
  if ! grep -q "^PASS " "$log"; then
    echo "test $test fails on the unmutated tree, see $base"
    exit 1
  fi
done

printf '%s\n' "$rows" | tr '\t' '\037' |
  xargs -d '\n' -P "$jobs" -I{} bash -c 'IFS=$'"'"'\037'"'"' read -r a b c d e f <<<"$1"; run_one "$a" "$b" "$c" "$d" "$e" "$f"' _ {}

# Report
# The text after ID on its line of a waiver or proof list
note_for() { awk -v id="$2" '$1 == id { $1 = ""; print substr($0, 2) }' "$1" 2>/dev/null; }

killed=0
open=0
equivalent=0
while IFS=$'\t' read -r id file line old new test; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo missing)
  reason=$(note_for dv/mutants/waived.txt "$id")
  proved=$(note_for dv/mutants/equivalent.txt "$id")
  case $result in
    killed) killed=$((killed + 1)) ;;
    survived)
      if [ -n "$proved" ] && dv/mutants/equiv/run.sh "$id" >"$out/$id/equiv.log" 2>&1; then
        result="survived, $proved"
        equivalent=$((equivalent + 1))
      elif [ -n "$reason" ]; then
        result="survived, waived: $reason"
      else
        open=$((open + 1))
      fi
      ;;
    *) open=$((open + 1)) ;;
  esac
  printf '%-4s %-10s %-28s %s\n' "$id" "$test" "$file:$line" "$result"
done <<<"$rows"
echo "$killed killed, $equivalent proved equivalent, $open open"
[ "$open" = 0 ]
