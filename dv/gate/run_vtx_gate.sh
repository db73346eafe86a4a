#!/usr/bin/env bash
# =============================================================================
# run_vtx_gate.sh
# Gate-level test and reset check of the vertex finder netlist
# =============================================================================
#
# Usage: dv/gate/run_vtx_gate.sh [build folder]
# The netlist is the layout flow's synthesized netlist of the reduced
# fu_vtx_top from make vtx-pnr-synth, at the sizes of FU_VTX_PNR_PARAMS in
# syn/orfs/vtx_config.mk. FU_GATE_NETLIST names another netlist of the same
# build, FU_GATE_TEST the top-level test.
set -u -o pipefail

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2
build=${1:-build}
mkdir -p "$build"
build=$(cd "$build" && pwd)
work=$build/vtx_gate
results=$build/vtx_pnr_synth/results/asap7/fusilier_vtx/base
netlist=${FU_GATE_NETLIST:-$results/1_2_yosys.v}
test_name=${FU_GATE_TEST:-vtx_back_to_back_full}

block=vtx
source dv/gate/gate_common.sh
gate_setup
[ -s "$netlist" ] || fail "netlist $netlist not found, run make vtx-pnr-synth first"

# -----------------------------------------------------------------------------
# Sizes
# -----------------------------------------------------------------------------
# The laid-out build's sizes as FU_VTX_PNR_PARAMS gives them, the others at
# the defaults of rtl/include/fu_vtx_defaults.vh. The testbench takes only
# TRACK_LINKS.
read -r -a sizes < <(awk '$1 == "FU_VTX_PNR_PARAMS" && ($2 == "?=" || $2 == ":=") && NF % 2 == 0 {
  for (i = 3; i < NF; i += 2) printf "%s=%s ", $i, $(i + 1) }' syn/orfs/vtx_config.mk)
[ ${#sizes[@]} -gt 0 ] || fail "FU_VTX_PNR_PARAMS not found or not in pairs in syn/orfs/vtx_config.mk"
declare -A size
for name in TRACK_LINKS LINK_TRACKS OUTPUT_LINKS; do
  gate_header_value "FU_VTX_$name" rtl/include/fu_vtx_defaults.vh
  [ "$value" -gt 0 ] || fail "default of $name in rtl/include/fu_vtx_defaults.vh is not a count"
  size[$name]=$value
done
for item in "${sizes[@]}"; do
  [[ "$item" =~ ^TRACK_LINKS=[1-9][0-9]*$ ]] ||
    fail "FU_VTX_PNR_PARAMS item $item is not TRACK_LINKS with a count, the only size the testbench takes"
  size[${item%%=*}]=${item#*=}
done
# The CONFIG_ID field positions come from the datasheet's register table,
# not from the RTL's register map, so that a wrong position in the RTL shows
config_id=$((size[TRACK_LINKS] | size[LINK_TRACKS] << 8 | size[OUTPUT_LINKS] << 16))
control_outputs=$((2 * size[OUTPUT_LINKS] + 3))
gate_header_value VTX_APB_ADDRESS_WIDTH rtl/include/fu_vtx_csr_map.vh
gate_ports fu_vtx_top "$netlist" "track_tvalid=${size[TRACK_LINKS]}" "vertex_tvalid=${size[OUTPUT_LINKS]}" \
  "apb_paddr=$value"

rm -rf "$work"
mkdir -p "$work"
echo "$block gate: netlist $netlist, ${sizes[*]}"

gate_cell_check

# -----------------------------------------------------------------------------
# Top-level test in Verilator
# -----------------------------------------------------------------------------
# The netlist's fu_vtx_top has no parameters, so the testbench's overrides of
# its sizes are dropped (PINNOTFOUND). The testbench is built at the same
# TRACK_LINKS, writes its sizes to the log, and the model checks the netlist
# at those sizes. The bound checkers and the SVA forms of the proofs name RTL
# modules and are left out.
arguments=(--binary --timing -Wno-fatal -Wno-PINNOTFOUND -j 2 --timescale 1ns/10ps
  --x-assign unique --x-initial unique +define+FU_VTX_TB_TRACK_LINKS="${size[TRACK_LINKS]}"
  -Irtl/include -Idv/vtx/tb "${verilator_cell_models[@]}" "$netlist" "${macro_models[@]}"
  dv/vtx/tb/fu_vtx_tb_if.sv dv/vtx/tb/fu_vtx_tb_pkg.sv dv/vtx/tb/fu_vtx_tb_logger.sv dv/vtx/tb/fu_vtx_tb.sv
  --top-module fu_vtx_tb --Mdir "$work/verilator" -o Vfu_vtx_tb_gate)
verilator "${arguments[@]}" >"$work/verilator.log" 2>&1 ||
  fail "Verilator build failed, see $work/verilator.log"

folder=$work/$test_name
mkdir -p "$folder"
python3 dv/vtx/gen_vtx_cases.py --track-links "${size[TRACK_LINKS]}" "$test_name" "$folder/scenario.txt" \
  >"$folder/generate.out" 2>&1
status=$?
[ $status -ne 3 ] || fail "$test_name does not apply at TRACK_LINKS ${size[TRACK_LINKS]}, see $folder/generate.out"
[ $status -eq 0 ] || fail "scenario generation, see $folder/generate.out"
gate_expectations "$folder/scenario.txt"
"$work/verilator/Vfu_vtx_tb_gate" +scenario="$folder/scenario.txt" +log="$folder/sim.log" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" >"$folder/sim.out" 2>&1 ||
  fail "$test_name simulation failed, see $folder/sim.out"
gate_model_check dv/vtx/model/fu_vtx_check.py "$folder/sim.log" "$folder/check.out"

# -----------------------------------------------------------------------------
# Reset from X in Icarus
# -----------------------------------------------------------------------------
iverilog -o "$work/reset.vvp" -s fu_vtx_gate_reset_tb -Irtl/include \
  -P fu_vtx_gate_reset_tb.TRACK_LINKS="${size[TRACK_LINKS]}" \
  -P fu_vtx_gate_reset_tb.OUTPUT_LINKS="${size[OUTPUT_LINKS]}" dv/gate/fu_vtx_gate_reset_tb.v \
  dv/gate/fu_gate_reset_host.v "${cell_models[@]}" "$netlist" "${macro_models[@]}" >"$work/iverilog.log" 2>&1 ||
  fail "Icarus build failed, see $work/iverilog.log"
gate_reset_checks "$work/reset.vvp" "$control_outputs" +config_id="$(printf '%08x' "$config_id")"
echo "$block gate: PASS"
