#!/usr/bin/env bash
# =============================================================================
# run_jet_gate.sh
# Gate-level test and reset check of the jet engine netlist
# =============================================================================
#
# Usage: dv/gate/run_jet_gate.sh [build folder]
# The netlist is the layout flow's synthesized netlist of the reduced
# fu_jet_top from make jet-pnr-synth, at the sizes of FU_JET_REDUCED_PARAMS in
# syn/jet_reduced.mk. FU_GATE_NETLIST names another netlist of the same build,
# FU_GATE_TEST the top-level test.
set -u -o pipefail
export PYTHONDONTWRITEBYTECODE=1

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2
build=${1:-build}
mkdir -p "$build"
build=$(cd "$build" && pwd)
work=$build/jet_gate
results=$build/jet_pnr_synth/results/asap7/fusilier_jet/base
netlist=${FU_GATE_NETLIST:-$results/1_2_yosys.v}
test_name=${FU_GATE_TEST:-jet_back_to_back_mixed}
checker=dv/jet/model/fu_jet_check.py

block=jet
source dv/gate/gate_common.sh
gate_setup
[ -s "$netlist" ] || fail "netlist $netlist not found, run make jet-pnr-synth first"
[ -f "$checker" ] || fail "$checker not found"

# -----------------------------------------------------------------------------
# Sizes and CONFIG_ID
# -----------------------------------------------------------------------------
include=rtl/include
gate_header_value FU_JET_REGIONS "$include/fu_jet_defaults.vh"
regions=$value
gate_header_value FU_JET_KEPT "$include/fu_jet_defaults.vh"
kept=$value
read -r -a sizes < <(awk '$1 == "FU_JET_REDUCED_PARAMS" && $2 == ":=" && NF % 2 == 0 {
  for (i = 3; i < NF; i += 2) printf "%s=%s ", $i, $(i + 1) }' syn/jet_reduced.mk)
[ ${#sizes[@]} -gt 0 ] || fail "FU_JET_REDUCED_PARAMS not found or not in pairs in syn/jet_reduced.mk"
for size in "${sizes[@]}"; do
  case "$size" in
    REGIONS=*) regions=${size#*=} ;;
    KEPT=*) kept=${size#*=} ;;
    *) fail "FU_JET_REDUCED_PARAMS item $size is not a size that the jet testbench takes" ;;
  esac
  [[ "${size#*=}" =~ ^[1-9][0-9]*$ ]] || fail "FU_JET_REDUCED_PARAMS item $size is not a count"
done

# The seed count and examination limit come from the jet model and the
# CONFIG_ID field positions from the datasheet's register table, so that a
# wrong value or position in the RTL shows.
fixed=$(python3 -c '
import sys
sys.path.insert(0, "dv/jet/model")
import fu_jet_model
print(fu_jet_model.JETS, fu_jet_model.SEED_EXAMINE)' 2>&1) ||
  fail "jet model constants JETS and SEED_EXAMINE not read from dv/jet/model: ${fixed##*$'\n'}"
[[ "$fixed" =~ ^([1-9][0-9]*)\ ([1-9][0-9]*)$ ]] && [ "${BASH_REMATCH[1]}" -le 255 ] &&
  [ "${BASH_REMATCH[2]}" -le 255 ] ||
  fail "jet model constants JETS and SEED_EXAMINE are not two counts of 1 to 255: $fixed"
jets=${BASH_REMATCH[1]}
examine=${BASH_REMATCH[2]}
config_id=$((regions | kept << 8 | jets << 16 | examine << 24))
gate_header_value JET_APB_ADDRESS_WIDTH "$include/fu_jet_csr_map.vh"
address_width=$value

gate_ports fu_jet_top "$netlist" "region_tready=$regions" "apb_paddr=$address_width"

rm -rf "$work"
mkdir -p "$work"
echo "$block gate: netlist $netlist, REGIONS=$regions KEPT=$kept"

gate_cell_check

# -----------------------------------------------------------------------------
# Top-level test in Verilator
# -----------------------------------------------------------------------------
# The scenario comes first, so that a test that cannot run at these sizes
# fails before the build.
folder=$work/$test_name
mkdir -p "$folder"
python3 dv/jet/gen_jet_cases.py --regions "$regions" --kept "$kept" "$test_name" "$folder/scenario.txt" \
  >"$folder/generate.out" 2>&1
status=$?
[ $status -ne 3 ] || fail "$test_name cannot run at REGIONS=$regions KEPT=$kept, see $folder/generate.out"
[ $status -eq 0 ] || fail "$test_name scenario generation failed, see $folder/generate.out"
gate_expectations "$folder/scenario.txt"

# The netlist's fu_jet_top has no parameters, so the testbench's overrides of
# its sizes are dropped (PINNOTFOUND) and the testbench takes them as defines.
# The testbench reaches the engine through its ports only. The bound checkers
# and the SVA forms of the proofs name RTL modules and are left out.
arguments=(--binary --timing -Wno-fatal -Wno-PINNOTFOUND -j 2
  --x-assign unique --x-initial unique
  +define+FU_JET_TB_REGIONS="$regions" +define+FU_JET_TB_KEPT="$kept"
  -I"$include" -Idv/jet/tb
  "${verilator_cell_models[@]}" "$netlist" "${macro_models[@]}"
  dv/jet/tb/fu_jet_tb_if.sv dv/jet/tb/fu_jet_tb_pkg.sv dv/jet/tb/fu_jet_tb_logger.sv dv/jet/tb/fu_jet_tb.sv
  --top-module fu_jet_tb --Mdir "$work/verilator" -o Vfu_jet_tb_gate)
verilator "${arguments[@]}" >"$work/verilator.log" 2>&1 ||
  fail "Verilator build failed, see $work/verilator.log"

"$work/verilator/Vfu_jet_tb_gate" +scenario="$folder/scenario.txt" +log="$folder/sim.log" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" >"$folder/sim.out" 2>&1 ||
  fail "$test_name simulation failed, see $folder/sim.out"
gate_model_check "$checker" "$folder/sim.log" "$folder/check.out"

# -----------------------------------------------------------------------------
# Reset from X in Icarus
# -----------------------------------------------------------------------------
# Each bit of region_tready is a control output of its own, then jet_tvalid,
# jet_tlast, apb_pready, apb_pslverr and irq
iverilog -o "$work/reset.vvp" -s fu_jet_gate_reset_tb -I"$include" -Pfu_jet_gate_reset_tb.REGIONS="$regions" \
  dv/gate/fu_jet_gate_reset_tb.v dv/gate/fu_gate_reset_host.v "${cell_models[@]}" "$netlist" \
  "${macro_models[@]}" >"$work/iverilog.log" 2>&1 ||
  fail "Icarus build failed, see $work/iverilog.log"
gate_reset_checks "$work/reset.vvp" $((regions + 5)) +config_id="$(printf '%08x' "$config_id")"
echo "$block gate: PASS"
