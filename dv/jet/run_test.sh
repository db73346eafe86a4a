#!/usr/bin/env bash
# =============================================================================
# run_test.sh
# Build the jet engine testbench and run one test
# =============================================================================
#
# Usage: dv/jet/run_test.sh <test> [build folder]
# The build folder defaults to build/jet_tb at the repository root.
# JET_REGIONS and JET_KEPT set the size of fu_jet_top (default 18 and 8), and
# a test that cannot apply at that size is reported as SKIP with its reason.
# JET_FILELIST names another RTL file list (default rtl/fu_jet.f),
# JET_CHECKERS=0 leaves out the bound checkers of dv/jet/checkers and the SVA
# forms of the proofs of dv/jet/formal, and any
# other value but 1 names the checker files to bind instead of all of them,
# JET_OPTIMIZE=1 compiles the simulator at -O2 instead of Verilator's -Os,
# JET_BUILD_JOBS sets the compile jobs (default 2), JET_BUILD_ONLY=1 builds
# without running, and JET_PREBUILT=1 runs the simulator already built
# without checking its sources. The simulator is
# <build>/verilator/Vfu_jet_tb.

set -u -o pipefail
export PYTHONDONTWRITEBYTECODE=1

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2

test_name=${1:-}
build=${2:-build/jet_tb}
filelist=${JET_FILELIST:-rtl/fu_jet.f}
regions=${JET_REGIONS:-18}
kept=${JET_KEPT:-8}
checker=dv/jet/model/fu_jet_check.py
if [ -z "$test_name" ] && [ "${JET_BUILD_ONLY:-0}" != 1 ]; then
  echo "usage: $0 <test> [build folder]" >&2
  exit 2
fi
mkdir -p "$build"
build=$(cd "$build" && pwd)

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
simulator="$build/verilator/Vfu_jet_tb"

build_testbench() {
  local sources rtl_files checkers arguments stamp="$build/verilator/arguments.txt"
  shopt -s nullglob
  if [ ! -f "$filelist" ]; then
    echo "error: RTL file list $filelist not found" >&2
    return 1
  fi
  rtl_files=$(grep -v -E '^\s*($|#|//|[-+])' "$filelist")
  for file in $rtl_files; do
    if [ ! -f "$file" ]; then
      echo "error: $file of $filelist not found" >&2
      return 1
    fi
  done
  checkers=(dv/jet/checkers/*.sv dv/jet/formal/*_sva.sv)
  case "${JET_CHECKERS:-1}" in
    0) checkers=() ;;
    1) ;;
    *) read -r -a checkers <<< "$JET_CHECKERS" ;;
  esac
  sources=("$filelist" rtl/include/*.vh "${checkers[@]}" dv/jet/tb/*.sv dv/jet/tb/*.svh $rtl_files)
  arguments=(--binary --timing --assert -Wall -Wno-fatal -j "${JET_BUILD_JOBS:-2}"
    --x-assign unique --x-initial unique
    +define+FU_JET_TB_REGIONS="$regions" +define+FU_JET_TB_KEPT="$kept"
    -Irtl/include -Idv/jet/tb -f "$filelist"
    "${checkers[@]}" dv/jet/tb/fu_jet_tb_if.sv dv/jet/tb/fu_jet_tb_pkg.sv dv/jet/tb/fu_jet_tb_logger.sv
    dv/jet/tb/fu_jet_tb.sv
    --top-module fu_jet_tb --Mdir "$build/verilator" -o Vfu_jet_tb)
  [ "${JET_OPTIMIZE:-0}" = 1 ] && arguments+=(-MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2")
  if [ -x "$simulator" ] && [ "$(cat "$stamp" 2>/dev/null)" = "${arguments[*]}" ]; then
    local stale=0 file
    for file in "${sources[@]}"; do
      [ "$file" -nt "$simulator" ] && stale=1
    done
    [ $stale -eq 0 ] && return 0
  fi
  # Lint of the design and of the unit checkers is the lint target's and
  # their owners' job, so their warnings are kept in verilator.log here.
  # Testbench and top-level checker warnings fail the build.
  if ! verilator "${arguments[@]}" > "$build/verilator.log" 2>&1; then
    tail -n 40 "$build/verilator.log" >&2
    echo "error: testbench build failed, see $build/verilator.log" >&2
    return 1
  fi
  if grep -E '^%(Warning|Error)[^:]*: dv/jet/(tb/|checkers/fu_jet_top_checker)' "$build/verilator.log" >&2; then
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
  local name=$1 folder="$build/tests/$1" seed emitted discarded status late expect=()
  rm -rf "$folder"
  mkdir -p "$folder"
  python3 dv/jet/gen_jet_cases.py --regions "$regions" --kept "$kept" "$name" "$folder/scenario.txt" \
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
    # The model's view of the log up to the failure, to help find the cause
    [ -f "$checker" ] && python3 "$checker" "$folder/sim.log" --report "$folder/check.out" > /dev/null 2>&1
    echo "FAIL $name: simulation, see $folder/sim.out"
    return 1
  fi
  if [ ! -f "$checker" ]; then
    echo "FAIL $name: check, $checker not found"
    return 1
  fi
  if ! python3 "$checker" "$folder/sim.log" "${expect[@]}" --report "$folder/check.out" > /dev/null 2>&1; then
    grep -E 'FAIL' "$folder/check.out" 2>/dev/null | head -n 8 >&2
    echo "FAIL $name: check, see $folder/check.out"
    return 1
  fi
  # A transfer that waits for the previous one is sampled later than planned,
  # which can move it off the edge that the test aims at
  late=$(sed -n 's/.*APB transfers (\([0-9]*\) late).*/\1/p' "$folder/sim.out")
  [ "${late:-0}" != 0 ] && late=", $late APB transfers late" || late=""
  echo "PASS $name: $(tail -n 2 "$folder/check.out" | head -n 1 | sed 's/^check: //')$late"
}

if [ "${JET_PREBUILT:-0}" = 1 ]; then
  if [ ! -x "$simulator" ]; then
    echo "FAIL $test_name: no simulator in $build"
    exit 1
  fi
else
  build_testbench || exit 1
fi
[ "${JET_BUILD_ONLY:-0}" = 1 ] && exit 0
run_one "$test_name"
