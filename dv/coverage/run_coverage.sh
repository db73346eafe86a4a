#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh
# Line, branch and cover point coverage of the suite
# =============================================================================
#
# Usage: dv/coverage/run_coverage.sh [build folder]
# The build folder defaults to build/ at the repository root, and every file
# of this run goes to <build folder>/coverage. FU_COVERAGE_JOBS sets the number
# of tests run at once (default 2).

set -u -o pipefail

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2

build=${1:-build}
jobs=${FU_COVERAGE_JOBS:-2}
mkdir -p "$build/coverage"
build=$(cd "$build/coverage" && pwd)
simulator="$build/verilator/Vtb_top"
test_lists=(dv/tests/tests.list dv/tests/tests_coverage.list)

for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "error: $tool not found" >&2
    exit 1
  fi
done
for file in rtl/fu.f dv/tests/tests.list dv/model/fu_check.py dv/coverage/exclusions.txt \
    dv/coverage/coverage_report.py dv/coverage/log_cover.py dv/tb/fu_tb_cover.sv; do
  if [ ! -f "$file" ]; then
    echo "error: $file not found" >&2
    exit 1
  fi
done

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# Same sources and options as dv/tests/run_test.sh, with coverage and the
# cover point module bound into tb_top.
build_testbench() {
  local sources rtl_files arguments stamp="$build/verilator/arguments.txt"
  shopt -s nullglob
  rtl_files=$(grep -v -E '^\s*($|#|//|[-+])' rtl/fu.f)
  sources=(rtl/fu.f rtl/include/*.vh dv/checkers/*.sv dv/formal/*_sva.sv dv/tb/*.sv dv/tb/*.svh dv/coverage/*.sv $rtl_files)
  arguments=(--binary --timing --assert -Wall -Wno-fatal -j 2
    --coverage-line --coverage-user
    --x-assign unique --x-initial unique
    -Irtl/include -Idv/tb -f rtl/fu.f
    dv/checkers/*.sv dv/formal/*_sva.sv dv/tb/fu_tb_if.sv dv/tb/fu_tb_pkg.sv dv/tb/fu_tb_logger.sv dv/tb/tb_top.sv
    dv/tb/fu_tb_cover.sv dv/coverage/fu_tb_cover_bind.sv
    --top-module tb_top --Mdir "$build/verilator" -o Vtb_top)
  if [ -x "$simulator" ] && [ "$(cat "$stamp" 2>/dev/null)" = "${arguments[*]}" ]; then
    local stale=0 file
    for file in "${sources[@]}"; do
      [ "$file" -nt "$simulator" ] && stale=1
    done
    [ $stale -eq 0 ] && return 0
  fi
  if ! verilator "${arguments[@]}" > "$build/verilator.log" 2>&1; then
    cat "$build/verilator.log" >&2
    echo "error: coverage testbench build failed" >&2
    return 1
  fi
  if grep -E '^%(Warning|Error)[^:]*: dv/(tb|coverage)/' "$build/verilator.log" >&2; then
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
  if ! python3 dv/tests/gen_cases.py "$name" "$folder/scenario.txt" > "$folder/generate.out" 2>&1; then
    echo "FAIL $name: scenario generation"
    return 1
  fi
  seed=$(awk '$1 == "SEED" { print $2; exit }' "$folder/scenario.txt")
  closes=$(awk '$1 == "CLOSES" { print $2; exit }' "$folder/scenario.txt")
  if ! "$simulator" +scenario="$folder/scenario.txt" +log="$folder/sim.log" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+coverage+file+"$folder/coverage.dat" > "$folder/sim.out" 2>&1; then
    echo "FAIL $name: simulation"
    return 1
  fi
  if [ ! -s "$folder/coverage.dat" ]; then
    echo "FAIL $name: no coverage data"
    return 1
  fi
  if ! python3 dv/model/fu_check.py "$folder/sim.log" --expect-events "${closes:?}" > "$folder/check.out" 2>&1; then
    echo "FAIL $name: check ($(tail -n 1 "$folder/check.out"))"
    return 1
  fi
  echo "PASS $name: $(tail -n 1 "$folder/check.out")"
}

# -----------------------------------------------------------------------------
# Suite
# -----------------------------------------------------------------------------
build_testbench || exit 1
rm -rf "$build/tests" "$build/annotate" "$build/merged.dat" "$build/report.txt"
mkdir -p "$build/tests"

: > "$build/tests.txt"
for list in "${test_lists[@]}"; do
  [ -f "$list" ] || continue
  while read -r name _; do
    case "$name" in ''|\#*) continue ;; esac
    grep -q -x -F "$name" "$build/tests.txt" || echo "$name" >> "$build/tests.txt"
  done < "$list"
done

export -f run_one
export build simulator
xargs -P "$jobs" -I{} bash -c 'run_one "$1"' _ {} < "$build/tests.txt" > "$build/results.txt"
sort -k2 "$build/results.txt" -o "$build/results.txt"
cat "$build/results.txt"

# -----------------------------------------------------------------------------
# Merge, annotate and report
# -----------------------------------------------------------------------------
data_files=()
while read -r name; do
  [ -s "$build/tests/$name/coverage.dat" ] && data_files+=("$build/tests/$name/coverage.dat")
done < "$build/tests.txt"
if [ ${#data_files[@]} -eq 0 ]; then
  echo "error: no coverage data written" >&2
  exit 1
fi
if ! verilator_coverage --write "$build/merged.dat" "${data_files[@]}" > "$build/merge.out" 2>&1; then
  cat "$build/merge.out" >&2
  echo "error: verilator_coverage merge failed" >&2
  exit 1
fi
if ! verilator_coverage --annotate "$build/annotate" --annotate-all --annotate-points \
    --annotate-min 1 "$build/merged.dat" > "$build/annotate.out" 2>&1; then
  cat "$build/annotate.out" >&2
  echo "error: verilator_coverage annotate failed" >&2
  exit 1
fi

python3 dv/coverage/log_cover.py --output "$build/log_cover.txt" \
  $(sed "s|^|$build/tests/|; s|\$|/sim.log|" "$build/tests.txt") || exit 1

python3 dv/coverage/coverage_report.py \
  --merged "$build/merged.dat" \
  --annotate "$build/annotate" \
  --annotate-summary "$build/annotate.out" \
  --exclusions dv/coverage/exclusions.txt \
  --file-list rtl/fu.f \
  --cover-source dv/tb/fu_tb_cover.sv \
  --log-cover "$build/log_cover.txt" \
  --results "$build/results.txt" \
  --tests "$build/tests.txt" \
  --report "$build/report.txt"
status=$?
echo "report: $build/report.txt"
exit $status
