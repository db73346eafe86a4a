# =============================================================================
# gate_common.sh
# Shared steps of the gate-level runs
# =============================================================================
#
# Sourced by the gate-level run of each block after it sets repository, work
# and block. gate_setup checks the tools and finds the cell and macro models,
# gate_cell_check compares the project's sequential cell models with the
# platform's, and gate_reset_checks runs a built reset bench from X, plain and
# with each control output forced to X. The vertex finder's and the jet
# engine's runs also share the reading of include values, netlist ports,
# scenario expectations and model reports.

fail() {
  echo "$block gate: $*" >&2
  echo "$block gate: FAIL"
  exit 1
}

# -----------------------------------------------------------------------------
# Tools and models
# -----------------------------------------------------------------------------
gate_setup() {
  local tool model cells
  for tool in verilator iverilog vvp python3; do
    command -v "$tool" >/dev/null || fail "$tool not found"
  done
  [ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
  cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
  shopt -s nullglob
  cell_models=("$cells"/asap7sc7p5t_*_RVT_*.v "$cells"/empty.v)
  sequential_models=("$cells"/asap7sc7p5t_SEQ_RVT_*.v)
  shopt -u nullglob
  [ ${#cell_models[@]} -eq 6 ] && [ ${#sequential_models[@]} -eq 1 ] ||
    fail "ASAP7 cell models not found in $cells"
  # Verilator takes the project's sequential models in place of the platform's
  verilator_cell_models=(dv/gate/fu_gate_cells.v)
  for model in "${cell_models[@]}"; do
    [ "$model" = "${sequential_models[0]}" ] || verilator_cell_models+=("$model")
  done
  [ -f dv/models/asap7/models.f ] || fail "dv/models/asap7/models.f not found"
  mapfile -t macro_models < <(grep -v -E '^\s*($|#|//)' dv/models/asap7/models.f)
  [ ${#macro_models[@]} -gt 0 ] || fail "no macro models in dv/models/asap7/models.f"
  for model in "${macro_models[@]}"; do
    [ -f "$model" ] || fail "macro model $model not found"
  done
}

# -----------------------------------------------------------------------------
# Include values and netlist ports
# -----------------------------------------------------------------------------
# gate_header_value <name> <file> sets value to a localparam or define of an
# include file, in decimal
gate_header_value() {
  local text
  text=$(awk -v name="$1" '($1 == "localparam" && $2 == name && $3 == "=") || ($1 == "`define" && $2 == name) {
    text = ($1 == "`define") ? $3 : $4
    sub(/;$/, "", text)
    print text
    exit
  }' "$2")
  if [[ "$text" =~ ^[0-9]+$ ]]; then
    value=$text
  elif [[ "$text" =~ ^[0-9]*\'[hH]([0-9a-fA-F_]+)$ ]]; then
    value=$((16#${BASH_REMATCH[1]//_/}))
  else
    fail "$1 not found or not a number in $2"
  fi
}

# gate_ports <module> <netlist> <port=width...> fails unless the netlist's
# module declares each port with that width. A width that differs at an
# instance is only a warning in Verilator and Icarus.
gate_ports() {
  local module=$1 netlist=$2 ports port
  shift 2
  ports=$(awk -v module="$module" '
    $1 == "module" && ($2 == module || index($2, module "(") == 1) { inside = 1; next }
    inside && $1 == "endmodule" { exit }
    inside && ($1 == "input" || $1 == "output") {
      if ($2 ~ /^\[[0-9]+:0\]$/) {
        width = $2
        gsub(/[\[\]]/, "", width)
        split(width, bounds, ":")
        name = $3
        size = bounds[1] + 1
      } else {
        name = $2
        size = 1
      }
      sub(/;$/, "", name)
      printf "%s=%d ", name, size
    }' "$netlist")
  for port in "$@"; do
    [[ " $ports" == *" $port "* ]] || fail "netlist $module has no port ${port%%=*} of width ${port#*=}"
  done
}

# -----------------------------------------------------------------------------
# Scenario and model check
# -----------------------------------------------------------------------------
# gate_expectations <scenario> sets seed and the model check's expect options
gate_expectations() {
  local emitted discarded
  seed=$(awk '$1 == "SEED" { print $2; exit }' "$1")
  emitted=$(awk '$1 == "EXPECT_EMITTED" { print $2; exit }' "$1")
  discarded=$(awk '$1 == "EXPECT_DISCARDED" { print $2; exit }' "$1")
  [ -n "$seed" ] || fail "no SEED in $1"
  [[ "$emitted" =~ ^[1-9][0-9]*$ ]] || fail "no EXPECT_EMITTED count in $1"
  expect=(--expect-emitted "$emitted")
  [ -n "$discarded" ] && expect+=(--expect-discarded "$discarded")
}

# gate_model_check <checker> <log> <report> compares the log with the model
# and prints the report's summary, which must parse
gate_model_check() {
  local compared passed
  python3 "$1" "$2" "${expect[@]}" --report "$3" >/dev/null 2>&1 ||
    fail "$test_name differs from the model, see $3"
  compared=$(tail -n 2 "$3" | head -n 1 | sed -n 's/^check: \(.* compared\)$/\1/p')
  passed=$(tail -n 1 "$3" | sed -n 's/^check: \([0-9]* passed, 0 failed\)$/\1/p')
  [ -n "$compared" ] && [ -n "$passed" ] || fail "$test_name check report not parsed, see $3"
  echo "$block gate: $test_name $compared, $passed"
}

# -----------------------------------------------------------------------------
# Sequential cell models
# -----------------------------------------------------------------------------
# The platform's table primitive of the asynchronous set and reset flip-flop
# does not simulate right in Verilator when one flip-flop feeds another, so the
# Verilator run takes dv/gate/fu_gate_cells.v. Its trace must match the
# platform's models in Icarus wherever those are known.
gate_cell_check() {
  local result samples compared differ bad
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
  result=$(awk '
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
  read -r samples compared differ bad <<<"$result"
  # Forty-eight outputs each sample, known in the platform model after reset
  [ "${bad:-1}" -eq 0 ] && [ "${samples:-0}" -gt 0 ] && [ "${compared:-0}" -gt $((samples * 47)) ] ||
    fail "cell check traces incomplete or unparsed, see $work/cells_*.out"
  [ "$differ" -eq 0 ] ||
    fail "project cell models differ from the platform's in $differ of $compared values"
  echo "$block gate: cell models match the platform's in $compared values over $samples samples"
}

# -----------------------------------------------------------------------------
# Reset from X
# -----------------------------------------------------------------------------
# gate_reset_checks <vvp file> <control outputs> <vvp arguments...>. The bench
# prints "gate reset: PASS" or "gate reset: FAIL" and takes +force_x=N to force
# its control output N to X, of which each must fail the check.
gate_reset_checks() {
  local bench=$1 outputs=$2 output
  shift 2
  vvp -n "$bench" "$@" >"$work/reset.out" 2>&1
  grep -q '^gate reset: PASS$' "$work/reset.out" || fail "reset check failed, see $work/reset.out"
  echo "$block gate: reset $(grep -m 1 'cycles checked' "$work/reset.out" | sed 's/^gate reset: //')"
  for output in $(seq 1 "$outputs"); do
    vvp -n "$bench" "$@" +force_x="$output" >"$work/reset_x$output.out" 2>&1
    grep -q "^gate reset: forced control output $output to X$" "$work/reset_x$output.out" ||
      fail "reset bench did not force control output $output, see $work/reset_x$output.out"
    grep -q '^gate reset: FAIL$' "$work/reset_x$output.out" ||
      fail "reset check passed with control output $output forced to X, see $work/reset_x$output.out"
    # A forced APB output also spoils the register read, so the run must
    # fail on the unknown output itself
    grep -q '^gate reset: control outputs unknown in [1-9][0-9]* cycles$' "$work/reset_x$output.out" ||
      fail "reset check did not see control output $output unknown, see $work/reset_x$output.out"
  done
  echo "$block gate: reset check fails with each of the $outputs control outputs forced to X"
}
