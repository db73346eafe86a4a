#!/usr/bin/env bash
# =============================================================================
# run_throughput.sh
# Sustained event rate and fixed latency of the vertex finder
# =============================================================================
#
# Usage: dv/vtx/throughput/run_throughput.sh [build folder]
# The build folder defaults to build/vtx_throughput. The testbench is built
# by dv/vtx/run_test.sh at -O2 in <build>/tb with VTX_JOBS compile jobs
# (default nproc), while the segments of the stream are generated one job
# fewer at a time. The stream runs as one simulation, and the model check
# reads its log as it grows. VTX_EVENTS and VTX_SEGMENTS override the plan
# for a short trial, which then fails the target. VTX_TIMEOUT bounds the
# simulation in seconds (default 3600).

set -u -o pipefail
export PYTHONDONTWRITEBYTECODE=1

repository=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$repository" || exit 2

build=${1:-build/vtx_throughput}
mkdir -p "$build"
build=$(cd "$build" && pwd)
folder="$build/stream"
jobs=${VTX_JOBS:-$(nproc)}
generation_jobs=$((jobs > 1 ? jobs - 1 : 1))
timeout_seconds=${VTX_TIMEOUT:-3600}
read -r planned_events planned_segments seed < <(grep -v -E '^\s*(#|$)' dv/tests/cases/vtx/vtx_throughput_plan.txt)
events=${VTX_EVENTS:-$planned_events}
segments=${VTX_SEGMENTS:-$planned_segments}
timings=()
problems=()
begin=$(date +%s)

elapsed() {
  timings+=("$1=$(($(date +%s) - $2))")
}

rm -rf "$folder"
mkdir -p "$folder"

# -----------------------------------------------------------------------------
# Testbench and segments
# -----------------------------------------------------------------------------
start=$(date +%s)
VTX_OPTIMIZE=1 VTX_BUILD_JOBS=$jobs VTX_BUILD_ONLY=1 bash dv/vtx/run_test.sh "" "$build/tb" > "$build/build.out" 2>&1 &
build_pid=$!

if ! python3 dv/vtx/throughput/vtx_throughput.py plan "$events" "$segments" "$seed" "$folder" \
    > "$folder/plan.out" 2>&1; then
  cat "$folder/plan.out"
  problems+=(--problem "stream not planned, see plan.out")
fi
segment_start=$(date +%s)
if [ -f "$folder/plan.txt" ]; then
  if ! seq 0 $((segments - 1)) | xargs -P "$generation_jobs" -I '{}' \
      python3 dv/vtx/throughput/vtx_throughput.py segment "$folder" '{}' > "$folder/segments.out" 2>&1; then
    tail -n 5 "$folder/segments.out"
    problems+=(--problem "segment generation failed, see segments.out")
  fi
fi
elapsed "generation ($segments segments, $generation_jobs jobs)" "$segment_start"

if ! wait "$build_pid"; then
  tail -n 5 "$build/build.out"
  problems+=(--problem "testbench not built, see $build/build.out")
fi
elapsed "build and generation" "$start"
simulator="$build/tb/verilator/Vfu_vtx_tb"

# -----------------------------------------------------------------------------
# Stream
# -----------------------------------------------------------------------------
# The segments' words follow the scenario head in segment order, so every
# link's words stay in increasing cycle order.
if [ ${#problems[@]} -eq 0 ]; then
  start=$(date +%s)
  shopt -s nullglob
  beat_files=("$folder"/segment*/beats.txt)
  close_files=("$folder"/segment*/closes.txt)
  shopt -u nullglob
  cat "$folder/head.txt" "${beat_files[@]}" > "$folder/scenario.txt"
  cat "${close_files[@]}" > "$folder/closes.txt"
  elapsed scenario "$start"

  start=$(date +%s)
  rm -f "$folder/sim.log" "$folder/sim.status"
  (
    timeout "$timeout_seconds" "$simulator" +scenario="$folder/scenario.txt" +log="$folder/sim.log" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$folder/sim.out" 2>&1
    echo $? > "$folder/sim.status"
  ) &
  stream_pid=$!
  python3 dv/vtx/throughput/vtx_throughput.py follow "$folder/sim.log" "$folder/sim.status" \
    | python3 dv/vtx/model/fu_vtx_check.py - --expect-emitted "$events" --expect-discarded 0 \
      --report "$folder/check.out" > /dev/null 2>&1
  wait "$stream_pid"
  status=$(cat "$folder/sim.status" 2>/dev/null || echo missing)
  if [ "$status" = 124 ]; then
    problems+=(--problem "simulation stopped after $timeout_seconds s of wall time")
  elif [ "$status" != 0 ]; then
    tail -n 5 "$folder/sim.out"
    problems+=(--problem "simulation failed with status $status, see sim.out")
  fi
  elapsed "simulation and model check" "$start"
  echo "stream: $(tail -n 1 "$folder/check.out" 2>/dev/null || echo 'FAIL no check report')"

  start=$(date +%s)
  python3 dv/vtx/throughput/vtx_throughput.py measure "$folder" > "$folder/measure.out" 2>&1 \
    || problems+=(--problem "latency not measured, see measure.out")
  elapsed measurement "$start"
fi

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
elapsed total "$begin"
python3 dv/vtx/throughput/vtx_throughput.py report "$folder" --seconds "${timings[@]}" "${problems[@]}" \
  > "$build/report.out" 2>&1
status=$?
if [ ! -f "$folder/report.txt" ]; then
  cat "$build/report.out"
  echo "FAIL throughput: no report written"
  exit 1
fi
cp "$folder/report.txt" "$build/report.txt"

# The scenario and log take about 200 MB each, so they are kept only when
# the run fails
if [ $status -eq 0 ]; then
  rm -f "$folder/scenario.txt" "$folder/sim.log" "$folder"/segment*/beats.txt
fi
grep -E '^  (events|latency|distinct|stream)|^FAIL|^throughput:' "$build/report.txt" | head -n 20
echo "report: $build/report.txt"
exit $status
