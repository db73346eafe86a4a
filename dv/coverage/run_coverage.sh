#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh
# Line, branch and cover point coverage of a block's suite
# =============================================================================
#
# Usage: dv/coverage/run_coverage.sh <correlator | vtx | jet> [build folder]
# The block's settings come from dv/coverage/<block>.conf, which also names
# the default build folder. FU_COVERAGE_JOBS sets the number of tests run at
# once (default 2).

set -u -o pipefail

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2

block=${1:-}
settings=dv/coverage/$block.conf
if [ -z "$block" ] || [ ! -f "$settings" ]; then
  echo "usage: $0 <correlator | vtx | jet> [build folder]" >&2
  exit 2
fi
shopt -s nullglob
source "$settings"

jobs=${FU_COVERAGE_JOBS:-2}
build=${2:-$default_build}
mkdir -p "$build"
build=$(cd "$build" && pwd)
simulator="$build/verilator/V$testbench_top"

for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "error: $tool not found" >&2
    exit 1
  fi
done
if [ ${#test_lists[@]} -eq 0 ]; then
  echo "error: $settings names no test list" >&2
  exit 1
fi
for file in "$file_list" "${test_lists[@]}" "$generator" "$checker" "$exclusions" "${testbench[@]}" \
    "${cover[@]}" "$cover_points" dv/coverage/coverage_report.py ${log_cover:+"$log_cover"}; do
  if [ ! -f "$file" ]; then
    echo "error: $file not found" >&2
    exit 1
  fi
done

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# Same sources and options as the block's run_test.sh, with coverage and the
# cover points bound in.
build_testbench() {
  local sources rtl_files arguments folders stamp="$build/verilator/arguments.txt"
  rtl_files=$(grep -v -E '^\s*($|#|//|[-+])' "$file_list")
  sources=("$file_list" rtl/include/*.vh "${checkers[@]}" "$testbench_folder"/*.sv "$testbench_folder"/*.svh
    "${cover[@]}" $rtl_files)
  arguments=(--binary --timing --assert -Wall -Wno-fatal -j 2
    --coverage-line --coverage-user
    --x-assign unique --x-initial unique
    -Irtl/include -I"$testbench_folder" -f "$file_list"
    "${checkers[@]}" "${testbench[@]}" "${cover[@]}"
    --top-module "$testbench_top" --Mdir "$build/verilator" -o "V$testbench_top")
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
  # Warnings in the testbench and cover files fail the build. Those of the
  # design and checkers are the lint target's job.
  folders=$(printf '%s\n' "$testbench_folder" "${cover[@]%/*}" | sort -u | paste -s -d '|')
  if grep -E "^%(Warning|Error)[^:]*: ($folders)/" "$build/verilator.log" >&2; then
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
  local name=$1 folder="$build/tests/$1" seed line key option presence value status summary expect=()
  rm -rf "$folder"
  mkdir -p "$folder"
  if ! python3 "$generator" "$name" "$folder/scenario.txt" > "$folder/generate.out" 2>&1; then
    echo "FAIL $name: scenario generation"
    return 1
  fi
  seed=$(awk '$1 == "SEED" { print $2; exit }' "$folder/scenario.txt")
  while read -r line; do
    read -r key option presence <<< "$line"
    value=$(awk -v key="$key" '$1 == key { print $2; exit }' "$folder/scenario.txt")
    if [ -n "$value" ]; then
      expect+=("$option" "$value")
    elif [ "$presence" = required ]; then
      echo "FAIL $name: scenario has no $key line"
      return 1
    fi
  done <<< "$expectation_lines"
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
  python3 "$checker" "$folder/sim.log" "${expect[@]}" > "$folder/check.out" 2>&1
  status=$?
  summary=$(awk 'sub(/^check: /, "") { text = text (text == "" ? "" : ", ") $0 } END { print text }' \
    "$folder/check.out")
  if [ $status -ne 0 ]; then
    echo "FAIL $name: check${summary:+ ($summary)}, see $folder/check.out"
    return 1
  fi
  echo "PASS $name: $summary"
}

# -----------------------------------------------------------------------------
# Suite
# -----------------------------------------------------------------------------
build_testbench || exit 1
rm -rf "$build/tests" "$build/annotate" "$build/merged.dat" "$build/report.txt"
mkdir -p "$build/tests"

grep -h -v -E '^\s*(#|$)' "${test_lists[@]}" | awk '!seen[$1]++ { print $1 }' > "$build/tests.txt"

export -f run_one
expectation_lines=$(printf '%s\n' "${expectations[@]}")
export build simulator generator checker expectation_lines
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

options=()
if [ -n "$log_cover" ]; then
  python3 "$log_cover" --output "$build/log_cover.txt" \
    $(sed "s|^|$build/tests/|; s|\$|/sim.log|" "$build/tests.txt") || exit 1
  options+=(--log-cover "$build/log_cover.txt")
fi
[ -n "$known_issues" ] && [ -f "$known_issues" ] && options+=(--known-issues "$known_issues")
[ -n "$plan_table" ] && options+=(--plan-table "$build/$plan_table")

python3 dv/coverage/coverage_report.py \
  --title "$title" \
  --target "$target" \
  --merged "$build/merged.dat" \
  --annotate "$build/annotate" \
  --exclusions "$exclusions" \
  --file-list "$file_list" \
  --rtl-pattern "$rtl_pattern" \
  --cover-source "$cover_points" \
  --line-target "$line_target" \
  --branch-target "$branch_target" \
  --results "$build/results.txt" \
  --tests "$build/tests.txt" \
  "${options[@]}" \
  --report "$build/report.txt"
status=$?
echo "report: $build/report.txt"
exit $status
