#!/usr/bin/env bash
# =============================================================================
# run_test.sh
# Build the testbench and run one test or the suite
# =============================================================================
#
# Usage: dv/tests/run_test.sh <test | suite> [build folder]
# The build folder defaults to build/ at the repository root. FU_FILELIST
# names another RTL file list (default rtl/fu.f).

set -u -o pipefail

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2

test_name=${1:-}
build=${2:-build}
filelist=${FU_FILELIST:-rtl/fu.f}
if [ -z "$test_name" ]; then
  echo "usage: $0 <test | suite> [build folder]" >&2
  exit 2
fi
mkdir -p "$build"
build=$(cd "$build" && pwd)

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
simulator="$build/verilator/Vtb_top"

build_testbench() {
  local sources rtl_files arguments stamp="$build/verilator/arguments.txt"
  shopt -s nullglob
  if [ ! -f "$filelist" ]; then
    echo "error: RTL file list $filelist not found" >&2
    return 1
  fi
  rtl_files=$(grep -v -E '^\s*($|#|//|[-+])' "$filelist")
  sources=("$filelist" rtl/include/*.vh dv/checkers/*.sv dv/formal/*_sva.sv dv/tb/*.sv dv/tb/*.svh $rtl_files)
  arguments=(--binary --timing --assert -Wall -Wno-fatal -j 2
    --x-assign unique --x-initial unique
    -Irtl/include -Idv/tb -f "$filelist"
    dv/checkers/*.sv dv/formal/*_sva.sv dv/tb/fu_tb_if.sv dv/tb/fu_tb_pkg.sv dv/tb/fu_tb_logger.sv dv/tb/tb_top.sv
    --top-module tb_top --Mdir "$build/verilator" -o Vtb_top)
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
    cat "$build/verilator.log" >&2
    echo "error: testbench build failed" >&2
    return 1
  fi
  if grep -E '^%(Warning|Error)[^:]*: dv/tb/' "$build/verilator.log" >&2; then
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
  local name=$1 folder="$build/tests/$1" seed closes
  rm -rf "$folder"
  mkdir -p "$folder"
  if ! python3 dv/tests/gen_cases.py "$name" "$folder/scenario.txt"; then
    echo "FAIL $name: scenario generation" >&2
    return 1
  fi
  seed=$(awk '$1 == "SEED" { print $2; exit }' "$folder/scenario.txt")
  closes=$(awk '$1 == "CLOSES" { print $2; exit }' "$folder/scenario.txt")
  if ! "$simulator" +scenario="$folder/scenario.txt" +log="$folder/sim.log" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$folder/sim.out" 2>&1; then
    tail -n 20 "$folder/sim.out" >&2
    echo "FAIL $name: simulation" >&2
    return 1
  fi
  if [ ! -f dv/model/fu_check.py ]; then
    echo "FAIL $name: dv/model/fu_check.py not found, log not checked" >&2
    return 1
  fi
  if ! python3 dv/model/fu_check.py "$folder/sim.log" --expect-events "${closes:?}" > "$folder/check.out" 2>&1; then
    tail -n 20 "$folder/check.out" >&2
    echo "FAIL $name: check" >&2
    return 1
  fi
  tail -n 1 "$folder/check.out"
  echo "PASS $name"
}

build_testbench || exit 1
if [ "$test_name" = "suite" ]; then
  failed=0
  total=0
  while read -r name; do
    case "$name" in ''|\#*) continue ;; esac
    total=$((total + 1))
    run_one "$name" || failed=$((failed + 1))
  done < dv/tests/tests.list
  echo "suite: $((total - failed)) passed, $failed failed"
  [ $failed -eq 0 ]
else
  run_one "$test_name"
fi
