#!/usr/bin/env bash
# Runs every proof and cover task, a few at a time, and fails unless each one passes
set -u
cd "$(dirname "$0")/.."
out=${BUILD_DIR:-build}/formal
mkdir -p "$out"
out=$(cd "$out" && pwd)
cd formal

# FILE or FILE:TASK, longest first
tasks=(rdd_vsb_merge:data rdd_vsb_merge:prove rdd_rcm:prove rdd_vsb:prove rdd_vsb_vote:prove
  rdd_stg_vote:prove rdd_stg_clean:prove rdd_rcm:cover rdd_stg_vote:cover rdd_vsb_vote:cover
  rdd_stg_vote_dual:cover rdd_stg_clean:cover rdd_vsb:cover rdd_vsb_merge:cover
  rdd_stg_vote_dual:prove rdd_stg_stagger rdd_stg_stagger_triple rdd_rbk_triple:prove
  rdd_rbk_triple:cover rdd_rbk rdd_rpl)

# Option KEY of TASK in FILE; a "task: key value" line wins over "key value"
option() {
  awk -v key="$3" -v task="$2:" '$1 == key && !set { v = $2 }
    $1 == task && $2 == key { v = $3; set = 1 } END { print v }' "$1"
}

run_task() {
  local file=${1%%:*}.sby task= name=${1/:/_} mode depth result kind start took covers steps log
  [ "$1" = "${1%%:*}" ] || task=${1#*:}
  mode=$(option "$file" "$task" mode)
  depth=$(option "$file" "$task" depth)
  log=$out/$name.log
  rm -rf "${out:?}/$name"
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout 1800 sby -f -d "$out/$name" "$file" $task >"$log" 2>&1
  took=$(($(date +%s) - start))
  result=$(grep -o 'DONE ([A-Z]*' "$log" 2>/dev/null | tail -1 | cut -c7-)
  case $mode in
    prove) kind="unbounded, k-induction depth $depth" ;;
    bmc) kind="bounded, depth $depth" ;;
    cover)
      # A cover reached by two traces is listed twice
      covers=$(grep -o 'summary: *reached cover statement [^ ]*' "$log" 2>/dev/null | sort -u | wc -l)
      steps=$(grep -o 'summary: *reached cover statement.* step [0-9]*' "$log" 2>/dev/null |
        awk '{ print $NF }' | sort -n | tail -1)
      kind="cover, ${covers:-0} reached by step ${steps:-none} of $depth"
      # An unreached or missing cover fails the task whatever sby says
      if grep -qi 'unreached cover' "$log" 2>/dev/null || [ "${covers:-0}" -eq 0 ]; then
        result=${result:+$result, }UNREACHED
      fi
      ;;
    *) kind="unknown mode '$mode'" result=${result:+$result, }UNPARSED ;;
  esac
  if [ "$result" = "PASS" ]; then
    echo "PASS  $name ($kind, ${took} s)" >"$out/$name.result"
  else
    echo "FAIL  $name ($kind, ${result:-TIMEOUT}, ${took} s, see $log)" \
      >"$out/$name.result"
  fi
}

for entry in "${tasks[@]}"; do
  rm -f "$out/${entry/:/_}.result"
  while [ "$(jobs -rp | wc -l)" -ge "${FORMAL_JOBS:-3}" ]; do wait -n; done
  run_task "$entry" &
done
wait

status=0
for entry in "${tasks[@]}"; do
  if [ -s "$out/${entry/:/_}.result" ]; then
    cat "$out/${entry/:/_}.result"
    grep -q '^PASS' "$out/${entry/:/_}.result" || status=1
  else
    echo "FAIL  ${entry/:/_} (no result)"
    status=1
  fi
done
exit $status
