#!/usr/bin/env bash
# Layout of units through the stock flow, one at a time by default because
# detailed routing takes about 13 GB, then one summary line per run from
# syn/pnr_report.sh. A run is NAME:UNIT[:KEY=VALUE,...[:LIST]], the parameters
# going to the unit's top and LIST naming the file list under rtl/ of a
# sub-unit that has none of its own (rtl/UNIT.f by default).
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/pnr
flow=${FLOW_HOME:-/opt/orfs/flow}
parallel=${PNR_PARALLEL:-1}

# Yosys abc stalls on a dumb terminal or a long TMPDIR
export TMPDIR=/tmp
case ${TERM:-dumb} in dumb) export TERM=xterm ;; esac

if [ $# -gt 0 ]; then
  runs=("$@")
else
  runs=(
    ith_csr:ith_csr
    ith_mqc_cw12:ith_mqc:NumCw=12
    ith_specdwt_level:ith_specdwt_level::ith_specdwt.f
  )
fi

layout() {
  local name unit params list work
  IFS=: read -r name unit params list <<<"$1"
  work=$out/$name
  rm -rf "$work"
  mkdir -p "$work"
  echo "$unit ${params//,/ }" >"$work/run.txt"
  local start=$SECONDS
  make -C "$flow" DESIGN_CONFIG="$root/syn/pnr.mk" DESIGN_NAME="$unit" \
    DESIGN_NICKNAME="$name" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-4}" \
    VERILOG_TOP_PARAMS="${params//[,=]/ }" ITH_LIST="$root/rtl/${list:-$unit.f}" \
    >"$work/flow.log" 2>&1 || true
  echo "$((SECONDS - start))" >"$work/seconds.txt"
}

# PNR_PARALLEL layouts at a time
running=0
for run in "${runs[@]}"; do
  if [ "$running" -ge "$parallel" ]; then
    wait -n || true
    running=$((running - 1))
  fi
  layout "$run" &
  running=$((running + 1))
done
wait

names=()
for run in "${runs[@]}"; do names+=("${run%%:*}"); done
"$root/syn/pnr_report.sh" "${names[@]/#/$out/}"
