#!/usr/bin/env bash
# Yosys elaboration of one design: fails on any latch, combinational loop,
# undriven or multiply driven net.
set -euo pipefail
list=$1
top=$2
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/elab
mkdir -p "$out"
export TMPDIR=/tmp
yosys -q -l "$out/$top.log" -p "
  read_slang -DSYNTHESIS -I$root/rtl -F $root/$list --top $top;
  hierarchy -check -top $top;
  proc;
  flatten;
  opt_clean;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  check -assert;
  stat" >/dev/null
cells=$(grep -E "^ +[0-9]+ cells$" "$out/$top.log" | tail -1 | awk '{print $1}')
echo "elab ok: $top, ${cells:-unknown} cells before synthesis"
