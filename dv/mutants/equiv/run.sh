#!/usr/bin/env bash
# Equivalence proof of one mutant: builds the mutated copy of its module and runs every task of
# ID.sby, a miter of the original against the copy, whose module name gets the suffix _ID.
# usage: dv/mutants/equiv/run.sh ID
set -uo pipefail
cd "$(dirname "$0")"
id=$1
root=../../..
out=$root/build/mutants/equiv
fail() {
  echo "$id: $*"
  exit 1
}

[ -f "$id.sby" ] || fail "no proof $id.sby"

# Only an unbounded proof counts
modes=$(awk '$1 == "mode" || $2 == "mode" { print $NF }' "$id.sby" | sort -u)
[ "$modes" = prove ] || fail "$id.sby must run mode prove only, it has: ${modes:-no mode}"

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || fail "no row in mutants.tsv"
IFS=$'\t' read -r _ file line old new _ _ <<<"$row"
module=$(basename "$file" .v)
copy=${module}_$id.v
made=("$copy")
trap 'rm -f "${made[@]}"' EXIT
cp "$root/$file" "$copy"
python3 "$root/dv/mutants/operators.py" apply "$copy" "$line" "$old" "$new" || fail "row does not apply"
sed -i "s/^module $module (/module ${module}_$id (/" "$copy"
grep -q "^module ${module}_$id (" "$copy" || fail "module $module not renamed"

# Enclosing modules named in ID.parents get the suffix too and instantiate the renamed copies
renamed=("$module")
if [ -f "$id.parents" ]; then
  while read -r parent; do
    [ -n "$parent" ] || continue
    name=$(basename "$parent" .v)
    cp "$root/$parent" "${name}_$id.v"
    made+=("${name}_$id.v")
    sed -i "s/^module $name (/module ${name}_$id (/" "${name}_$id.v"
    for inner in "${renamed[@]}"; do
      sed -i -E "s/^(\s*)$inner(\s+(#|u_))/\1${inner}_$id\2/" "${name}_$id.v"
      grep -qE "^\s*${inner}_$id\s" "${name}_$id.v" || fail "$name does not instantiate $inner"
    done
    renamed+=("$name")
  done <"$id.parents"
fi

# Every task must report PASS. A failed or undecided proof, a timeout and a crash all fail.
mkdir -p "$out"
rm -rf "${out:?}/$id"_*
tasks=$(awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $1 }' "$id.sby")
status=0
for task in ${tasks:-""}; do
  name=$id${task:+_$task}
  start=$(date +%s)
  # shellcheck disable=SC2086
  TMPDIR=/tmp timeout "${EQUIV_TIMEOUT:-600}" sby -f -d "$out/$name" "$id.sby" $task \
    >"$out/$name.log" 2>&1
  took=$(($(date +%s) - start))
  result=$(awk '{ print $1; exit }' "$out/$name/status" 2>/dev/null)
  if [ "$result" = PASS ] && grep -q 'DONE (PASS, rc=0)' "$out/$name.log"; then
    echo "PASS  $name ($took s)"
  else
    echo "FAIL  $name (${result:-no status, timeout or crash}, $took s, see $out/$name.log)"
    status=1
  fi
done
exit $status
