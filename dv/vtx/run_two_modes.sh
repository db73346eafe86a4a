#!/usr/bin/env bash
# =============================================================================
# run_two_modes.sh
# Vertex finder output links feeding a barrel and an endcap correlator
# =============================================================================
#
# Usage: dv/vtx/run_two_modes.sh [build folder]
# The build folder defaults to build/vtx_two_modes. The vertex finder and two
# correlators are built together with every bound checker of both blocks.
# Each block's log is checked by its own model, and the correlators' output
# headers are checked for their mode and for the absence of input flags.

set -u -o pipefail
export PYTHONDONTWRITEBYTECODE=1

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2

build=${1:-build/vtx_two_modes}
case_file=dv/tests/cases/vtx/vtx_review_two_modes.txt
mkdir -p "$build"
build=$(cd "$build" && pwd)
simulator="$build/verilator/Vfu_vtx_two_modes_tb"

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# Both file lists name the shared RAM and reset wrappers, so each file is
# taken once.
awk '!/^[[:space:]]*($|#|\/\/|[-+])/ && !seen[$1]++ { print $1 }' rtl/fu.f rtl/fu_vtx.f > "$build/files.f"
shopt -s nullglob
checkers=(dv/checkers/*.sv dv/formal/*_sva.sv dv/vtx/checkers/*.sv)
arguments=(--binary --timing --assert -Wall -Wno-fatal -j 2
  --x-assign unique --x-initial unique
  -Irtl/include -Idv/tb -Idv/vtx/tb -f "$build/files.f" "${checkers[@]}"
  dv/tb/fu_tb_if.sv dv/tb/fu_tb_pkg.sv dv/tb/fu_tb_logger.sv
  dv/vtx/tb/fu_vtx_tb_if.sv dv/vtx/tb/fu_vtx_tb_pkg.sv dv/vtx/tb/fu_vtx_tb_logger.sv
  dv/vtx/two_modes/fu_vtx_two_modes_tb.sv
  --top-module fu_vtx_two_modes_tb --Mdir "$build/verilator" -o Vfu_vtx_two_modes_tb)
if ! verilator "${arguments[@]}" > "$build/verilator.log" 2>&1; then
  tail -n 40 "$build/verilator.log"
  echo "FAIL vtx_review_two_modes: build, see $build/verilator.log"
  exit 1
fi
if grep -E '^%(Warning|Error)[^:]*: dv/vtx/two_modes/' "$build/verilator.log"; then
  echo "FAIL vtx_review_two_modes: testbench warnings, see $build/verilator.log"
  exit 1
fi

# -----------------------------------------------------------------------------
# Run and checks
# -----------------------------------------------------------------------------
status=0
if ! python3 dv/vtx/two_modes/vtx_two_modes.py scenario "$case_file" "$build/scenario.txt" \
    > "$build/generate.out" 2>&1; then
  cat "$build/generate.out"
  echo "FAIL vtx_review_two_modes: scenario generation"
  exit 1
fi
seed=$(awk '$1 == "SEED" { print $2; exit }' "$build/scenario.txt")
events=$(awk '$2 == "EVENTS" { print $3; exit }' "$build/scenario.txt")
if ! "$simulator" +scenario="$build/scenario.txt" +logs="$build/sim" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" > "$build/sim.out" 2>&1; then
  tail -n 10 "$build/sim.out"
  echo "FAIL vtx_review_two_modes: simulation, see $build/sim.out"
  exit 1
fi

python3 dv/vtx/model/fu_vtx_check.py "$build/sim_vertex.log" --expect-emitted "$events" --expect-discarded 0 \
  --report "$build/check_vertex.out" > /dev/null 2>&1 || status=1
echo "vertex finder: $(tail -n 1 "$build/check_vertex.out" 2>/dev/null || echo 'FAIL no report')"
for mode in barrel endcap; do
  python3 dv/model/fu_check.py "$build/sim_$mode.log" --expect-events "$events" \
    --report "$build/check_$mode.out" > /dev/null 2>&1 || status=1
  echo "correlator $mode: $(tail -n 1 "$build/check_$mode.out" 2>/dev/null || echo 'FAIL no report')"
done
python3 dv/vtx/two_modes/vtx_two_modes.py headers "$build/sim_barrel.log" "$build/sim_endcap.log" \
  "$build/scenario.txt" > "$build/headers.out" 2>&1 || status=1
cat "$build/headers.out"
if [ $status -eq 0 ]; then
  echo "PASS vtx_review_two_modes: $events events, each correlator in its own mode"
else
  echo "FAIL vtx_review_two_modes: see $build"
fi
exit $status
