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
cores=${NUM_CORES:-2}
parallel=${PNR_PARALLEL:-$(( $(nproc) / cores > 0 ? $(nproc) / cores : 1 ))}
memory=${PNR_MEMORY_GB:-$(awk '$1 == "MemAvailable:" {print int($2 / 1048576) - 1}' /proc/meminfo)}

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

  # ith_bpc by the sub-units of a lane, none of which takes parameters
  ith_bpc_banks:ith_bpc_banks::ith_bpc.f
  ith_bpc_walk:ith_bpc_walk::ith_bpc.f
  ith_bpc_emit:ith_bpc_emit::ith_bpc.f
  ith_bpc_rate:ith_bpc_rate::ith_bpc.f
  ith_bpc_dist:ith_bpc_dist::ith_bpc.f
  # ith_bpc_close by its pieces, because its router held 15 GB a third of the
  # way through its first iteration
  ith_bpc_classes:ith_bpc_classes::ith_bpc.f
  ith_bpc_report:ith_bpc_report::ith_bpc.f
  ith_bpc_store:ith_bpc_store::ith_bpc.f
  ith_bpc_burst:ith_bpc_burst::ith_bpc.f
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

# Peak memory in GB of detailed routing, the largest step, as measured on the
# last run of each, or estimated from its violations after the first
# iteration where the router was killed, or guessed from the cells and
# macros of runs not yet routed (pack align, fetch and bpc classes, burst,
# store, report). Every step before it stays under about 4 GB, and a run
# missing here is given 10.
declare -A route_gb=(
  [ith_csr]=13 [ith_ingest_ctx1]=21 [ith_jobq_ctx2]=8 [ith_mqc_cw12]=13
  [ith_sched_ctx1]=10 [ith_mem_rd_ctx2]=11 [ith_mem_window_ctx2]=4
  [ith_mem_wr_ctx2]=15 [ith_rda_hull]=15 [ith_rda_fin]=5 [ith_rda_hist]=7
  [ith_rda_write]=2 [ith_rda_walk]=3 [ith_rda_fetch]=6 [ith_pack_setup]=4
  [ith_pack_ring]=8 [ith_treeprep_map]=19 [ith_treeprep_issue]=2
  [ith_specdwt_level]=5 [ith_specdwt_store_d128]=8 [ith_hdwt_lift_d512]=17
  [ith_hdwt_drain]=17 [ith_vdwt_share]=5 [ith_vdwt_read]=7
  [ith_vdwt_write_ctx2]=18 [ith_bpc_banks]=15 [ith_bpc_walk]=16
  [ith_bpc_emit]=2 [ith_bpc_rate]=5 [ith_bpc_dist]=3 [ith_pack_bits]=3
  [ith_pack_align]=4 [ith_pack_fetch]=6 [ith_bpc_classes]=4 [ith_bpc_burst]=6
  [ith_bpc_store]=6 [ith_bpc_report]=10
)
before_route_gb=4

# A step starts once its estimate fits in PNR_MEMORY_GB beside the steps
# running, because two routers of 13 GB on one machine get one of them killed.
# A step that alone exceeds the budget starts when nothing else runs.
tickets=$out/.memory
rm -rf "$tickets"
mkdir -p "$tickets"

take_memory() {
  local used
  while :; do
    exec 8>"$tickets.lock"
    flock 8
    used=$(find "$tickets" -type f -exec cat {} + | awk '{sum += $1} END {print sum + 0}')
    if [ $((used + $1)) -le "$memory" ] || [ "$used" -eq 0 ]; then
      echo "$1" >"$tickets/$BASHPID"
      exec 8>&-
      return
    fi
    exec 8>&-
    sleep 20
  done
}

layout() {
  local name unit params files defines work flow_args target gb start
  local seconds=0 status=0
  IFS=: read -r name unit params files defines <<<"$1"
  work=$out/$name
  rm -rf "$work"
  mkdir -p "$work"
  echo $unit ${params//,/ } ${defines//,/ } >"$work/run.txt"
  flow_args=(-C "$flow" DESIGN_CONFIG="$root/syn/pnr.mk" DESIGN_NAME="$unit"
    DESIGN_NICKNAME="$name" WORK_HOME="$work" NUM_CORES="$cores"
    VERILOG_TOP_PARAMS="${params//[,=]/ }" ITH_LIST="$root/rtl/${files:-$unit.f}"
    VERILOG_DEFINES="$(for d in ${defines//,/ }; do printf -- '-D%s ' "$d"; done)")

  # up to global routing, then the rest with the router's memory held
  for target in grt finish; do
    gb=$before_route_gb
    [ $target = finish ] && gb=${route_gb[$name]:-10}
    take_memory "$gb"
    start=$SECONDS
    /usr/bin/time -f %M -a -o "$work/peak_kb.txt" \
      make "${flow_args[@]}" $target >>"$work/flow.log" 2>&1 || status=$?
    seconds=$((seconds + SECONDS - start))
    rm -f "$tickets/$BASHPID"
    [ $status -eq 0 ] || break
  done
  echo "$seconds" >"$work/seconds.txt"
}

# up to PNR_PARALLEL layouts at a time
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
