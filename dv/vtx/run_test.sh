#!/usr/bin/env bash
# =============================================================================
# run_test.sh
# Build the vertex finder testbench and run one test
# =============================================================================
#
# Usage: dv/vtx/run_test.sh <test> [build folder]
# The build folder defaults to build/vtx_tb at the repository root.
# VTX_TRACK_LINKS sets the TRACK_LINKS of fu_vtx_top (default 18), and a test
# that cannot apply at that size is reported as SKIP with its reason.
# VTX_FILELIST names another RTL file list (default rtl/fu_vtx.f),
# VTX_CHECKERS=0 leaves out the bound checkers of dv/vtx/checkers and the
# SVA forms of the formal proofs,
# VTX_OPTIMIZE=1 compiles the simulator at -O2 instead of Verilator's -Os,
# which runs long streams about twice as fast, VTX_BUILD_JOBS sets the
# compile jobs (default 2), and VTX_BUILD_ONLY=1 builds without running.

set -u -o pipefail

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2

test_name=${1:-}
build=${2:-build/vtx_tb}
filelist=${VTX_FILELIST:-rtl/fu_vtx.f}
track_links=${VTX_TRACK_LINKS:-18}
if [ -z "$test_name" ] && [ "${VTX_BUILD_ONLY:-0}" != 1 ]; then
  echo "usage: $0 <test> [build folder]" >&2
  exit 2
fi
mkdir -p "$build"
build=$(cd "$build" && pwd)

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
simulator="$build/verilator/Vfu_vtx_tb"

build_testbench() {
  local sources rtl_files checkers arguments stamp="$build/verilator/arguments.txt"
  shopt -s nullglob
  if [ ! -f "$filelist" ]; then
    echo "error: RTL file list $filelist not found" >&2
    return 1
  fi
  rtl_files=$(grep -v -E '^\s*($|#|//|[-+])' "$filelist")
  checkers=(dv/vtx/checkers/*.sv dv/vtx/formal/*_sva.sv)
  [ "${VTX_CHECKERS:-1}" = 0 ] && checkers=()
  sources=("$filelist" rtl/include/*.vh "${checkers[@]}" dv/vtx/tb/*.sv dv/vtx/tb/*.svh $rtl_files)
  arguments=(--binary --timing --assert -Wall -Wno-fatal -j "${VTX_BUILD_JOBS:-2}"
    --x-assign unique --x-initial unique
    +define+FU_VTX_TB_TRACK_LINKS="$track_links"
    -Irtl/include -Idv/vtx/tb -f "$filelist"
    "${checkers[@]}" dv/vtx/tb/fu_vtx_tb_if.sv dv/vtx/tb/fu_vtx_tb_pkg.sv dv/vtx/tb/fu_vtx_tb_logger.sv
    dv/vtx/tb/fu_vtx_tb.sv
    --top-module fu_vtx_tb --Mdir "$build/verilator" -o Vfu_vtx_tb)
  [ "${VTX_OPTIMIZE:-0}" = 1 ] && arguments+=(-MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2")
  if [ -x "$simulator" ] && [ "$(cat "$stamp" 2>/dev/null)" = "${arguments[*]}" ]; then
    local stale=0 file
    for file in "${sources[@]}"; do
      [ "$file" -nt "$simulator" ] && stale=1
    done
    [ $stale -eq 0 ] && return 0
  fi
  # Lint of the design and checkers is the lint target's job, so their
  # warnings are kept in verilator.log here. Testbench warnings fail the build.
  if ! verilator "${arguments[@]}" > "$build/verilator.log" 2>&1; then
    tail -n 40 "$build/verilator.log" >&2
    echo "error: testbench build failed, see $build/verilator.log" >&2
    return 1
  fi
  if grep -E '^%(Warning|Error)[^:]*: dv/vtx/tb/' "$build/verilator.log" >&2; then
    rm -f "$simulator"
    echo "error: testbench warnings, see $build/verilator.log" >&2
    return 1
  fi
  echo "${arguments[*]}" > "$stamp"
}

# -----------------------------------------------------------------------------
# One test
# -----------------------------------------------------------------------------
run_one() {
  local name=$1 folder="$build/tests/$1" seed emitted discarded status expect=()
  rm -rf "$folder"
  mkdir -p "$folder"
  python3 dv/vtx/gen_vtx_cases.py --track-links "$track_links" "$name" "$folder/scenario.txt" \
    > "$folder/generate.out" 2>&1
  status=$?
  if [ $status -eq 3 ]; then
    echo "SKIP $name: $(grep -E '^skip: ' "$folder/generate.out" | head -n 1 | sed 's/^skip: //')"
    return 0
  fi
  if [ $status -ne 0 ]; then
    tail -n 5 "$folder/generate.out" >&2
    echo "FAIL $name: scenario generation"
    return 1
  fi
  seed=$(awk '$1 == "SEED" { print $2; exit }' "$folder/scenario.txt")
  emitted=$(awk '$1 == "EXPECT_EMITTED" { print $2; exit }' "$folder/scenario.txt")
  discarded=$(awk '$1 == "EXPECT_DISCARDED" { print $2; exit }' "$folder/scenario.txt")
  [ -n "$emitted" ] && expect+=(--expect-emitted "$emitted")
  [ -n "$discarded" ] && expect+=(--expect-discarded "$discarded")
  if ! "$simulator" +scenario="$folder/scenario.txt" +log="$folder/sim.log" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$folder/sim.out" 2>&1; then
    tail -n 5 "$folder/sim.out" >&2
    echo "FAIL $name: simulation"
    return 1
  fi
  if ! python3 dv/vtx/model/fu_vtx_check.py "$folder/sim.log" "${expect[@]}" \
      --report "$folder/check.out" > /dev/null 2>&1; then
    grep -E 'FAIL' "$folder/check.out" | head -n 8 >&2
    echo "FAIL $name: check, see $folder/check.out"
    return 1
  fi
  echo "PASS $name: $(tail -n 2 "$folder/check.out" | head -n 1 | sed 's/^check: //')"
}

build_testbench || exit 1
[ "${VTX_BUILD_ONLY:-0}" = 1 ] && exit 0
run_one "$test_name"
