#!/usr/bin/env bash
# =============================================================================
# run_jet_throughput.sh
# Sustained event rate and fixed latency of the jet engine
# =============================================================================
#
# Usage: dv/jet/throughput/run_jet_throughput.sh [--model-only] [build folder]
# The build folder defaults to build/jet_throughput. The testbench is built
# by dv/jet/run_test.sh at -O2 in <build>/tb while the stream is generated,
# the stream runs as one simulation, and its log is then checked bit for bit
# with the model. --model-only runs the model as the device instead.
# JET_EVENTS overrides the 10,000 events for a short trial, which then fails
# the target. JET_REGIONS and JET_KEPT set the size (default 18 and 8), and
# JET_TIMEOUT bounds the simulation in seconds (default 3600).

set -u -o pipefail
export PYTHONDONTWRITEBYTECODE=1

repository=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$repository" || exit 2

model_only=0
if [ "${1:-}" = "--model-only" ]; then
  model_only=1
  shift
fi
build=${1:-build/jet_throughput}
mkdir -p "$build"
build=$(cd "$build" && pwd)
folder="$build/stream"
regions=${JET_REGIONS:-18}
kept=${JET_KEPT:-8}
events=${JET_EVENTS:-10000}
timeout_seconds=${JET_TIMEOUT:-3600}
script=dv/jet/throughput/jet_throughput.py
timings=()
problems=()
begin=$(date +%s)

elapsed() {
  timings+=("$1=$(($(date +%s) - $2))")
}

rm -rf "$folder"
mkdir -p "$folder"

if [ $model_only -eq 1 ]; then
  python3 "$script" model-only "$folder" --events "$events" --regions "$regions" --kept "$kept"
  exit $?
fi

# -----------------------------------------------------------------------------
# Testbench and stream
# -----------------------------------------------------------------------------
start=$(date +%s)
JET_OPTIMIZE=1 JET_BUILD_ONLY=1 JET_REGIONS=$regions JET_KEPT=$kept bash dv/jet/run_test.sh "" "$build/tb" \
  > "$build/build.out" 2>&1 &
build_pid=$!
if ! python3 "$script" scenario "$folder" --events "$events" --regions "$regions" --kept "$kept" \
    > "$folder/scenario.out" 2>&1; then
  tail -n 5 "$folder/scenario.out"
  problems+=(--problem "stream not written, see scenario.out")
fi
if ! wait "$build_pid"; then
  tail -n 5 "$build/build.out"
  problems+=(--problem "testbench not built, see $build/build.out")
fi
elapsed "build and stream" "$start"
simulator="$build/tb/verilator/Vfu_jet_tb"

if [ ${#problems[@]} -eq 0 ]; then
  start=$(date +%s)
  seed=$(awk '$1 == "SEED" { print $2; exit }' "$folder/scenario.txt")
  timeout "$timeout_seconds" "$simulator" +scenario="$folder/scenario.txt" +log="$folder/sim.log" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" > "$folder/sim.out" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    problems+=(--problem "simulation stopped after $timeout_seconds s of wall time")
  elif [ $status -ne 0 ]; then
    tail -n 5 "$folder/sim.out"
    problems+=(--problem "simulation failed with status $status, see sim.out")
  fi
  elapsed simulation "$start"

  start=$(date +%s)
  python3 "$script" check "$folder" --log sim.log
  elapsed "model check" "$start"
  python3 "$script" measure "$folder" --log sim.log > "$folder/measure.out" 2>&1 \
    || problems+=(--problem "latency not measured, see measure.out")
fi

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
elapsed total "$begin"
python3 "$script" report "$folder" --log sim.log --seconds "${timings[@]}" "${problems[@]}" > "$build/report.out" 2>&1
status=$?
if [ ! -f "$folder/report.txt" ]; then
  cat "$build/report.out"
  echo "FAIL throughput: no report written"
  exit 1
fi
cp "$folder/report.txt" "$build/report.txt"

# The scenario and log take about 100 MB each, so they are kept only when
# the run fails
if [ $status -eq 0 ]; then
  rm -f "$folder/scenario.txt" "$folder/sim.log"
fi
grep -E '^  (events|latency|distinct)|^FAIL|^throughput:' "$build/report.txt" | head -n 20
echo "report: $build/report.txt"
exit $status
