#!/usr/bin/env bash
# Absolute paths of a unit's file list for synthesis, with the RAM wrappers
# replaced by their ASAP7 macro versions from this folder.
set -euo pipefail
syn=$(cd "$(dirname "$0")" && pwd)

expand() {
  local list=$1 dir line
  dir=$(cd "$(dirname "$list")" && pwd)
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    case $line in
      '') ;;
      -F\ * | -f\ *) expand "$dir/${line#-? }" ;;
      -*) ;;
      *) echo "$dir/$line" ;;
    esac
  done <"$list"
}

expand "$1" | while read -r file; do
  case $(basename "$file") in
    ith_ram_1p.sv | ith_ram_1r1w.sv) echo "$syn/$(basename "$file")" ;;
    *) echo "$file" ;;
  esac
done
