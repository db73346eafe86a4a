#!/usr/bin/env bash
# =============================================================================
# run_throughput.sh
# Sustained throughput and fixed latency run
# =============================================================================
#
# Usage: dv/throughput/run_throughput.sh [build folder]
# The build folder defaults to build/. The report goes to
# <build>/throughput/report.txt, and the testbench is built by
# dv/tests/run_test.sh in <build>.

set -u -o pipefail
export PYTHONDONTWRITEBYTECODE=1

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2

build=${1:-build}
mkdir -p "$build/throughput"
build=$(cd "$build" && pwd)
folder="$build/throughput"
rm -rf "$folder"
mkdir -p "$folder"
seeds=dv/tests/cases/throughput_seeds.txt
problems=()
timings=()
begin=$(date +%s)

elapsed() {
  timings+=("$1=$(($(date +%s) - $2))")
}

# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
# The smallest suite test builds the simulator and shows it runs. Its failure
# is reported, and the run goes on when the simulator exists.
start=$(date +%s)
if ! bash dv/tests/run_test.sh empty_events "$build" > "$folder/build.out" 2>&1; then
  echo "note: empty_events failed, see $folder/build.out"
  problems+=(--problem "empty_events failed while building the testbench, see build.out")
fi
elapsed build "$start"
simulator="$build/verilator/Vtb_top"
if [ ! -x "$simulator" ]; then
  echo "FAIL throughput: testbench not built, see $folder/build.out"
  problems+=(--problem "testbench not built")
fi

# -----------------------------------------------------------------------------
# Scenarios, simulation and check
# -----------------------------------------------------------------------------
start=$(date +%s)
if ! python3 dv/throughput/throughput.py scenarios "$seeds" "$folder" --jobs 2 > "$folder/scenarios.out" 2>&1; then
  cat "$folder/scenarios.out"
  problems+=(--problem "scenario generation failed, see scenarios.out")
fi
elapsed generation "$start"

if [ -x "$simulator" ]; then
  while read -r name seed closes; do
    run="$folder/$name"
    start=$(date +%s)
    if ! "$simulator" +scenario="$run/scenario.txt" +log="$run/sim.log" \
        +verilator+rand+reset+2 +verilator+seed+"$seed" > "$run/sim.out" 2>&1; then
      tail -n 5 "$run/sim.out"
      problems+=(--problem "$name: simulation failed, see $name/sim.out")
    fi
    elapsed "$name simulation" "$start"
    start=$(date +%s)
    python3 dv/model/fu_check.py "$run/sim.log" --expect-events "$closes" > "$run/check.out" 2>&1
    elapsed "$name check" "$start"
    echo "$name: $(tail -n 1 "$run/check.out")"
  done < <(grep -E '^[^ ]+ [0-9]+ [0-9]+$' "$folder/scenarios.out")
fi

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
elapsed total "$begin"
python3 dv/throughput/throughput.py report "$seeds" "$folder" --seconds "${timings[@]}" "${problems[@]}" \
  > "$folder/report.out" 2>&1
status=$?
if [ ! -f "$folder/report.txt" ]; then
  cat "$folder/report.out"
  echo "FAIL throughput: no report written"
  exit 1
fi
grep -E '^  (events|latency|distinct|close)|^throughput:' "$folder/report.txt"
echo "report: $folder/report.txt"
exit $status
