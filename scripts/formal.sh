#!/usr/bin/env bash
# Runs every SymbiYosys proof under dv/formal; a proof that errors, times out
# or is left undecided counts as failed.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/formal
limit=${FORMAL_TIMEOUT:-900}
mkdir -p "$out"
export TMPDIR=/tmp

passed=0
failed=0
for sby in "$root"/dv/formal/*/*.sby; do
  name=$(basename "$sby" .sby)
  engine=$(awk '/^\[engines\]/ {getline; print; exit}' "$sby")
  mode=$(awk '$1 == "mode" {print $2; exit}' "$sby")
  depth=$(awk '$1 == "depth" {print $2; exit}' "$sby")
  if [ "$mode" = prove ]; then
    extent=unbounded
  else
    extent="depth ${depth:-20}"
  fi

  (cd "$(dirname "$sby")" && timeout "$limit" sby -f -d "$out/$name" "$(basename "$sby")") \
    >"$out/$name.log" 2>&1
  rc=$?

  if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$out/$name.log"; then
    echo "PASS $name ($engine, $extent)"
    passed=$((passed + 1))
  else
    echo "FAIL $name"
    failed=$((failed + 1))
  fi
done

echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ]
