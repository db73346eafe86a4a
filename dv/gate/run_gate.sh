#!/usr/bin/env bash
# =============================================================================
# run_gate.sh
# Gate-level test and reset check of the correlator netlist
# =============================================================================
#
# Usage: dv/gate/run_gate.sh [build folder]
# The netlist is the layout flow's synthesized netlist of the whole reduced
# fu_top from make pnr-synth. The layouts of make pnr take the correlator unit
# by unit, so no routed netlist of the whole top exists. FU_GATE_NETLIST names
# another netlist of the same build, FU_GATE_TEST the top-level test.
set -u -o pipefail

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2
build=${1:-build}
mkdir -p "$build"
build=$(cd "$build" && pwd)
work=$build/gate
results=$build/pnr_synth/results/asap7/fusilier_pf/base
netlist=${FU_GATE_NETLIST:-$results/1_2_yosys.v}
test_name=${FU_GATE_TEST:-back_to_back_full}

block=correlator
source dv/gate/gate_common.sh
gate_setup
[ -s "$netlist" ] || fail "netlist $netlist not found, run make pnr-synth first"

# Sizes of the laid-out build, as the reduced build's definition gives them
read -r -a sizes < <(awk '$1 == "FU_REDUCED_PARAMS" && $2 == ":=" && NF % 2 == 0 {
  for (i = 3; i < NF; i += 2) printf "%s=%s ", $i, $(i + 1) }' syn/reduced.mk)
[ ${#sizes[@]} -gt 0 ] || fail "FU_REDUCED_PARAMS not found or not in pairs in syn/reduced.mk"
for size in "${sizes[@]}"; do
  [[ "$size" =~ ^(TRACKS|HADRONIC|EM|MUONS|PAIR_UNITS|LINK_LANES|CANDIDATES)=[1-9][0-9]*$ ]] ||
    fail "FU_REDUCED_PARAMS item $size is not a size parameter with a count"
done
config_id=0
for size in "${sizes[@]}"; do
  case "${size%%=*}" in
    TRACKS) config_id=$((config_id | ${size#*=})) ;;
    HADRONIC) config_id=$((config_id | ${size#*=} << 8)) ;;
    EM) config_id=$((config_id | ${size#*=} << 16)) ;;
    MUONS) config_id=$((config_id | ${size#*=} << 24)) ;;
  esac
done
rm -rf "$work"
mkdir -p "$work"
echo "$block gate: netlist $netlist, ${sizes[*]}"

gate_cell_check

# -----------------------------------------------------------------------------
# Top-level test in Verilator
# -----------------------------------------------------------------------------
# The netlist's fu_top has no parameters, so the testbench's overrides of its
# sizes are dropped (PINNOTFOUND). The testbench writes its own sizes to the
# log, and the model checks the netlist at those sizes. The bound checkers
# name RTL modules and are left out.
arguments=(--binary --timing -Wno-fatal -Wno-PINNOTFOUND -j 2 --timescale 1ns/10ps
  --x-assign unique --x-initial unique -Irtl/include -Idv/tb
  "${verilator_cell_models[@]}" "$netlist" "${macro_models[@]}"
  dv/tb/fu_tb_if.sv dv/tb/fu_tb_pkg.sv dv/tb/fu_tb_logger.sv dv/tb/tb_top.sv
  --top-module tb_top "${sizes[@]/#/-G}" --Mdir "$work/verilator" -o Vtb_gate)
verilator "${arguments[@]}" >"$work/verilator.log" 2>&1 ||
  fail "Verilator build failed, see $work/verilator.log"

folder=$work/$test_name
mkdir -p "$folder"
FU_SIZES="${sizes[*]}" python3 dv/tests/gen_cases.py "$test_name" "$folder/scenario.txt" ||
  fail "scenario generation"
seed=$(awk '$1 == "SEED" { print $2; exit }' "$folder/scenario.txt")
closes=$(awk '$1 == "CLOSES" { print $2; exit }' "$folder/scenario.txt")
"$work/verilator/Vtb_gate" +scenario="$folder/scenario.txt" +log="$folder/sim.log" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" >"$folder/sim.out" 2>&1 ||
  fail "$test_name simulation failed, see $folder/sim.out"
python3 dv/model/fu_check.py "$folder/sim.log" --expect-events "${closes:?}" >"$folder/check.out" 2>&1 ||
  fail "$test_name differs from the model, see $folder/check.out"
echo "$block gate: $test_name $(tail -n 1 "$folder/check.out")"

# -----------------------------------------------------------------------------
# Reset from X in Icarus
# -----------------------------------------------------------------------------
iverilog -o "$work/reset.vvp" -s fu_gate_reset_tb dv/gate/fu_gate_reset_tb.v \
  dv/gate/fu_gate_reset_host.v "${cell_models[@]}" "$netlist" "${macro_models[@]}" >"$work/iverilog.log" 2>&1 ||
  fail "Icarus build failed, see $work/iverilog.log"
gate_reset_checks "$work/reset.vvp" 5 +config_id="$(printf '%08x' "$config_id")"
echo "$block gate: PASS"
