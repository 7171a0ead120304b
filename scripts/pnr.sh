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
    ith_ingest_ctx1:ith_ingest:NumCtx=1
    ith_jobq_ctx2:ith_jobq:NumCtx=2
    # the weights of ith_mem (24'h212144, 28'h1121444) in decimal, because the
    # flow's shell lines break on a quote
    ith_mem_rd_ctx2:ith_mem_rd:NumCtx=2,Weight=2171204:ith_mem.f
    ith_mem_window_ctx2:ith_mem_window:NumCtx=2:ith_mem.f
    ith_mem_wr_ctx2:ith_mem_wr:NumCtx=2,Weight=17962052:ith_mem.f
    ith_pack_align:ith_pack_align::ith_pack.f
    ith_pack_bits:ith_pack_bits::ith_pack.f
    ith_pack_fetch:ith_pack_fetch::ith_pack.f
    ith_pack_items:ith_fifo:Width=104,Depth=32:ith_pack.f
    ith_pack_plan:ith_pack_plan::ith_pack.f
    ith_pack_portions:ith_fifo:Width=26,Depth=33:ith_pack.f
    ith_pack_read:ith_pack_read::ith_pack.f
    ith_pack_ring:ith_pack_ring::ith_pack.f
    ith_pack_setup:ith_pack_setup::ith_pack.f
    ith_pack_table:ith_pack_table::ith_pack.f
    ith_pack_walk:ith_pack_walk::ith_pack.f
    ith_rda_fin:ith_rda_fin::ith_rda.f
    ith_rda_hist:ith_rda_hist::ith_rda.f
    ith_rda_write:ith_rda_write::ith_rda.f
    ith_sched_ctx1:ith_sched:NumCtx=1
    ith_specdwt_level:ith_specdwt_level::ith_specdwt.f
    ith_treeprep_issue:ith_treeprep_issue::ith_treeprep.f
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
