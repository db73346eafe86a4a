#!/usr/bin/env bash
# =============================================================================
# run_gate.sh
# Gate-level test and reset check of the synthesized netlist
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

fail() {
  echo "gate: $*" >&2
  echo "gate: FAIL"
  exit 1
}

for tool in verilator iverilog vvp python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
shopt -s nullglob
cell_models=("$cells"/asap7sc7p5t_*_RVT_*.v "$cells"/empty.v)
sequential_models=("$cells"/asap7sc7p5t_SEQ_RVT_*.v)
[ ${#cell_models[@]} -eq 6 ] && [ ${#sequential_models[@]} -eq 1 ] ||
  fail "ASAP7 cell models not found in $cells"
# Verilator takes the project's sequential models in place of the platform's
verilator_cell_models=(dv/gate/fu_gate_cells.v)
for model in "${cell_models[@]}"; do
  [ "$model" = "${sequential_models[0]}" ] || verilator_cell_models+=("$model")
done
[ -s "$netlist" ] || fail "netlist $netlist not found, run make pnr-synth first"
mapfile -t macro_models < <(grep -v -E '^\s*($|#|//)' dv/models/asap7/models.f)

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
echo "gate: netlist $netlist, ${sizes[*]}"

# -----------------------------------------------------------------------------
# Sequential cell models
# -----------------------------------------------------------------------------
# The platform's table primitive of the asynchronous set and reset flip-flop
# does not simulate right in Verilator when one flip-flop feeds another, so the
# Verilator run takes dv/gate/fu_gate_cells.v. Its trace must match the
# platform's models in Icarus wherever those are known.
iverilog -g2012 -o "$work/cells.vvp" -s fu_gate_cell_check dv/gate/fu_gate_cell_check.v \
  "${sequential_models[0]}" >"$work/cells_iverilog.log" 2>&1 ||
  fail "Icarus build of the cell check failed, see $work/cells_iverilog.log"
vvp -n "$work/cells.vvp" >"$work/cells_platform.out" 2>&1 ||
  fail "cell check with the platform models failed, see $work/cells_platform.out"
verilator --binary --timing -Wno-fatal --timescale 1ns/10ps dv/gate/fu_gate_cells.v \
  dv/gate/fu_gate_cell_check.v --top-module fu_gate_cell_check --Mdir "$work/cells" \
  -o Vcells >"$work/cells_verilator.log" 2>&1 ||
  fail "Verilator build of the cell check failed, see $work/cells_verilator.log"
"$work/cells/Vcells" >"$work/cells_project.out" 2>&1 ||
  fail "cell check with the project models failed, see $work/cells_project.out"
cell_result=$(awk '
  FNR == NR {
    if ($1 == "trace" && $2 == "end") platform_end = $3
    else if ($1 == "trace" && NF == 3) platform[$2] = $3
    next
  }
  $1 == "trace" && $2 == "end" { project_end = $3; next }
  $1 == "trace" && NF == 3 {
    samples++
    if (!($2 in platform)) { bad++; next }
    width = length($3)
    if (length(platform[$2]) != width) { bad++; next }
    for (i = 1; i <= width; i++) {
      expected = substr(platform[$2], i, 1)
      if (expected != "0" && expected != "1") continue
      compared++
      if (substr($3, i, 1) != expected) differ++
    }
    next
  }
  END {
    if (platform_end == "" || platform_end != project_end || samples != project_end) bad++
    printf "%d %d %d %d\n", samples, compared, differ, bad
  }' "$work/cells_platform.out" "$work/cells_project.out")
read -r cell_samples cell_compared cell_differ cell_bad <<<"$cell_result"
# Forty-eight outputs each sample, known in the platform model after reset
[ "$cell_bad" -eq 0 ] && [ "$cell_samples" -gt 0 ] &&
  [ "$cell_compared" -gt $((cell_samples * 47)) ] ||
  fail "cell check traces incomplete or unparsed, see $work/cells_*.out"
[ "$cell_differ" -eq 0 ] ||
  fail "project cell models differ from the platform's in $cell_differ of $cell_compared values"
echo "gate: cell models match the platform's in $cell_compared values over $cell_samples samples"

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
echo "gate: $test_name $(tail -n 1 "$folder/check.out")"

# -----------------------------------------------------------------------------
# Reset from X in Icarus
# -----------------------------------------------------------------------------
iverilog -o "$work/reset.vvp" -s fu_gate_reset_tb dv/gate/fu_gate_reset_tb.v \
  "${cell_models[@]}" "$netlist" "${macro_models[@]}" >"$work/iverilog.log" 2>&1 ||
  fail "Icarus build failed, see $work/iverilog.log"
vvp -n "$work/reset.vvp" +config_id="$(printf '%08x' "$config_id")" >"$work/reset.out" 2>&1
grep -q '^gate reset: PASS$' "$work/reset.out" || fail "reset check failed, see $work/reset.out"
echo "gate: $(grep -m 1 'cycles checked' "$work/reset.out")"

# Each control output forced to X must fail the check
for output in 1 2 3 4 5; do
  vvp -n "$work/reset.vvp" +config_id="$(printf '%08x' "$config_id")" +force_x=$output \
    >"$work/reset_x$output.out" 2>&1
  grep -q '^gate reset: FAIL$' "$work/reset_x$output.out" ||
    fail "reset check passed with control output $output forced to X, see $work/reset_x$output.out"
done
echo "gate: reset check fails with each of the 5 control outputs forced to X"
echo "gate: PASS"
