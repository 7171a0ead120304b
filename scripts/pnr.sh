#!/usr/bin/env bash
# Layout of units through the stock flow, then one summary line per run from
# syn/pnr_report.sh. A run is NAME:UNIT[:PARAMS[:LIST[:DEFINES]]], where
# PARAMS (KEY=VALUE,...) go to the unit's top, LIST names the file list under
# rtl/ (rtl/UNIT.f by default) and DEFINES (KEY=VALUE,...) set the package
# sizes. Arguments are runs, PNR_RUNS picks runs of the list below by name,
# and with neither the whole list is run.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/pnr
flow=${FLOW_HOME:-/opt/orfs/flow}
parallel=${PNR_PARALLEL:-1}

# Yosys abc stalls on a dumb terminal or a long TMPDIR
export TMPDIR=/tmp
case ${TERM:-dumb} in dumb) export TERM=xterm ;; esac

list=(
  # whole units
  ith_csr:ith_csr
  ith_ingest_ctx1:ith_ingest:NumCtx=1
  ith_jobq_ctx2:ith_jobq:NumCtx=2
  ith_mqc_cw12:ith_mqc:NumCw=12
  ith_sched_ctx1:ith_sched:NumCtx=1

  # ith_mem by its sides, with the weights of ith_mem (24'h212144 and
  # 28'h1121444) in decimal because the flow's shell lines break on a quote
  ith_mem_rd_ctx2:ith_mem_rd:NumCtx=2,Weight=2171204:ith_mem.f
  ith_mem_window_ctx2:ith_mem_window:NumCtx=2:ith_mem.f
  ith_mem_wr_ctx2:ith_mem_wr:NumCtx=2,Weight=17962052:ith_mem.f

  # ith_rda by its stages
  ith_rda_hull:ith_rda_hull::ith_rda.f
  ith_rda_fin:ith_rda_fin::ith_rda.f
  ith_rda_hist:ith_rda_hist::ith_rda.f
  ith_rda_write:ith_rda_write::ith_rda.f
  ith_rda_walk:ith_rda_walk::ith_rda.f
  ith_rda_fetch:ith_rda_fetch::ith_rda.f

  # ith_pack by its stages, with ith_pack_stream by its own
  ith_pack_setup:ith_pack_setup::ith_pack.f
  ith_pack_walk:ith_pack_walk::ith_pack.f
  ith_pack_fetch:ith_pack_fetch::ith_pack.f
  ith_pack_table:ith_pack_table::ith_pack.f
  ith_pack_bits:ith_pack_bits::ith_pack.f
  ith_pack_keep:ith_pack_keep::ith_pack.f
  ith_pack_plan:ith_pack_plan::ith_pack.f
  ith_pack_read:ith_pack_read::ith_pack.f
  ith_pack_align:ith_pack_align::ith_pack.f
  ith_pack_ring:ith_pack_ring::ith_pack.f

  # the pieces of the four largest blocks and of ith_treeprep
  ith_treeprep_map:ith_treeprep_map::ith_treeprep.f
  ith_treeprep_issue:ith_treeprep_issue::ith_treeprep.f
  ith_specdwt_level:ith_specdwt_level::ith_specdwt.f
  ith_specdwt_store_d128:ith_specdwt_store:Depth=128:ith_specdwt.f
  ith_hdwt_lift_d512:ith_hdwt_lift:Depth=512:ith_hdwt.f
  ith_hdwt_drain:ith_hdwt_drain:NumCtx=4,NumEntries=384,FifoDepth=256:ith_hdwt.f
  ith_vdwt_share:ith_vdwt_share:NumCtx=4:ith_vdwt.f
  ith_vdwt_read:ith_vdwt_read:NumCtx=4:ith_vdwt.f
  ith_vdwt_write_ctx2:ith_vdwt_write:NumCtx=2:ith_vdwt.f
  ith_bpc_walk:ith_bpc_walk::ith_bpc.f
  ith_bpc_rate:ith_bpc_rate::ith_bpc.f
)

if [ $# -gt 0 ]; then
  runs=("$@")
elif [ -n "${PNR_RUNS:-}" ]; then
  runs=()
  for name in ${PNR_RUNS//,/ }; do
    found=
    for run in "${list[@]}"; do
      [ "${run%%:*}" = "$name" ] && found=$run
    done
    if [ -z "$found" ]; then
      echo "pnr: no run named $name" >&2
      exit 1
    fi
    runs+=("$found")
  done
else
  runs=("${list[@]}")
fi

layout() {
  local name unit params files defines work
  IFS=: read -r name unit params files defines <<<"$1"
  work=$out/$name
  rm -rf "$work"
  mkdir -p "$work"
  echo $unit ${params//,/ } ${defines//,/ } >"$work/run.txt"
  local start=$SECONDS
  /usr/bin/time -f %M -o "$work/peak_kb.txt" \
    make -C "$flow" DESIGN_CONFIG="$root/syn/pnr.mk" DESIGN_NAME="$unit" \
    DESIGN_NICKNAME="$name" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}" \
    VERILOG_TOP_PARAMS="${params//[,=]/ }" ITH_LIST="$root/rtl/${files:-$unit.f}" \
    VERILOG_DEFINES="$(for d in ${defines//,/ }; do printf -- '-D%s ' "$d"; done)" \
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
