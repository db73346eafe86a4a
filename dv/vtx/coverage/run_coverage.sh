#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh
# Vertex finder line, branch and cover point coverage
# =============================================================================
#
# Usage: dv/vtx/coverage/run_coverage.sh [jobs] [build folder]
# Jobs is the number of tests run at once (default 2). The build folder
# defaults to build/vtx_coverage at the repository root.

set -u -o pipefail

repository=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$repository" || exit 2

jobs=${1:-2}
build=${2:-build/vtx_coverage}
mkdir -p "$build"
build=$(cd "$build" && pwd)
simulator="$build/verilator/Vfu_vtx_tb"
filelist=rtl/fu_vtx.f

for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "error: $tool not found" >&2
    exit 1
  fi
done
for file in "$filelist" dv/vtx/tests.list dv/vtx/gen_vtx_cases.py dv/vtx/model/fu_vtx_check.py \
    dv/vtx/coverage/exclusions.txt dv/vtx/coverage/fu_vtx_cover.sv dv/vtx/coverage/vtx_coverage_report.py \
    dv/coverage/coverage_report.py; do
  if [ ! -f "$file" ]; then
    echo "error: $file not found" >&2
    exit 1
  fi
done

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# Same sources and options as dv/vtx/run_test.sh, with coverage and the cover
# points bound into the units.
build_testbench() {
  local sources rtl_files checkers arguments stamp="$build/verilator/arguments.txt"
  shopt -s nullglob
  rtl_files=$(grep -v -E '^\s*($|#|//|[-+])' "$filelist")
  checkers=(dv/vtx/checkers/*.sv dv/vtx/formal/*_sva.sv)
  sources=("$filelist" rtl/include/*.vh "${checkers[@]}" dv/vtx/tb/*.sv dv/vtx/tb/*.svh
    dv/vtx/coverage/fu_vtx_cover.sv $rtl_files)
  arguments=(--binary --timing --assert -Wall -Wno-fatal -j 2
    --coverage-line --coverage-user
    --x-assign unique --x-initial unique
    -Irtl/include -Idv/vtx/tb -f "$filelist"
    "${checkers[@]}" dv/vtx/coverage/fu_vtx_cover.sv
    dv/vtx/tb/fu_vtx_tb_if.sv dv/vtx/tb/fu_vtx_tb_pkg.sv dv/vtx/tb/fu_vtx_tb_logger.sv dv/vtx/tb/fu_vtx_tb.sv
    --top-module fu_vtx_tb --Mdir "$build/verilator" -o Vfu_vtx_tb)
  if [ -x "$simulator" ] && [ "$(cat "$stamp" 2>/dev/null)" = "${arguments[*]}" ]; then
    local stale=0 file
    for file in "${sources[@]}"; do
      [ "$file" -nt "$simulator" ] && stale=1
    done
    [ $stale -eq 0 ] && return 0
  fi
  if ! verilator "${arguments[@]}" > "$build/verilator.log" 2>&1; then
    tail -n 40 "$build/verilator.log" >&2
    echo "error: coverage testbench build failed, see $build/verilator.log" >&2
    return 1
  fi
  if grep -E '^%(Warning|Error)[^:]*: dv/vtx/(tb|coverage)/' "$build/verilator.log" >&2; then
    rm -f "$simulator"
    echo "error: testbench or cover point warnings, see $build/verilator.log" >&2
    return 1
  fi
  echo "${arguments[*]}" > "$stamp"
}

# -----------------------------------------------------------------------------
# One test
# -----------------------------------------------------------------------------
run_one() {
  local name=$1 folder="$build/tests/$1" seed emitted discarded expect=()
  rm -rf "$folder"
  mkdir -p "$folder"
  if ! python3 dv/vtx/gen_vtx_cases.py "$name" "$folder/scenario.txt" > "$folder/generate.out" 2>&1; then
    echo "FAIL $name: scenario generation"
    return 1
  fi
  seed=$(awk '$1 == "SEED" { print $2; exit }' "$folder/scenario.txt")
  emitted=$(awk '$1 == "EXPECT_EMITTED" { print $2; exit }' "$folder/scenario.txt")
  discarded=$(awk '$1 == "EXPECT_DISCARDED" { print $2; exit }' "$folder/scenario.txt")
  [ -n "$emitted" ] && expect+=(--expect-emitted "$emitted")
  [ -n "$discarded" ] && expect+=(--expect-discarded "$discarded")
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
  if ! python3 dv/vtx/model/fu_vtx_check.py "$folder/sim.log" "${expect[@]}" \
      --report "$folder/check.out" > /dev/null 2>&1; then
    echo "FAIL $name: check, see $folder/check.out"
    return 1
  fi
  echo "PASS $name: $(tail -n 2 "$folder/check.out" | head -n 1 | sed 's/^check: //')"
}

# -----------------------------------------------------------------------------
# Suite
# -----------------------------------------------------------------------------
build_testbench || exit 1
rm -rf "$build/tests" "$build/annotate" "$build/merged.dat" "$build/report.txt"
mkdir -p "$build/tests"

grep -v -E '^\s*(#|$)' dv/vtx/tests.list | awk '{ print $1 }' | awk '!seen[$0]++' > "$build/tests.txt"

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

known=()
[ -f dv/vtx/known_issues.list ] && known=(--known-issues dv/vtx/known_issues.list)
python3 dv/vtx/coverage/vtx_coverage_report.py \
  --merged "$build/merged.dat" \
  --annotate "$build/annotate" \
  --annotate-summary "$build/annotate.out" \
  --exclusions dv/vtx/coverage/exclusions.txt \
  --file-list "$filelist" \
  --rtl-pattern 'rtl/fu_vtx_*.v' \
  --cover-source dv/vtx/coverage/fu_vtx_cover.sv \
  --results "$build/results.txt" \
  --tests "$build/tests.txt" \
  "${known[@]}" \
  --plan-table "$build/cover_points.rst" \
  --report "$build/report.txt"
status=$?
echo "report: $build/report.txt"
exit $status
