#!/usr/bin/env bash
# Runs every SymbiYosys proof under dv/formal; a proof that errors, times out
# or is left undecided counts as failed. formal.sh [-j N] runs N proofs at a
# time (all of them by default).
#
# The limit is CPU time, FORMAL_TIMEOUT seconds for each solver process, so
# that a proof does not fail because CI runs other steps beside it; three
# times that in wall-clock time stops a proof that waits without running.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/formal
limit=${FORMAL_TIMEOUT:-900}
jobs=0
while [ $# -gt 0 ]; do
  case $1 in
    -j) jobs=$2; shift 2 ;;
    *) echo "formal.sh: unknown option $1"; exit 1 ;;
  esac
done
mkdir -p "$out"
rm -f "$out"/*.rc
export TMPDIR=/tmp

# Longest first, by the seconds each took in the last run here. A clean clone
# has no times, so the proofs known to take minutes lead in that order.
proofs=("$root"/dv/formal/*/*.sby)
[ "$jobs" -gt 0 ] || jobs=${#proofs[@]}
durations=$out/durations
touch "$durations"
slow=(sched_once mutant_m06 mem_io mem_window ring_forward mem_quota_wr mem_quota)
for sby in "${proofs[@]}"; do
  name=$(basename "$sby" .sby)
  seconds=$(awk -v t="$name" '$1 == t {print $2}' "$durations")
  if [ -z "$seconds" ]; then
    seconds=0
    for i in "${!slow[@]}"; do
      [ "${slow[$i]}" = "$name" ] && seconds=$((100000 - i))
    done
  fi
  echo "$seconds $sby"
done | sort -k1,1nr | cut -d' ' -f2- >"$out/order"
rm -f "$out"/*.time

export out limit
xargs -P "$jobs" -d '\n' -n 1 bash -c '
  sby=$0
  name=$(basename "$sby" .sby)
  start=$SECONDS
  (
    ulimit -t "$limit"
    cd "$(dirname "$sby")" && timeout "$((3 * limit))" sby -f -d "$out/$name" "$(basename "$sby")"
    echo $? >"$out/$name.rc"
  ) >"$out/$name.log" 2>&1
  echo "$name $((SECONDS - start))" >"$out/$name.time"' <"$out/order"
cat "$out"/*.time >"$durations" 2>/dev/null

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
  seconds=$(awk -v t="$name" '$1 == t {print $2}' "$durations")

  if [ "$(cat "$out/$name.rc" 2>/dev/null)" = 0 ] && grep -q "DONE (PASS" "$out/$name.log"; then
    echo "PASS $name ($engine, $extent, ${seconds:-?} s)"
    passed=$((passed + 1))
  else
    echo "FAIL $name (${seconds:-?} s)"
    failed=$((failed + 1))
  fi
done

echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ]
