#!/usr/bin/env bash
# Runs every SymbiYosys proof under dv/formal; a proof that errors, times out
# or is left undecided counts as failed.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/formal
limit=${FORMAL_TIMEOUT:-900}
mkdir -p "$out"
rm -f "$out"/*.rc
export TMPDIR=/tmp

# every proof runs at once, each in its own folder and log
proofs=("$root"/dv/formal/*/*.sby)
for sby in "${proofs[@]}"; do
  name=$(basename "$sby" .sby)
  (
    cd "$(dirname "$sby")" && timeout "$limit" sby -f -d "$out/$name" "$(basename "$sby")"
    echo $? >"$out/$name.rc"
  ) >"$out/$name.log" 2>&1 &
done
wait

passed=0
failed=0
for sby in "${proofs[@]}"; do
  name=$(basename "$sby" .sby)
  engine=$(awk '/^\[engines\]/ {getline; print; exit}' "$sby")
  mode=$(awk '$1 == "mode" {print $2; exit}' "$sby")
  depth=$(awk '$1 == "depth" {print $2; exit}' "$sby")
  if [ "$mode" = prove ]; then
    extent=unbounded
  else
    extent="depth ${depth:-20}"
  fi

  if [ "$(cat "$out/$name.rc" 2>/dev/null)" = 0 ] && grep -q "DONE (PASS" "$out/$name.log"; then
    echo "PASS $name ($engine, $extent)"
    passed=$((passed + 1))
  else
    echo "FAIL $name"
    failed=$((failed + 1))
  fi
done

echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ]
