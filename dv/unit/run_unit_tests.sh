#!/usr/bin/env bash
# =============================================================================
# run_unit_tests.sh
# Build and run every unit testbench
# =============================================================================
set -uo pipefail

if [ $# -ne 1 ]; then
  echo "usage: bash dv/unit/run_unit_tests.sh <build-dir>" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$1"
build_root=$(cd "$1" && pwd)
build=$build_root/unit
seed=${SEED:-1}
units=" ${UNITS:-link link_reduced link_split puppi puppi_reduced sort sort_reduced ram} "
jobs=2
passed=0
failed=0

cd "$root"

result() {
  local name=$1 status=$2 detail=$3
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    echo "unit: $name PASS"
  else
    failed=$((failed + 1))
    echo "unit: $name FAIL, $detail"
  fi
}

for tool in verilator python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "unit: $tool not found"
    echo "unit: 0 passed, 1 failed"
    exit 1
  fi
done

# UNITS selects some of the testbenches, an unknown name fails
for unit in $units; do
  case "$unit" in
    link | link_reduced | link_split | puppi | puppi_reduced | sort | sort_reduced | ram) ;;
    *) result "$unit" FAIL "unknown unit in UNITS" ;;
  esac
done

# -----------------------------------------------------------------------------
# Linker, PUPPI and sorter testbenches
# -----------------------------------------------------------------------------
# A reduced run builds the testbench and writes its cases at the values that
# syn/reduced.mk gives for the parameters of its unit. link_split runs the
# linker testbench at a legal size where the muons fall in two passes, which
# neither build has.
declare -A run_names=(
  [link]="TRACKS HADRONIC EM MUONS LINK_LANES"
  [puppi]="TRACKS HADRONIC EM PAIR_UNITS"
  [sort]="TRACKS PAIR_UNITS CANDIDATES"
)
declare -A reduced_values=()
declare -A split_values=()

# Name and value pairs into an associative array, empty when they are no pairs
read_pairs() {
  local -n pairs=$1
  local words index
  read -ra words <<<"$2"
  [ $((${#words[@]} % 2)) -eq 0 ] || return 1
  for ((index = 0; index + 1 < ${#words[@]}; index += 2)); do
    pairs[${words[$index]}]=${words[$((index + 1))]}
  done
}

reduced_problem=""
if [ ! -f syn/reduced.mk ]; then
  reduced_problem="syn/reduced.mk is missing"
elif ! read_pairs reduced_values "$(sed -n 's/^FU_REDUCED_PARAMS *:= *//p' syn/reduced.mk)"; then
  reduced_problem="FU_REDUCED_PARAMS in syn/reduced.mk is not name and value pairs"
fi
read_pairs split_values "TRACKS 12 HADRONIC 8 EM 6 MUONS 3 LINK_LANES 8"

for run in link link_reduced link_split puppi puppi_reduced sort sort_reduced; do
  [[ "$units" == *" $run "* ]] || continue
  unit=${run%_*}
  unit_build=$build/$run
  generator_sizes=()
  parameters=()
  mkdir -p "$unit_build/cases"

  if [ "$run" != "$unit" ]; then
    if [ "$run" = link_split ]; then
      declare -n values=split_values
      source_name="the split size"
    else
      declare -n values=reduced_values
      source_name=syn/reduced.mk
      if [ -n "$reduced_problem" ]; then
        result "${run}_parameters" FAIL "$reduced_problem"
        continue
      fi
    fi
    missing=""
    sizes=""
    for name in ${run_names[$unit]}; do
      value=${values[$name]:-}
      if [[ "$value" =~ ^[0-9]+$ ]]; then
        parameters+=("-G$name=$value")
        sizes="$sizes $name $value"
      else
        missing="$missing $name"
      fi
    done
    unset -n values
    if [ -n "$missing" ]; then
      result "${run}_parameters" FAIL "no whole-number value in $source_name for$missing"
      continue
    fi
    generator_sizes=(--sizes "${sizes# }")
  fi

  if ! python3 "dv/unit/$unit/gen_$unit.py" "${generator_sizes[@]}" "$unit_build/cases" \
    >"$unit_build/gen.log" 2>&1; then
    result "${run}_generator" FAIL "see $unit_build/gen.log"
    continue
  fi
  mapfile -t tests <"$unit_build/gen.log"
  names=()
  for test in "${tests[@]}"; do
    names+=("$run${test#"$unit"}")
  done
  if [ ${#tests[@]} -eq 0 ]; then
    result "${run}_generator" FAIL "no test cases written"
    continue
  fi

  sources=()
  missing=""
  for file in "rtl/fu_$unit.v" rtl/fu_ram_1r1w.v; do
    [ -f "$file" ] || missing="$missing $file"
  done
  for file in rtl/fu_"$unit"*.v rtl/fu_ram_1r1w.v; do
    [ -f "$file" ] && sources+=("$file")
  done
  for file in dv/checkers/fu_ram_1r1w_checker.sv "dv/checkers/fu_${unit}_checker.sv"; do
    [ -f "$file" ] && sources+=("$file")
  done
  sources+=("dv/unit/$unit/tb_$unit.sv")

  if [ -n "$missing" ]; then
    for name in "${names[@]}"; do
      result "$name" FAIL "missing$missing"
    done
    continue
  fi

  if ! verilator --binary --timing --assert -Wall -j "$jobs" --timescale 1ns/1ps -Irtl/include -Idv/unit \
    --top-module "tb_$unit" -Mdir "$unit_build/obj" "${parameters[@]}" dv/unit/unit_lint.vlt "${sources[@]}" \
    >"$unit_build/build.log" 2>&1; then
    for name in "${names[@]}"; do
      result "$name" FAIL "build failed, see $unit_build/build.log"
    done
    continue
  fi

  for index in "${!tests[@]}"; do
    test=${tests[$index]}
    log=$unit_build/$test.log
    if "$unit_build/obj/Vtb_$unit" +case="$unit_build/cases/$test.case" +seed="$seed" >"$log" 2>&1 \
      && grep -q "^tb_$unit: PASS" "$log"; then
      result "${names[$index]}" PASS ""
    else
      result "${names[$index]}" FAIL "see $log"
      grep -m 5 "ERROR\|FAIL\|Assertion\|%Error" "$log" | sed 's/^/unit:   /'
    fi
  done
done

# -----------------------------------------------------------------------------
# RAM wrapper testbench
# -----------------------------------------------------------------------------
if [[ "$units" != *" ram "* ]]; then
  :
elif [ -f dv/unit/run_ram_tb.sh ]; then
  mkdir -p "$build"
  if FU_BUILD_DIR=$build_root bash dv/unit/run_ram_tb.sh >"$build/ram.log" 2>&1; then
    result ram_wrappers PASS ""
  else
    result ram_wrappers FAIL "see $build/ram.log"
  fi
else
  result ram_wrappers FAIL "dv/unit/run_ram_tb.sh is missing"
fi

echo "unit: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
