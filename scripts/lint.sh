#!/usr/bin/env bash
# Verilator -Wall and slang on each file list given; the top of a list is named
# after the list (rtl/ith_foo.f has the top ith_foo).
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
fail=0
for list in "$@"; do
  top=$(basename "$list" .f)
  case $top in ith_prims) continue ;; esac
  if ! verilator --lint-only -Wall -Irtl rtl/lint.vlt -F "$list" --top-module "$top" >/tmp/lint.$$ 2>&1; then
    echo "lint FAIL (verilator): $list"
    head -30 /tmp/lint.$$
    fail=1
  fi
  if ! slang -q -Irtl -F "$list" --top "$top" >/tmp/lint.$$ 2>&1; then
    echo "lint FAIL (slang): $list"
    head -30 /tmp/lint.$$
    fail=1
  fi
  [ $fail -eq 0 ] && echo "lint ok: $list"
done
rm -f /tmp/lint.$$
exit $fail
