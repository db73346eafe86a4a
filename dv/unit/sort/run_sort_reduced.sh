#!/usr/bin/env bash
# =============================================================================
# run_sort_reduced.sh
# Sorter unit testbench at the reduced build's sizes
# =============================================================================
set -uo pipefail

if [ $# -ne 1 ]; then
  echo "usage: bash dv/unit/sort/run_sort_reduced.sh <build-dir>" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)/unit_reduced/sort
seed=${SEED:-1}
passed=0
failed=0

cd "$root"

result() {
  if [ "$2" = PASS ]; then
    passed=$((passed + 1))
    echo "unit: $1 PASS"
  else
    failed=$((failed + 1))
    echo "unit: $1 FAIL, $3"
  fi
}

finish() {
  echo "unit: $passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
}

for tool in verilator python3; do
  if ! command -v "$tool" >/dev/null; then
    result sort_reduced FAIL "$tool not found"
    finish
  fi
done

# -----------------------------------------------------------------------------
# Sizes of the reduced build
# -----------------------------------------------------------------------------
line=$(sed -n 's/^FU_REDUCED_PARAMS *:= *//p' syn/reduced.mk)
size() {
  echo "$line" | awk -v name="$1" '{ for (i = 1; i < NF; i += 2) if ($i == name) print $(i + 1) }'
}
tracks=$(size TRACKS)
pair_units=$(size PAIR_UNITS)
candidates=$(size CANDIDATES)
for value in "$tracks" "$pair_units" "$candidates"; do
  if ! [[ "$value" =~ ^[0-9]+$ ]]; then
    result sort_reduced FAIL "sizes not found in syn/reduced.mk"
    finish
  fi
done

# -----------------------------------------------------------------------------
# Cases, build and runs
# -----------------------------------------------------------------------------
mkdir -p "$build/cases"
if ! python3 dv/unit/sort/gen_sort.py "$build/cases" --tracks "$tracks" --pair-units "$pair_units" \
  --candidates "$candidates" >"$build/gen.log" 2>&1; then
  result sort_reduced_generator FAIL "see $build/gen.log"
  finish
fi
mapfile -t tests <"$build/gen.log"
if [ ${#tests[@]} -eq 0 ]; then
  result sort_reduced_generator FAIL "no test cases written"
  finish
fi

if ! verilator --binary --timing --assert -Wall -j 2 --timescale 1ns/1ps -Irtl/include -Idv/unit \
  --top-module tb_sort -GTRACKS="$tracks" -GPAIR_UNITS="$pair_units" -GCANDIDATES="$candidates" \
  -Mdir "$build/obj" dv/unit/unit_lint.vlt rtl/fu_sort*.v rtl/fu_ram_1r1w.v \
  dv/checkers/fu_ram_1r1w_checker.sv dv/checkers/fu_sort_checker.sv dv/unit/sort/tb_sort.sv \
  >"$build/build.log" 2>&1; then
  for test in "${tests[@]}"; do
    result "${test/sort_/sort_reduced_}" FAIL "build failed, see $build/build.log"
  done
  finish
fi

for test in "${tests[@]}"; do
  log=$build/$test.log
  name=${test/sort_/sort_reduced_}
  if "$build/obj/Vtb_sort" +case="$build/cases/$test.case" +seed="$seed" >"$log" 2>&1 \
    && grep -q "^tb_sort: PASS" "$log"; then
    result "$name" PASS ""
  else
    result "$name" FAIL "see $log"
    grep -m 5 "ERROR\|FAIL\|Assertion\|%Error" "$log" | sed 's/^/unit:   /'
  fi
done
finish
