#!/usr/bin/env bash
# =============================================================================
# run_seed_tb.sh
# Build and run the seed unit test at two sizes
# =============================================================================
#
# Usage: dv/jet/unit/run_seed_tb.sh [build folder]
# The build folder defaults to build/jet_unit/seed. The unit is built at
# REGIONS 18 KEPT 8 and at REGIONS 6 KEPT 4, one build after the other, each
# with the bound checker, and each build runs SEEDS (default "1 2 3") with
# EVENTS random events (default 300) after the directed ones.

set -u -o pipefail

repository=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$repository" || exit 2

build=${1:-build/jet_unit/seed}
seeds=${SEEDS:-1 2 3}
events=${EVENTS:-300}
mkdir -p "$build"
build=$(cd "$build" && pwd)
command -v verilator > /dev/null || { echo "run_seed_tb: FAIL verilator not found"; exit 1; }

checker=dv/jet/checkers/fu_jet_seed_checker.sv
sources=(rtl/fu_jet_cone.v rtl/fu_jet_seed_node.v rtl/fu_jet_seed_tree.v rtl/fu_jet_seed.v "$checker"
  dv/jet/unit/fu_jet_seed_tb.sv)
for file in "${sources[@]}"; do
  [ -f "$file" ] || { echo "run_seed_tb: FAIL $file not found"; exit 1; }
done
# Loops of the reference and the event builders are left rolled: unrolled,
# they multiply the generated C++ about six times and its compile time more.
common=(--binary --timing --assert -Wall -Wno-fatal -j 2 --x-assign unique --x-initial unique
  --unroll-count 4 -Irtl/include --top-module fu_jet_seed_tb)
sizes=("full 18 8" "reduced 6 4")

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
status=0
for size in "${sizes[@]}"; do
  read -r name regions kept <<< "$size"
  log="$build/$name.build.log"
  if ! verilator "${common[@]}" -GREGIONS="$regions" -GKEPT="$kept" --Mdir "$build/$name" \
      "${sources[@]}" > "$log" 2>&1; then
    tail -n 30 "$log"
    echo "run_seed_tb: $name FAIL, build, see $log"
    status=1
    continue
  fi
  # Warnings of the RTL belong to the lint target
  if grep -E "^%(Warning|Error)[^:]*: (dv/jet/unit/|$checker)" "$log"; then
    echo "run_seed_tb: $name FAIL, testbench or checker warnings"
    rm -f "$build/$name/Vfu_jet_seed_tb"
    status=1
  fi
done

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
for size in "${sizes[@]}"; do
  read -r name regions kept <<< "$size"
  if [ ! -x "$build/$name/Vfu_jet_seed_tb" ]; then
    echo "run_seed_tb: $name FAIL, no simulator"
    status=1
    continue
  fi
  for seed in $seeds; do
    log="$build/$name.seed$seed.log"
    if "$build/$name/Vfu_jet_seed_tb" +seed="$seed" +events="$events" +verilator+rand+reset+2 \
        +verilator+seed+"$seed" > "$log" 2>&1 && grep -q "^fu_jet_seed_tb PASS" "$log"; then
      echo "run_seed_tb: $name seed $seed PASS, $(grep -m 1 'done checks' "$log" | sed 's/^fu_jet_seed_tb: //')"
    else
      echo "run_seed_tb: $name seed $seed FAIL, see $log"
      grep -E 'ERROR|Assertion|%Error|FAIL' "$log" | head -n 12
      status=1
    fi
  done
done
exit $status
