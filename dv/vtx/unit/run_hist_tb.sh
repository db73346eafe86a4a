#!/usr/bin/env bash
# =============================================================================
# run_hist_tb.sh
# Build and run the partial histogram unit test
# =============================================================================
#
# Usage: dv/vtx/unit/run_hist_tb.sh [build folder]
# The build folder defaults to build/vtx_unit/hist. The unit is built twice,
# with flop RAMs and with the ASAP7 macro models, each with the bound checker
# of dv/vtx/checkers when it exists, and each build runs SEEDS (default
# "1 2 3") for CYCLES random cycles (default 60000) after the directed part.

set -u -o pipefail

repository=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$repository" || exit 2

build=${1:-build/vtx_unit/hist}
seeds=${SEEDS:-1 2 3}
cycles=${CYCLES:-60000}
mkdir -p "$build"
build=$(cd "$build" && pwd)
command -v verilator > /dev/null || { echo "run_hist_tb: FAIL verilator not found"; exit 1; }

sources=(rtl/fu_ram_1r1w.v rtl/fu_vtx_hist.v)
checker=dv/vtx/checkers/fu_vtx_hist_checker.sv
if [ -f "$checker" ]; then
  sources+=("$checker")
else
  echo "run_hist_tb: note, $checker not found, running without the bound checker"
fi
sources+=(dv/vtx/unit/fu_vtx_hist_tb.sv)
common=(--binary --timing --assert -Wall -Wno-fatal -j 2 --x-assign unique --x-initial unique
  -Irtl/include --top-module fu_vtx_hist_tb)

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
status=0
build_one() {
  local name=$1
  shift
  if ! verilator "${common[@]}" --Mdir "$build/$name" "$@" "${sources[@]}" > "$build/$name.build.log" 2>&1; then
    tail -n 30 "$build/$name.build.log"
    echo "run_hist_tb: $name FAIL, build, see $build/$name.build.log"
    return 1
  fi
  # Warnings of the RTL and the checker belong to the lint target
  if grep -E '^%(Warning|Error)[^:]*: dv/vtx/unit/' "$build/$name.build.log"; then
    echo "run_hist_tb: $name FAIL, testbench warnings"
    return 1
  fi
}

build_one flops &
flops_build=$!
build_one macros +define+FU_ASAP7_MACROS -f dv/models/asap7/models.f rtl/asap7/fu_ram_1r1w_asap7.v &
macros_build=$!
wait $flops_build || status=1
wait $macros_build || status=1

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
for name in flops macros; do
  [ -x "$build/$name/Vfu_vtx_hist_tb" ] || continue
  for seed in $seeds; do
    log="$build/$name.seed$seed.log"
    if "$build/$name/Vfu_vtx_hist_tb" +seed="$seed" +cycles="$cycles" +verilator+rand+reset+2 \
        +verilator+seed+"$seed" > "$log" 2>&1 && grep -q "^fu_vtx_hist_tb PASS" "$log"; then
      echo "run_hist_tb: $name seed $seed PASS, $(grep -m 1 'read checks' "$log" | sed 's/^fu_vtx_hist_tb: //')"
    else
      echo "run_hist_tb: $name seed $seed FAIL, see $log"
      grep -E 'ERROR|Assertion|%Error|FAIL' "$log" | head -n 12
      status=1
    fi
  done
done
exit $status
