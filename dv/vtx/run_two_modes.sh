#!/usr/bin/env bash
# =============================================================================
# run_two_modes.sh
# Vertex finder output links feeding a barrel and an endcap correlator
# =============================================================================
#
# Usage: dv/vtx/run_two_modes.sh [build folder]
# The build folder defaults to build/vtx_two_modes. The vertex finder and two
# correlators are built together with every bound checker of both blocks, and
# the testbench runs two cases. In vtx_review_two_modes all three blocks run
# from one reset. In vtx_two_modes_vertex_reset the vertex finder alone is
# reset three times in mid-traffic. Each block's log is checked by its own
# model, the vertex links by the testbench, and the correlators' output
# headers for their mode and flags.

set -u -o pipefail
export PYTHONDONTWRITEBYTECODE=1

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2

build=${1:-build/vtx_two_modes}
cases=(vtx_review_two_modes vtx_two_modes_vertex_reset)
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
arguments=(--binary --timing --assert -Wall -Wno-fatal -j "${VTX_BUILD_JOBS:-2}"
  --x-assign unique --x-initial unique
  -Irtl/include -Idv/tb -Idv/vtx/tb -f "$build/files.f" "${checkers[@]}"
  dv/tb/fu_tb_if.sv dv/tb/fu_tb_pkg.sv dv/tb/fu_tb_logger.sv
  dv/vtx/tb/fu_vtx_tb_if.sv dv/vtx/tb/fu_vtx_tb_pkg.sv dv/vtx/tb/fu_vtx_tb_logger.sv
  dv/vtx/two_modes/fu_vtx_two_modes_tb.sv
  --top-module fu_vtx_two_modes_tb --Mdir "$build/verilator" -o Vfu_vtx_two_modes_tb)
if ! verilator "${arguments[@]}" > "$build/verilator.log" 2>&1; then
  tail -n 40 "$build/verilator.log"
  for name in "${cases[@]}"; do echo "FAIL $name: build, see $build/verilator.log"; done
  exit 1
fi
if grep -E '^%(Warning|Error)[^:]*: dv/vtx/two_modes/' "$build/verilator.log"; then
  for name in "${cases[@]}"; do echo "FAIL $name: testbench warnings, see $build/verilator.log"; done
  exit 1
fi

# -----------------------------------------------------------------------------
# Run and checks
# -----------------------------------------------------------------------------
run_case() {
  local name=$1
  local folder="$build/$name"
  local status=0
  local seed events emitted resets
  mkdir -p "$folder"
  rm -f "$folder"/*
  if ! python3 dv/vtx/two_modes/vtx_two_modes.py scenario "dv/tests/cases/vtx/$name.txt" "$folder/scenario.txt" \
      > "$folder/generate.out" 2>&1; then
    cat "$folder/generate.out"
    echo "FAIL $name: scenario generation"
    return 1
  fi
  seed=$(awk '$1 == "SEED" { print $2; exit }' "$folder/scenario.txt")
  events=$(awk '$2 == "EVENTS" { print $3; exit }' "$folder/scenario.txt")
  emitted=$(awk '$2 == "EMITTED" { print $3; exit }' "$folder/scenario.txt")
  emitted=${emitted:-$events}
  resets=$(grep -c '^R ' "$folder/scenario.txt")
  if ! "$simulator" +scenario="$folder/scenario.txt" +logs="$folder/sim" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$folder/sim.out" 2>&1; then
    tail -n 10 "$folder/sim.out"
    echo "FAIL $name: simulation, see $folder/sim.out"
    return 1
  fi

  grep '^link check:' "$folder/sim.out"
  grep -qx 'link check: pass' "$folder/sim.out" || status=1
  python3 dv/vtx/model/fu_vtx_check.py "$folder/sim_vertex.log" --expect-emitted "$emitted" --expect-discarded 0 \
    --report "$folder/check_vertex.out" > /dev/null 2>&1 || status=1
  echo "vertex finder: $(tail -n 1 "$folder/check_vertex.out" 2>/dev/null || echo 'FAIL no report')"
  local reaches=()
  [ "$resets" -gt 0 ] && reaches=(--reaches FRAMING)
  for mode in barrel endcap; do
    python3 dv/model/fu_check.py "$folder/sim_$mode.log" --expect-events "$emitted" "${reaches[@]}" \
      --report "$folder/check_$mode.out" > /dev/null 2>&1 || status=1
    echo "correlator $mode: $(tail -n 1 "$folder/check_$mode.out" 2>/dev/null || echo 'FAIL no report')"
  done
  python3 dv/vtx/two_modes/vtx_two_modes.py headers "$folder/sim_barrel.log" "$folder/sim_endcap.log" \
    "$folder/scenario.txt" > "$folder/headers.out" 2>&1 || status=1
  cat "$folder/headers.out"
  if [ "$resets" -gt 0 ]; then
    python3 dv/vtx/two_modes/vtx_two_modes.py resets "$folder/sim_vertex.log" "$folder/sim_barrel.log" \
      "$folder/sim_endcap.log" "$folder/scenario.txt" > "$folder/resets.out" 2>&1 || status=1
    cat "$folder/resets.out"
  fi
  if [ $status -eq 0 ] && [ "$resets" -gt 0 ]; then
    echo "PASS $name: $events events, $resets resets of the vertex finder alone, $emitted through the correlators"
  elif [ $status -eq 0 ]; then
    echo "PASS $name: $events events, each correlator in its own mode"
  else
    echo "FAIL $name: see $folder"
  fi
  return $status
}

status=0
for name in "${cases[@]}"; do
  run_case "$name" || status=1
done
exit $status
