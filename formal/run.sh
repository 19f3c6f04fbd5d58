#!/usr/bin/env bash
# Runs every proof task into build/formal and fails unless each one passes.
set -u
cd "$(dirname "$0")"
out=../build/formal
mkdir -p "$out"
status=0
for sby in rdd_rcm.sby rdd_stg_stagger.sby rdd_stg_clean.sby rdd_vsb.sby rdd_rbk.sby; do
  name=${sby%.sby}
  rm -rf "${out:?}/$name"
  timeout 900 sby -f -d "$out/$name" "$sby" >"$out/$name.log" 2>&1
  result=$(grep -o 'DONE ([A-Z]*' "$out/$name.log" | tail -1 | cut -c7-)
  if [ "$result" = "PASS" ]; then
    echo "PASS  $name"
  else
    echo "FAIL  $name (${result:-TIMEOUT})"
    status=1
  fi
done
exit $status
