#!/usr/bin/env bash
# Runs every proof task and fails unless each one passes
set -u
cd "$(dirname "$0")/.."
out=${BUILD_DIR:-build}/formal
mkdir -p "$out"
out=$(cd "$out" && pwd)
cd formal
status=0
for sby in rdd_rcm.sby rdd_stg_stagger.sby rdd_stg_clean.sby rdd_vsb.sby rdd_rbk.sby rdd_rpl.sby; do
  name=${sby%.sby}
  mode=$(awk '$1 == "mode" { print $2 }' "$sby")
  depth=$(awk '$1 == "depth" { print $2 }' "$sby")
  if [ "$mode" = "prove" ]; then
    kind="unbounded, k-induction depth $depth"
  else
    kind="bounded, depth $depth"
  fi
  rm -rf "${out:?}/$name"
  start=$(date +%s)
  timeout 900 sby -f -d "$out/$name" "$sby" >"$out/$name.log" 2>&1
  result=$(grep -o 'DONE ([A-Z]*' "$out/$name.log" | tail -1 | cut -c7-)
  took=$(($(date +%s) - start))
  if [ "$result" = "PASS" ]; then
    echo "PASS  $name ($kind, ${took} s)"
  else
    echo "FAIL  $name ($kind, ${result:-TIMEOUT}, ${took} s, see $out/$name.log)"
    status=1
  fi
done
exit $status
