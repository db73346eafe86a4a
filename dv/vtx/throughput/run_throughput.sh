#!/usr/bin/env bash
# =============================================================================
# run_throughput.sh
# Sustained event rate and fixed latency of the vertex finder
# =============================================================================
#
# Usage: dv/vtx/throughput/run_throughput.sh [build folder]
# The build folder defaults to build/vtx_throughput. The testbench is built
# by dv/vtx/run_test.sh in <build>/tb. The events are split into chunks that
# run VTX_JOBS at a time (default nproc), each one generated, simulated from
# reset, checked bit-exact with the model and measured. VTX_EVENTS and
# VTX_CHUNKS override the plan for a short trial, which then fails the target.

set -u -o pipefail
export PYTHONDONTWRITEBYTECODE=1

repository=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$repository" || exit 2

build=${1:-build/vtx_throughput}
mkdir -p "$build"
build=$(cd "$build" && pwd)
folder="$build/chunks"
jobs=${VTX_JOBS:-$(nproc)}
read -r planned_events planned_chunks seed < <(grep -v -E '^\s*(#|$)' dv/tests/cases/vtx/vtx_throughput_plan.txt)
events=${VTX_EVENTS:-$planned_events}
chunks=${VTX_CHUNKS:-$planned_chunks}
timings=()
begin=$(date +%s)

elapsed() {
  timings+=("$1=$(($(date +%s) - $2))")
}

# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
start=$(date +%s)
if ! VTX_BUILD_ONLY=1 bash dv/vtx/run_test.sh "" "$build/tb" > "$build/build.out" 2>&1; then
  echo "FAIL throughput: testbench not built, see $build/build.out"
  exit 1
fi
elapsed build "$start"
simulator="$build/tb/verilator/Vfu_vtx_tb"

# -----------------------------------------------------------------------------
# Chunks
# -----------------------------------------------------------------------------
rm -rf "$folder"
mkdir -p "$folder"
python3 dv/vtx/throughput/vtx_throughput.py plan "$events" "$chunks" "$seed" "$folder" || exit 1

run_chunk() {
  local index=$1 chunk
  chunk=$(printf '%s/chunk%03d' "$folder" "$index")
  mkdir -p "$chunk"
  echo "$1 $2 $3" > "$chunk/chunk.txt"
  if ! python3 dv/vtx/throughput/vtx_throughput.py chunk "$chunk" > "$chunk/generate.out" 2>&1; then
    echo "chunk $index: FAIL scenario generation"
    return
  fi
  if ! "$simulator" +scenario="$chunk/scenario.txt" +log="$chunk/sim.log" \
      +verilator+rand+reset+2 +verilator+seed+"$2" > "$chunk/sim.out" 2>&1; then
    echo "chunk $index: FAIL simulation, see $chunk/sim.out"
  fi
  python3 dv/vtx/model/fu_vtx_check.py "$chunk/sim.log" --expect-emitted "$3" --expect-discarded 0 \
    --report "$chunk/check.out" > /dev/null 2>&1
  python3 dv/vtx/throughput/vtx_throughput.py measure "$chunk" > "$chunk/measure.out" 2>&1
  # Keep the logs of a failing chunk only
  if grep -q -E '^check: [0-9]+ passed, 0 failed$' "$chunk/check.out" 2>/dev/null; then
    rm -f "$chunk/scenario.txt" "$chunk/sim.log"
  fi
  echo "chunk $index: $(tail -n 1 "$chunk/check.out" 2>/dev/null || echo 'FAIL no check report')"
}
export -f run_chunk
export folder simulator

start=$(date +%s)
xargs -P "$jobs" -L 1 bash -c 'run_chunk "$@"' _ < "$folder/plan.txt" > "$build/chunks.out"
elapsed "chunks ($chunks chunks, $jobs jobs)" "$start"
sort -n -k 2 "$build/chunks.out" -o "$build/chunks.out"

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
elapsed total "$begin"
python3 dv/vtx/throughput/vtx_throughput.py report "$folder" --seconds "${timings[@]}" > "$build/report.out" 2>&1
status=$?
if [ ! -f "$folder/report.txt" ]; then
  cat "$build/report.out"
  echo "FAIL throughput: no report written"
  exit 1
fi
cp "$folder/report.txt" "$build/report.txt"
grep -E '^  (events|latency|distinct)|^FAIL|^throughput:' "$build/report.txt" | head -n 20
echo "report: $build/report.txt"
exit $status
