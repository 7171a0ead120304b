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

# one unit: its summary lines go to summary.txt, and its status is that of
# the run, and a negative slack before or after sizing fails it
synth_unit() {
  local unit=$1 work=$out/$1
  local results=$work/results/asap7/$unit/base
  mkdir -p "$work"

  # synthesis
  if ! make -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit" \
    WORK_HOME="$work" synth >"$work/flow.log" 2>&1; then
    echo "$unit: synthesis FAILED, see $work/flow.log"
    grep -m5 -iE "^error|error:" "$work/flow.log" || tail -5 "$work/flow.log"
    return 1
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
    return 1
  fi
  grep "^$unit: " "$work/sta.log" || true

  # the same after sizing, which separates slow macro pin loads from deep logic
  if ! openroad -no_init -no_splash -exit "$root/syn/sized.tcl" >"$work/sized.log" 2>&1; then
    echo "$unit: sized timing FAILED, see $work/sized.log"
    return 1
  fi
  grep "^$unit: " "$work/sized.log" || true

  # negative slack
  [ ! -s "$work/failing.txt" ] && [ ! -s "$work/sized_failing.txt" ]
}

# SYNTH_PARALLEL units at a time (4 by default, which with ith_bpc at 7.5 GB
# fits in 24 GB), and the summaries in the order of the list
parallel=${SYNTH_PARALLEL:-4}
running=0
for unit in "${units[@]}"; do
  if [ "$running" -ge "$parallel" ]; then
    wait -n || true
    running=$((running - 1))
  fi
  mkdir -p "$out/$unit"
  rm -f "$out/$unit/status.txt"
  ( status=0
    synth_unit "$unit" >"$out/$unit/summary.txt" 2>&1 || status=1
    echo $status >"$out/$unit/status.txt" ) &
  running=$((running + 1))
done
wait

fail=0
for unit in "${units[@]}"; do
  cat "$out/$unit/summary.txt"
  [ "$(cat "$out/$unit/status.txt" 2>/dev/null)" = 0 ] || fail=1
done
exit $fail
