#!/usr/bin/env bash
# Gate-level checks on netlists from the flow's synth step, in Icarus
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${BUILD_DIR:-$root/build}/gate
flow=${FLOW_HOME:-/opt/orfs/flow}
stdcells=$flow/platforms/asap7/verilog/stdcell

# Yosys abc stalls on a dumb terminal or a long TMPDIR
export TMPDIR=/tmp
case ${TERM:-dumb} in dumb) export TERM=xterm ;; esac

# units that drive the payload top's control outputs, and those outputs
declare -A controls=(
  [ith_csr]="s_axil_awready_o s_axil_wready_o s_axil_bvalid_o s_axil_arready_o s_axil_rvalid_o irq_o"
  [ith_ingest]="s_tready_o"
  [ith_mem]="m_axi_awvalid_o m_axi_wvalid_o m_axi_bready_o m_axi_arvalid_o m_axi_rready_o"
)

fail=0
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
done

# The packet test needs a top small enough for the flow and Icarus, which
# ith_payload_top and ith_core cannot give by parameters.
echo "packet test: FAILED, not run (no reduced top by parameters, see dv/gate/README.md)"
fail=1

exit $fail
