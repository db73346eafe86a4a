#!/usr/bin/env bash
# =============================================================================
# run_test.sh
# Build the testbench and run one test or the suite
# =============================================================================
#
# Usage: dv/tests/run_test.sh <test | suite> [build folder]
# The build folder defaults to build/ at the repository root. FU_FILELIST
# names another RTL file list (default rtl/fu.f). FU_SIZES sets the size
# parameters of the testbench and its scenarios as NAME=value items (for
# example "TRACKS=12 CANDIDATES=16"), FU_TEST_LIST the suite's list (default
# dv/tests/tests.list) and FU_JOBS the tests run at a time (default 1). A test
# whose recipe does not apply at the sizes is skipped with its reason, and a
# skip is never counted as a pass.

set -u -o pipefail

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2

test_name=${1:-}
build=${2:-build}
filelist=${FU_FILELIST:-rtl/fu.f}
test_list=${FU_TEST_LIST:-dv/tests/tests.list}
jobs=${FU_JOBS:-1}
read -r -a sizes <<< "${FU_SIZES:-}"
if [ -z "$test_name" ]; then
  echo "usage: $0 <test | suite> [build folder]" >&2
  exit 2
fi
if ! [[ "$jobs" =~ ^[1-9][0-9]*$ ]]; then
  echo "error: FU_JOBS $jobs is not a positive count" >&2
  exit 2
fi
for size in "${sizes[@]}"; do
  if ! [[ "$size" =~ ^(TRACKS|HADRONIC|EM|MUONS|PAIR_UNITS|LINK_LANES|CANDIDATES)=[1-9][0-9]*$ ]]; then
    echo "error: FU_SIZES item $size is not one of TRACKS, HADRONIC, EM, MUONS, PAIR_UNITS, LINK_LANES," \
      "CANDIDATES with a count" >&2
    exit 2
  fi
done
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
    --top-module tb_top "${sizes[@]/#/-G}" --Mdir "$build/verilator" -o Vtb_top)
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
check_sizes() {
  local settings size
  settings=$(awk '$2 == "CONFIG" { $1 = ""; $2 = ""; print; exit }' "$1")
  for size in "${sizes[@]}"; do
    [[ " $settings " == *" $size "* ]] || return 1
  done
}

# Exit status of a skipped test, the generator's SKIP_STATUS
SKIP_STATUS=3

run_one() {
  local name=$1 folder="$build/tests/$1" seed closes status reaches
  rm -rf "$folder"
  mkdir -p "$folder"
  python3 dv/tests/gen_cases.py "$name" "$folder/scenario.txt" > "$folder/generate.out" 2>&1
  status=$?
  if [ $status -eq $SKIP_STATUS ] && grep -q '^skip: ' "$folder/generate.out"; then
    echo "SKIP $name: $(sed -n 's/^skip: //p' "$folder/generate.out" | head -n 1)"
    return $SKIP_STATUS
  fi
  if [ $status -ne 0 ]; then
    cat "$folder/generate.out" >&2
    echo "FAIL $name: scenario generation" >&2
    return 1
  fi
  reaches=$(awk -F '[ \t]*=[ \t]*' '$1 == "reaches" { print $2; exit }' "dv/tests/cases/$name.ini")
  seed=$(awk '$1 == "SEED" { print $2; exit }' "$folder/scenario.txt")
  closes=$(awk '$1 == "CLOSES" { print $2; exit }' "$folder/scenario.txt")
  if ! "$simulator" +scenario="$folder/scenario.txt" +log="$folder/sim.log" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$folder/sim.out" 2>&1; then
    tail -n 20 "$folder/sim.out" >&2
    echo "FAIL $name: simulation" >&2
    return 1
  fi
  if ! check_sizes "$folder/sim.log"; then
    echo "FAIL $name: the log's sizes are not FU_SIZES ${sizes[*]}" >&2
    return 1
  fi
  if [ ! -f dv/model/fu_check.py ]; then
    echo "FAIL $name: dv/model/fu_check.py not found, log not checked" >&2
    return 1
  fi
  if ! python3 dv/model/fu_check.py "$folder/sim.log" --expect-events "${closes:?}" \
      ${reaches:+--reaches $reaches} > "$folder/check.out" 2>&1; then
    tail -n 20 "$folder/check.out" >&2
    echo "FAIL $name: check" >&2
    return 1
  fi
  tail -n 1 "$folder/check.out"
  echo "PASS $name"
}

# -----------------------------------------------------------------------------
# Suite
# -----------------------------------------------------------------------------
# Each test writes its report to a file and prints it whole when it ends, so
# the reports of parallel tests do not interleave.
run_recorded() {
  local name=$1 report="$build/tests/$1.report"
  run_one "$name" > "$report" 2>&1
  echo $? > "$build/tests/$name.status"
  cat "$report"
}

run_suite() {
  local name extra status running=0 failed=0 skipped=0 total=0
  local -a names=()
  if [ ! -f "$test_list" ]; then
    echo "error: test list $test_list not found" >&2
    return 1
  fi
  while read -r name extra; do
    case "$name" in ''|\#*) continue ;; esac
    if [ -n "$extra" ]; then
      echo "error: $test_list: unreadable line for $name" >&2
      return 1
    fi
    names+=("$name")
  done < "$test_list"
  if [ ${#names[@]} -eq 0 ]; then
    echo "error: $test_list names no test" >&2
    return 1
  fi
  [ ${#sizes[@]} -gt 0 ] && echo "suite: $test_list at ${sizes[*]}, $jobs at a time"
  mkdir -p "$build/tests"
  for name in "${names[@]}"; do
    rm -f "$build/tests/$name.status" "$build/tests/$name.report"
  done
  for name in "${names[@]}"; do
    if [ $running -ge "$jobs" ]; then
      wait -n
      running=$((running - 1))
    fi
    run_recorded "$name" &
    running=$((running + 1))
  done
  wait
  for name in "${names[@]}"; do
    total=$((total + 1))
    status=$(cat "$build/tests/$name.status" 2>/dev/null)
    if [ "$status" = $SKIP_STATUS ]; then
      skipped=$((skipped + 1))
    elif [ "$status" != 0 ]; then
      failed=$((failed + 1))
    fi
  done
  echo "suite: $((total - failed - skipped)) passed, $failed failed, $skipped skipped"
  [ $failed -eq 0 ]
}

build_testbench || exit 1
if [ "$test_name" = "suite" ]; then
  run_suite
else
  run_one "$test_name"
fi
