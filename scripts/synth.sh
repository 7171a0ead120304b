#!/usr/bin/env bash
# ASAP7 synthesis and slow-corner timing of the units named, or of every file
# list in rtl/ when none is named
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/synth
flow=${FLOW_HOME:-/opt/orfs/flow}

# Yosys abc stalls on a dumb terminal or a long TMPDIR
export TMPDIR=/tmp
case ${TERM:-dumb} in dumb) export TERM=xterm ;; esac

if [ $# -gt 0 ]; then
  units=("$@")
else
  units=()
  for list in "$root"/rtl/ith_*.f; do
    unit=$(basename "$list" .f)
    case $unit in ith_prims | ith_core | ith_payload_top | ith_archive_top) ;; *) units+=("$unit") ;; esac
  done
fi

fail=0
for unit in "${units[@]}"; do
  work=$out/$unit
  results=$work/results/asap7/$unit/base
  mkdir -p "$work"

  # synthesis
  if ! make -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit" \
    WORK_HOME="$work" synth >"$work/flow.log" 2>&1; then
    echo "$unit: synthesis FAILED, see $work/flow.log"
    grep -m5 -iE "^error|error:" "$work/flow.log" || tail -5 "$work/flow.log"
    fail=1
    continue
  fi

  # timing at the slow corner, ideal clock, no wires
  export ITH_UNIT=$unit ITH_REPORTS=$work ITH_SDC=$root/syn/constraint.sdc
  export ITH_NETLIST=$results/1_2_yosys.v ITH_ODB=$results/1_synth.odb
  ITH_LIBS=$(make -s --no-print-directory -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$unit" WORK_HOME="$work" print-WC_LIB_FILES | sed "s/^WC_LIB_FILES: //")
  export ITH_LIBS
  if ! sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$work/sta.log" 2>&1; then
    echo "$unit: timing FAILED, see $work/sta.log"
    tail -5 "$work/sta.log"
    fail=1
    continue
  fi
  grep "^$unit: " "$work/sta.log" || true

  # the same after sizing, which separates slow macro pin loads from deep logic
  if ! openroad -no_init -no_splash -exit "$root/syn/sized.tcl" >"$work/sized.log" 2>&1; then
    echo "$unit: sized timing FAILED, see $work/sized.log"
    fail=1
    continue
  fi
  grep "^$unit: " "$work/sized.log" || true

  # negative slack fails the run, after every unit has been reported
  [ -s "$work/failing.txt" ] && fail=1
done
exit $fail
