#!/usr/bin/env bash
# =============================================================================
# run_accuracy.sh
# PUPPI weight accuracy of the model and the RTL
# =============================================================================
#
# Usage: dv/accuracy/run_accuracy.sh [--model-only] [build folder]
# The build folder defaults to build/. Reports go to <build>/accuracy, and the
# testbench is built by dv/tests/run_test.sh in <build>.

set -u -o pipefail
export PYTHONDONTWRITEBYTECODE=1

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2

model_only=0
if [ "${1:-}" = "--model-only" ]; then
  model_only=1
  shift
fi
build=${1:-build}
mkdir -p "$build/accuracy"
build=$(cd "$build" && pwd)
folder="$build/accuracy"
seeds=dv/tests/cases/accuracy_seeds.txt

# -----------------------------------------------------------------------------
# Integer model against float model
# -----------------------------------------------------------------------------
python3 dv/accuracy/accuracy.py model "$seeds" "$folder" > "$folder/model.out" 2>&1
model_status=$?
grep -E '^(all modes|mode [a-z]+ +[0-9])|^accuracy model' "$folder/model.out"

report() {
  {
    cat "$folder/model_report.txt" 2>/dev/null || echo "model report missing"
    echo
    if [ -f "$folder/rtl_report.txt" ]; then
      cat "$folder/rtl_report.txt"
    else
      echo "RTL run: not run ($1)"
    fi
  } > "$folder/report.txt"
}

if [ $model_only -eq 1 ]; then
  rm -f "$folder/rtl_report.txt"
  report "--model-only given"
  echo "report: $folder/report.txt"
  exit $model_status
fi

# -----------------------------------------------------------------------------
# RTL through the top-level testbench
# -----------------------------------------------------------------------------
rm -f "$folder/rtl_report.txt"
# The smallest suite test builds the simulator and shows it runs, so a
# failure of that test is reported but does not stop the accuracy run.
if ! bash dv/tests/run_test.sh empty_events "$build" > "$folder/build.out" 2>&1; then
  echo "note: empty_events failed, see $folder/build.out"
fi
simulator="$build/verilator/Vtb_top"
if [ ! -x "$simulator" ]; then
  echo "FAIL accuracy: testbench not built, see $folder/build.out"
  report "testbench not built"
  exit 1
fi

if ! python3 dv/accuracy/accuracy.py scenarios "$seeds" "$folder" > "$folder/scenarios.out" 2>&1; then
  cat "$folder/scenarios.out"
  echo "FAIL accuracy: scenario generation"
  report "scenario generation failed"
  exit 1
fi

while read -r name seed closes; do
  sample="$folder/$name"
  rm -f "$sample/sim.log" "$sample/check.out"
  if ! "$simulator" +scenario="$sample/scenario.txt" +log="$sample/sim.log" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$sample/sim.out" 2>&1; then
    echo "FAIL $name: simulation, see $sample/sim.out"
    continue
  fi
  python3 dv/model/fu_check.py "$sample/sim.log" --expect-events "$closes" > "$sample/check.out" 2>&1
  echo "$name: $(tail -n 1 "$sample/check.out")"
done < "$folder/scenarios.out"

python3 dv/accuracy/accuracy.py rtl "$seeds" "$folder" > "$folder/rtl.out" 2>&1
rtl_status=$?
grep -E '^(all modes|mode [a-z]+ +[0-9])|^Kept neutrals|^accuracy rtl' "$folder/rtl.out"
report "see above"
echo "report: $folder/report.txt"
[ $model_status -eq 0 ] && [ $rtl_status -eq 0 ]
