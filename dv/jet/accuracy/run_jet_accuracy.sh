#!/usr/bin/env bash
# =============================================================================
# run_jet_accuracy.sh
# Jet equivalence and sums accuracy of the model and the RTL
# =============================================================================
#
# Usage: dv/jet/accuracy/run_jet_accuracy.sh [--model-only] [build folder]
# The build folder defaults to build/jet_accuracy. JET_REGIONS and JET_KEPT
# set the size (default 18 and 8). The testbench is built by
# dv/jet/run_test.sh in <build>/tb, samples run JET_JOBS at a time (default
# 2), and the report goes to <build>/report.txt.

set -u -o pipefail
export PYTHONDONTWRITEBYTECODE=1

repository=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$repository" || exit 2

model_only=0
if [ "${1:-}" = "--model-only" ]; then
  model_only=1
  shift
fi
build=${1:-build/jet_accuracy}
mkdir -p "$build"
build=$(cd "$build" && pwd)
regions=${JET_REGIONS:-18}
kept=${JET_KEPT:-8}
jobs=${JET_JOBS:-2}
sizes=(--regions "$regions" --kept "$kept")
begin=$(date +%s)

finish() {
  {
    cat "$build/model/model_report.txt" 2>/dev/null || echo "FAIL model report missing, see model.out"
    echo
    if [ -f "$build/rtl/rtl_report.txt" ]; then
      cat "$build/rtl/rtl_report.txt"
    else
      echo "RTL run: not run ($1)"
    fi
    echo
    echo "Run time: $(($(date +%s) - begin)) s with $jobs parallel simulations on $(nproc) cores"
  } > "$build/report.txt"
  echo "report: $build/report.txt"
}

# -----------------------------------------------------------------------------
# Bit-exact model against float model
# -----------------------------------------------------------------------------
python3 dv/jet/accuracy/jet_accuracy.py --model-only --build "$build/model" "${sizes[@]}" > "$build/model.out" 2>&1
model_status=$?
grep -E '^(jet equivalence|sums accuracy|accuracy model)' "$build/model.out" || tail -n 5 "$build/model.out"

rm -f "$build/rtl/rtl_report.txt"
if [ $model_only -eq 1 ]; then
  finish "--model-only given"
  exit $model_status
fi

# -----------------------------------------------------------------------------
# RTL through the top-level testbench
# -----------------------------------------------------------------------------
if ! JET_BUILD_ONLY=1 JET_REGIONS=$regions JET_KEPT=$kept bash dv/jet/run_test.sh "" "$build/tb" \
    > "$build/build.out" 2>&1; then
  tail -n 5 "$build/build.out"
  echo "FAIL accuracy: testbench not built, see $build/build.out"
  finish "testbench not built"
  exit 1
fi
simulator="$build/tb/verilator/Vfu_jet_tb"

if ! python3 dv/jet/accuracy/jet_accuracy.py --scenarios "$build/rtl" "${sizes[@]}" > "$build/scenarios.out" 2>&1; then
  cat "$build/scenarios.out"
  echo "FAIL accuracy: scenario generation"
  finish "scenario generation failed"
  exit 1
fi

run_sample() {
  local name=$1 seed=$2 sample="$build/rtl/$1"
  rm -f "$sample/sim.log"
  if ! "$simulator" +scenario="$sample/scenario.txt" +log="$sample/sim.log" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$sample/sim.out" 2>&1; then
    echo "$name: FAIL simulation, see $sample/sim.out"
    return
  fi
  echo "$name: simulated"
}
export -f run_sample
export build simulator

grep -E '^[^ ]+ [0-9]+ [0-9]+$' "$build/scenarios.out" | cut -d ' ' -f 1,2 \
  | xargs -P "$jobs" -L 1 bash -c 'run_sample "$@"' _ > "$build/runs.out"
sort "$build/runs.out" -o "$build/runs.out"
cat "$build/runs.out"

# The bit-exact check of every sim.log runs inside the comparison
python3 dv/jet/accuracy/jet_accuracy.py --rtl "$build/rtl" "${sizes[@]}" > "$build/rtl.out" 2>&1
rtl_status=$?
grep -E '^(jet equivalence|sums accuracy|accuracy rtl)' "$build/rtl.out" || tail -n 5 "$build/rtl.out"
finish "see above"
[ $model_status -eq 0 ] && [ $rtl_status -eq 0 ] && ! grep -q 'FAIL' "$build/runs.out"
