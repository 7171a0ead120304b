#!/usr/bin/env bash
# Gate-level checks on netlists from the flow's synth step, in Icarus
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${BUILD_DIR:-$root/build}/gate
flow=${FLOW_HOME:-/opt/orfs/flow}
stdcells=$flow/platforms/asap7/verilog/stdcell
liberty=$flow/platforms/asap7/lib/NLDM/asap7sc7p5t

# Yosys abc stalls on a dumb terminal or a long TMPDIR
export TMPDIR=/tmp
case ${TERM:-dumb} in dumb) export TERM=xterm ;; esac

fail=0

# Tiling of the synthesis RAM wrappers against a plain array, with a flop limit
# of 64 bits so that both the flop and the macro branch are taken
mkdir -p "$out/tiling"
if verilator --binary --timing --assert -j "${VERILATOR_JOBS:-2}" -O1 -Wno-fatal \
  -DITH_MAX_FLOP_BITS=64 "$root/syn/ith_ram_1p.sv" "$root/syn/ith_ram_1r1w.sv" \
  "$root/dv/gate/fakeram.v" "$root/dv/gate/tb_ram_tiling.sv" --top-module tb_ram_tiling \
  -Mdir "$out/tiling/obj" >"$out/tiling/build.log" 2>&1 &&
  "$out/tiling/obj/Vtb_ram_tiling" >"$out/tiling/run.log" 2>&1 &&
  grep -q "^PASS" "$out/tiling/run.log"; then
  echo "RAM tiling: passed ($(grep -m1 "^PASS" "$out/tiling/run.log" | cut -d' ' -f2-))"
else
  echo "RAM tiling: FAILED, see $out/tiling"
  fail=1
fi

# Packet test of a reduced payload top. The sizes below are read by ith_pkg
# in place of the product's, in the RTL run, the synthesis and the netlist run.
sizes="-DITH_NUM_PORTS=2 -DITH_NUM_LANES=2 -DITH_MAX_WIDTH=32 -DITH_MAX_BANDS=16"
top=ith_payload_top
work=$out/$top
netlist=$work/results/asap7/$top/base/1_2_yosys.v
mkdir -p "$work"

packet_run() {
  local label=$1 dir=$2
  shift 2
  "$@" +dir="$dir" >"$dir/run.log" 2>&1
  python3 "$root/dv/gate/compare_ring.py" --dir "$dir" >>"$dir/run.log" 2>&1
  if grep -q "^TEST PASSED" "$dir/run.log" && grep -q "^PACKETS PASSED" "$dir/run.log" &&
    ! grep -q "FAILED" "$dir/run.log"; then
    echo "$label: passed ($(grep -m1 "packets after" "$dir/run.log"))"
  else
    echo "$label: FAILED, see $dir/run.log"
    grep -m5 "FAILED\|^X on\|first difference" "$dir/run.log"
    fail=1
  fi
}

cases=(gate_w16_nb4_h8_97 gate_w16_nb8_h8_53)
for case in "${cases[@]}"; do
  mkdir -p "$work/$case"
  if ! python3 "$root/dv/gate/packet_case.py" --out "$work/$case" --case "$case" \
    >"$work/$case/gen.log" 2>&1; then
    echo "$case: stimulus FAILED, see $work/$case/gen.log"
    fail=1
  fi
done

# the same bench on the RTL first, so that a netlist failure is the netlist's
if verilator --binary --timing --assert -j "${VERILATOR_JOBS:-2}" -O1 -Wno-fatal -Wno-lint \
  -Wno-style --x-assign unique --x-initial unique $sizes -I"$root/rtl" \
  -F "$root/rtl/$top.f" "$root/dv/gate/tb_gate_top.sv" --top-module tb_gate_top \
  -Mdir "$work/rtl_obj" >"$work/rtl_build.log" 2>&1; then
  for case in "${cases[@]}"; do
    mkdir -p "$work/rtl/$case"
    cp "$work/$case"/{bench.txt,regs_0.txt,sensor_0.hex,packets_0.hex} "$work/rtl/$case/"
    packet_run "$case on the RTL" "$work/rtl/$case" "$work/rtl_obj/Vtb_gate_top" \
      +verilator+rand+reset+2
  done
else
  echo "packet test: RTL build FAILED, see $work/rtl_build.log"
  fail=1
fi

# synthesis of the reduced top with the gate settings on top of the product's
start=$SECONDS
if ! make -C "$flow" DESIGN_CONFIG="$root/syn/gate.mk" DESIGN_NAME="$top" \
  WORK_HOME="$work" GATE_SIZES="$sizes" synth \
  >>"$work/flow.log" 2>&1 || [ ! -s "$netlist" ]; then
  echo "$top (reduced): synthesis FAILED, see $work/flow.log"
  fail=1
else
  cells=$(grep -E "cells$" "$work/reports/asap7/$top/base/synth_stat.txt" | tail -1 | xargs)
  echo "$top (reduced): $cells, synthesized in $((SECONDS - start)) s"

  # The netlist in Icarus, every flop and macro word starting at X. The vendor
  # cell models would need about 14 GB to compile here, so each gate becomes a
  # primitive built from its Liberty function (inline_cells.py).
  if python3 "$root/dv/gate/inline_cells.py" "$netlist" -o "$work/netlist_gates.v" \
    "$liberty"_{AO,OA,SIMPLE}_RVT_TT_nldm_211120.lib.gz \
    "$liberty"_INVBUF_RVT_TT_nldm_220122.lib.gz "$liberty"_SEQ_RVT_TT_nldm_220123.lib \
    >"$work/iverilog.log" 2>&1 &&
    iverilog -g2012 $sizes -o "$work/packet.vvp" "$root/dv/gate/tb_gate_top.sv" \
      "$work/netlist_gates.v" "$root/dv/gate/fakeram.v" >>"$work/iverilog.log" 2>&1; then
    for case in "${cases[@]}"; do
      mkdir -p "$work/gate/$case"
      cp "$work/$case"/{bench.txt,regs_0.txt,sensor_0.hex,packets_0.hex} "$work/gate/$case/"
      start=$SECONDS
      packet_run "$case on the netlist" "$work/gate/$case" vvp -n "$work/packet.vvp"
      echo "  $((SECONDS - start)) s in Icarus"
    done
  else
    echo "packet test: netlist build FAILED, see $work/iverilog.log"
    fail=1
  fi
fi

# units that drive the payload top's control outputs, and those outputs
declare -A controls=(
  [ith_csr]="s_axil_awready_o s_axil_wready_o s_axil_bvalid_o s_axil_arready_o s_axil_rvalid_o irq_o"
  [ith_ingest]="s_tready_o"
  [ith_mem]="m_axi_awvalid_o m_axi_wvalid_o m_axi_bready_o m_axi_arvalid_o m_axi_rready_o"
)

for unit in ith_csr ith_ingest ith_mem; do
  work=$out/$unit
  netlist=$work/results/asap7/$unit/base/1_2_yosys.v
  mkdir -p "$work"

  # synthesis, skipped by the flow when the netlist is up to date
  if ! make -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit" \
    WORK_HOME="$work" synth >>"$work/flow.log" 2>&1 || [ ! -s "$netlist" ]; then
    echo "$unit: synthesis FAILED, see $work/flow.log"
    fail=1
    continue
  fi

  # reset from X with idle inputs
  # shellcheck disable=SC2086
  if ! python3 "$root/dv/gate/xcheck.py" "$netlist" "$unit" ${controls[$unit]} \
    -o "$work/tb_xcheck.v" ||
    ! iverilog -g2005 -o "$work/xcheck.vvp" "$work/tb_xcheck.v" "$netlist" \
      "$root/dv/gate/fakeram.v" "$stdcells"/*RVT*.v "$stdcells/empty.v" \
      >"$work/iverilog.log" 2>&1; then
    echo "$unit: X check build FAILED, see $work/iverilog.log"
    fail=1
    continue
  fi
  vvp -n "$work/xcheck.vvp" >"$work/xcheck.log" 2>&1
  if grep -q "^PASS" "$work/xcheck.log"; then
    echo "$unit: X check passed (${controls[$unit]// /, } known after reset)"
  else
    echo "$unit: X check FAILED, see $work/xcheck.log"
    grep -m5 "^X on\|^FAIL" "$work/xcheck.log"
    fail=1
  fi

  # the gates of inline_cells.py against the vendor models, on random inputs
  python3 "$root/dv/gate/trace_bench.py" "$netlist" "$unit" -o "$work/tb_trace.v"
  python3 "$root/dv/gate/inline_cells.py" "$netlist" -o "$work/netlist_gates.v" \
    "$liberty"_{AO,OA,SIMPLE}_RVT_TT_nldm_211120.lib.gz \
    "$liberty"_INVBUF_RVT_TT_nldm_220122.lib.gz "$liberty"_SEQ_RVT_TT_nldm_220123.lib \
    >"$work/trace.log" 2>&1
  iverilog -g2005 -o "$work/trace_cells.vvp" "$work/tb_trace.v" "$netlist" \
    "$root/dv/gate/fakeram.v" "$stdcells"/*RVT*.v "$stdcells/empty.v" >>"$work/trace.log" 2>&1
  iverilog -g2005 -o "$work/trace_gates.vvp" "$work/tb_trace.v" "$work/netlist_gates.v" \
    "$root/dv/gate/fakeram.v" >>"$work/trace.log" 2>&1
  vvp -n "$work/trace_cells.vvp" >"$work/trace_cells.txt" 2>>"$work/trace.log"
  vvp -n "$work/trace_gates.vvp" >"$work/trace_gates.txt" 2>>"$work/trace.log"
  samples=$(grep -c " [01xz]*$" "$work/trace_cells.txt")
  if [ "$samples" -gt 0 ] && cmp -s "$work/trace_cells.txt" "$work/trace_gates.txt"; then
    echo "$unit: gates equal to the cell models ($samples output samples," \
      "$(grep -o x "$work/trace_cells.txt" | wc -l) X bits)"
  else
    echo "$unit: gates DIFFER from the cell models, see $work/trace_*.txt"
    fail=1
  fi
done

exit $fail
