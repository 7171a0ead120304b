#!/usr/bin/env bash
# Build and run one testbench: run_unit.sh NAME [SEED]; BUILD_ONLY=1 builds and stops.
# Sources: rtl/ith_NAME.f (or the lists named in dv/unit/NAME/rtl.lists) and dv/unit/NAME/tb.f, top tb_NAME.
# An optional dv/unit/NAME/gen.py writes its vectors into the build folder first, and an
# optional dv/unit/NAME/check_packets.py checks the run's output files after it.
set -euo pipefail
name=$1
seed=${2:-1}
root=$(cd "$(dirname "$0")/.." && pwd)
dir=$root/dv/unit/$name
build=${BUILD_DIR:-$root/build}/unit/$name
out=$(realpath -m "${RUN_DIR:-$build}")
mkdir -p "$build" "$out"

# VECTORS=DIR links the files that gen.py wrote there for this seed before
if [ -f "$dir/gen.py" ] && [ -z "${BUILD_ONLY:-}" ]; then
  if [ -n "${VECTORS:-}" ]; then
    cp -rs "$(realpath "$VECTORS")/." "$out/"
  else
    python3 "$dir/gen.py" --out "$out" --seed "$seed"
  fi
fi

rtl_dir=${RTL_DIR:-$root/rtl}
rtl_args=(-F "$rtl_dir/ith_$name.f")
if [ -f "$dir/rtl.lists" ]; then
  rtl_args=()
  while read -r list; do
    [ -n "$list" ] && rtl_args+=(-F "$rtl_dir/$list")
  done < <(grep -v '^#' "$dir/rtl.lists")
fi
# dv/unit/NAME/verilator.args: extra Verilator options of the bench, # starts a comment line
extra=()
if [ -f "$dir/verilator.args" ]; then
  read -r -a extra < <(sed '/^\s*#/d' "$dir/verilator.args" | tr '\n' ' '; echo)
fi

# COVERAGE=1 builds with line and cover-point coverage into a model of its own,
# and the run writes coverage.dat into its folder
obj=$build/obj
cover_args=()
cover_run=()
if [ -n "${COVERAGE:-}" ]; then
  obj=$build/obj_cov
  cover_args=(--coverage-line --coverage-user)
  cover_run=(+verilator+coverage+file+"$out/coverage.dat")
fi

# runs of one bench share its build; the lock keeps two builds of a model apart
(
  flock 9
  verilator --binary --timing --assert -j "${VERILATOR_JOBS:-$(nproc)}" -O1 \
    -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -I"$rtl_dir" "${rtl_args[@]}" -F "$dir/tb.f" "${extra[@]}" "${cover_args[@]}" \
    --top-module "tb_$name" -Mdir "$obj" >"$build/build.log" 2>&1
) 9>"$obj.lock" || {
  tail -40 "$build/build.log"
  echo "BUILD FAILED: $name"
  exit 1
}
[ -z "${BUILD_ONLY:-}" ] || exit 0

cd "$out"
set +e
"$obj/Vtb_$name" ${SIM_ARGS:-} "${cover_run[@]}" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" +dir="$out" >"$out/run.log" 2>&1
rc=$?
# an optional dv/unit/NAME/check_packets.py checks what the run left in its folder
if [ -f "$dir/check_packets.py" ]; then
  python3 "$dir/check_packets.py" --dir "$out" --seed "$seed" >>"$out/run.log" 2>&1 || rc=1
fi
set -e
tail -20 "$out/run.log"
if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$out/run.log" && ! grep -q "^TEST FAILED\|%Error\|Assertion failed\|assertion .* failed" "$out/run.log"; then
  echo "PASS: $name seed $seed"
else
  echo "FAIL: $name seed $seed"
  exit 1
fi
