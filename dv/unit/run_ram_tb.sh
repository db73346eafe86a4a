#!/usr/bin/env bash
# =============================================================================
# run_ram_tb.sh
# Build and run the RAM wrapper unit test
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${FU_BUILD_DIR:-$root/build}/unit/fu_ram
seed=${SEED:-1}
cycles=${CYCLES:-40000}

cd "$root"
command -v verilator >/dev/null || { echo "run_ram_tb: verilator not found" >&2; exit 1; }

sources=(
  rtl/fu_ram_1r1w.v
  rtl/fu_reset_sync.v
  rtl/asap7/fu_ram_1r1w_asap7.v
  dv/checkers/fu_ram_1r1w_checker.sv
  dv/unit/fu_ram_tb.sv
)
common=(--binary --timing --assert -Wall --timescale 1ns/1ps -j 2 -Irtl/include --top-module fu_ram_tb)

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
mkdir -p "$build"
verilator "${common[@]}" -Mdir "$build/behavioural" "${sources[@]}" \
  >"$build/behavioural.build.log" 2>&1 || { cat "$build/behavioural.build.log"; exit 1; }

# Unknown macro outputs become random values, so a read of stale macro data shows.
verilator "${common[@]}" -Mdir "$build/macro" +define+FU_ASAP7_MACROS \
  --x-assign unique --x-initial unique -f dv/models/asap7/models.f "${sources[@]}" \
  >"$build/macro.build.log" 2>&1 || { cat "$build/macro.build.log"; exit 1; }

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
status=0
run() {
  local name=$1
  shift
  if "$@" >"$build/$name.log" 2>&1 && grep -q "fu_ram_tb PASS" "$build/$name.log"; then
    echo "run_ram_tb: $name PASS"
  else
    echo "run_ram_tb: $name FAIL, see $build/$name.log"
    tail -n 20 "$build/$name.log"
    status=1
  fi
}

run behavioural "$build/behavioural/Vfu_ram_tb" +seed="$seed" +cycles="$cycles"
run macro "$build/macro/Vfu_ram_tb" +seed="$seed" +cycles="$cycles" \
  +verilator+rand+reset+2 +verilator+seed+"$seed"

# The checker must stop a run that reads and writes one address in a cycle.
if "$build/behavioural/Vfu_ram_tb" +seed="$seed" +cycles="$cycles" +collide \
  >"$build/collision.log" 2>&1; then
  echo "run_ram_tb: collision FAIL, the run passed with a read-write collision"
  status=1
elif grep -q "read and write of address" "$build/collision.log"; then
  echo "run_ram_tb: collision PASS, checker fired"
else
  echo "run_ram_tb: collision FAIL, see $build/collision.log"
  tail -n 20 "$build/collision.log"
  status=1
fi

exit $status
