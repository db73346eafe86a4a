#!/usr/bin/env bash
# =============================================================================
# run_accuracy.sh
# Vertex centroid accuracy of the model and the RTL
# =============================================================================
#
# Usage: dv/vtx/accuracy/run_accuracy.sh [--model-only] [build folder]
# The build folder defaults to build/vtx_accuracy. The testbench is built by
# dv/vtx/run_test.sh in <build>/tb, samples run VTX_JOBS at a time (default
# nproc), and the report goes to <build>/report.txt.

set -u -o pipefail
export PYTHONDONTWRITEBYTECODE=1

repository=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$repository" || exit 2

model_only=0
if [ "${1:-}" = "--model-only" ]; then
  model_only=1
  shift
fi
build=${1:-build/vtx_accuracy}
mkdir -p "$build"
build=$(cd "$build" && pwd)
folder="$build/samples"
samples=dv/tests/cases/vtx/vtx_accuracy_samples.txt
jobs=${VTX_JOBS:-$(nproc)}
begin=$(date +%s)
mkdir -p "$folder"

# -----------------------------------------------------------------------------
# Bit-exact model against float model
# -----------------------------------------------------------------------------
python3 dv/vtx/accuracy/vtx_accuracy.py model "$samples" "$folder" > "$build/model.out" 2>&1
model_status=$?
grep -E '^accuracy model' "$build/model.out" || tail -n 5 "$build/model.out"

finish() {
  {
    cat "$folder/model_report.txt" 2>/dev/null || echo "FAIL model report missing, see model.out"
    echo
    if [ -f "$folder/rtl_report.txt" ]; then
      cat "$folder/rtl_report.txt"
    else
      echo "RTL run: not run ($1)"
    fi
    echo
    echo "Run time: $(($(date +%s) - begin)) s with $jobs parallel jobs on $(nproc) cores"
  } > "$build/report.txt"
  echo "report: $build/report.txt"
}

if [ $model_only -eq 1 ]; then
  rm -f "$folder/rtl_report.txt"
  finish "--model-only given"
  exit $model_status
fi

# -----------------------------------------------------------------------------
# RTL through the top-level testbench
# -----------------------------------------------------------------------------
rm -f "$folder/rtl_report.txt"
if ! VTX_BUILD_ONLY=1 bash dv/vtx/run_test.sh "" "$build/tb" > "$build/build.out" 2>&1; then
  echo "FAIL accuracy: testbench not built, see $build/build.out"
  finish "testbench not built"
  exit 1
fi
simulator="$build/tb/verilator/Vfu_vtx_tb"

if ! python3 dv/vtx/accuracy/vtx_accuracy.py scenarios "$samples" "$folder" > "$build/scenarios.out" 2>&1; then
  cat "$build/scenarios.out"
  echo "FAIL accuracy: scenario generation"
  finish "scenario generation failed"
  exit 1
fi

run_sample() {
  local name=$1 seed=$2 emitted=$3 sample="$folder/$1"
  rm -f "$sample/sim.log" "$sample/check.out"
  if ! "$simulator" +scenario="$sample/scenario.txt" +log="$sample/sim.log" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$sample/sim.out" 2>&1; then
    echo "$name: FAIL simulation, see $sample/sim.out"
    return
  fi
  python3 dv/vtx/model/fu_vtx_check.py "$sample/sim.log" --expect-emitted "$emitted" --expect-discarded 0 \
    --report "$sample/check.out" > /dev/null 2>&1
  echo "$name: $(tail -n 1 "$sample/check.out" 2>/dev/null || echo 'FAIL no check report')"
}
export -f run_sample
export folder simulator

grep -E '^[^ ]+ [0-9]+ [0-9]+$' "$build/scenarios.out" \
  | xargs -P "$jobs" -L 1 bash -c 'run_sample "$@"' _ > "$build/runs.out"
sort "$build/runs.out" -o "$build/runs.out"
cat "$build/runs.out"

checks=()
while read -r line; do
  checks+=(--check "$line")
done < "$build/runs.out"
python3 dv/vtx/accuracy/vtx_accuracy.py rtl "$samples" "$folder" "${checks[@]}" > "$build/rtl.out" 2>&1
rtl_status=$?
grep -E '^accuracy rtl' "$build/rtl.out" || tail -n 5 "$build/rtl.out"
finish "see above"
[ $model_status -eq 0 ] && [ $rtl_status -eq 0 ]
