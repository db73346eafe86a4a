#!/usr/bin/env bash
# =============================================================================
# run_pnr.sh
# Place and route with routing, DRC and two-corner timing checks
# =============================================================================
#
# Usage: syn/orfs/run_pnr.sh [--check | --synth] [work folder]
# --check reads the reports of a finished run without running the flow.
# --synth runs the flow's synthesis alone and reports its cell count.
# FU_PNR_UNIT=<unit> lays out that unit alone instead of the reduced fu_top.
# FU_PNR_CONFIG names another configuration, such as syn/orfs/vtx_config.mk.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
check_only=0
synth_only=0
case "${1:-}" in
  --check)
    check_only=1
    shift
    ;;
  --synth)
    synth_only=1
    shift
    ;;
esac
work=${1:-$root/build/pnr}
mkdir -p "$work"
work=$(cd "$work" && pwd)

fail() {
  echo "run_pnr: $*" >&2
  exit 1
}

[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] ||
  fail "OpenROAD-flow-scripts not found, FLOW_HOME is '${FLOW_HOME:-}'"
config=$root/${FU_PNR_CONFIG:-syn/orfs/config.mk}
[ -f "$config" ] || fail "layout configuration $config not found"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work")

# -----------------------------------------------------------------------------
# Flow
# -----------------------------------------------------------------------------
if [ $synth_only -eq 1 ]; then
  "${flow[@]}" synth || fail "flow synthesis failed, see $work/logs"
elif [ $check_only -eq 0 ]; then
  "${flow[@]}" finish || fail "flow failed, see $work/logs"
fi

folder() {
  "${flow[@]}" --no-print-directory "print-$1" | sed -n "s|^$1: ||p"
}
results=$(folder RESULTS_DIR)
reports=$(folder REPORTS_DIR)
logs=$(folder LOG_DIR)
# Cells of the flow's synthesis, macros excluded, from the top's statistics
synth_report=$reports/synth_stat.txt
[ -f "$synth_report" ] || fail "missing report $synth_report"
read -r synth_cells synth_macros synth_flops < <(awk '
  $3 == "cells" && NF == 3 && cells == "" { cells = $1; next }
  cells != "" && NF == 3 && $3 ~ /^fake(ram|regfile)/ { macros += $1; next }
  cells != "" && NF == 3 && $3 ~ /^DFF/ { flops += $1; next }
  END { if (cells != "") printf "%d %d %d\n", cells - macros, macros, flops }' "$synth_report")
[ -n "${synth_cells:-}" ] || fail "no cell count in $synth_report"
synth_line=$(printf '%-28s %d, of which %d flip-flops, and %d macros' "synthesized cells" \
  "$synth_cells" "$synth_flops" "$synth_macros")
if [ $synth_only -eq 1 ]; then
  echo "$synth_line" | tee "$reports/synth_summary.txt"
  exit 0
fi

[ -f "$results/6_final.odb" ] || fail "no final layout in $results"

"${flow[@]}" --no-print-directory run RUN_SCRIPT="$root/syn/orfs/corner_timing.tcl" \
  RUN_LOG_NAME_STEM=7_corner_timing >/dev/null || fail "corner timing failed, see $logs/7_corner_timing.log"

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
drc_report=$reports/5_route_drc.rpt
route_log=$logs/5_2_route.log
corner_report=$reports/7_corner_timing.rpt
finish_report=$reports/6_finish.rpt
for file in "$drc_report" "$route_log" "$corner_report" "$finish_report"; do
  [ -f "$file" ] || fail "missing report $file"
done


drc_count=$(grep -c '^violation type:' "$drc_report" || true)
logged_drc=$(sed -n 's/.*Number of violations = \([0-9]*\)\.*$/\1/p' "$route_log" | tail -n 1)
[ -n "$logged_drc" ] || fail "no violation count in $route_log"
[ "$drc_count" -eq "$logged_drc" ] ||
  fail "$drc_report lists $drc_count violations, $route_log counts $logged_drc"

flow_setup_ws=$(awk '$1 == "worst" && $2 == "slack" && $3 == "max" { print $4 }' "$finish_report")
[ -n "$flow_setup_ws" ] || fail "no worst setup slack in $finish_report"

# Every line of the corner report is read, and one it does not know fails.
# A block top must time reset paths to its ports. A unit laid out alone takes
# rst_n as a port, and some units have no cleared flop that drives an output.
block_top=1
[ -z "${FU_PNR_UNIT:-}" ] || block_top=0
summary=$(awk -v drc="$drc_count" -v flow_ws="$flow_setup_ws" -v corners="WC BC" -v block_top="$block_top" '
  function number(text) {
    if (text !~ /^-?[0-9]+(\.[0-9]+)?$/) { bad = bad " unparsed number " text; return 0 }
    return text + 0
  }
  function port_line(label, slack, reset_paths, reset_slack) {
    if (reset_paths == 0) printf "%-28s WNS %.2f ps, no reset path\n", label, slack
    else printf "%-28s WNS %.2f ps, reset paths %d, WNS %.2f ps\n", label, slack, reset_paths, reset_slack
  }
  $1 == "parasitics" && NF == 2 { parasitics = $2; next }
  $1 == "signal_nets" && NF == 2 { nets = number($2); next }
  $1 == "routed" && NF == 2 { routed = $2; next }
  $1 == "corner" && NF == 10 && $3 == "setup_ws" && $5 == "setup_tns" && $7 == "hold_ws" && $9 == "hold_tns" {
    seen[$2] = 1
    setup[$2] = number($4); setup_tns[$2] = number($6)
    hold[$2] = number($8); hold_tns[$2] = number($10)
    next
  }
  $1 == "arcs" && NF == 3 && $2 == "recovery_removal" { recovery = $3; next }
  $1 == "ports" && NF == 14 && $3 == "setup_ws" && $5 == "reset_setup_paths" && $7 == "reset_setup_ws" &&
    $9 == "hold_ws" && $11 == "reset_hold_paths" && $13 == "reset_hold_ws" {
    port_seen[$2] = 1
    port_setup[$2] = $4; reset_setup_paths[$2] = number($6); reset_setup[$2] = $8
    port_hold[$2] = $10; reset_hold_paths[$2] = number($12); reset_hold[$2] = $14
    next
  }
  $1 == "end" && NF == 1 { ended = 1; next }
  { bad = bad " unparsed line \"" $0 "\"" }
  END {
    if (!ended) bad = bad " report has no end line"
    if (parasitics == "") bad = bad " no parasitics line"
    if (routed == "") bad = bad " no routed line"
    if (recovery != "1") bad = bad " recovery and removal checks are not on"
    result = "PASS"
    printf "%-28s %s\n", "parasitics", parasitics
    printf "%-28s %d %s\n", "signal nets", nets, (routed == "1" ? "all routed" : "NOT all routed")
    if (routed != "1") result = "FAIL"
    printf "%-28s %d\n", "router DRC violations", drc
    if (drc != 0) result = "FAIL"
    printf "%-28s %s\n", "recovery and removal", (recovery == "1" ? "checked" : "NOT checked")
    count = split(corners, names, " ")
    worst = ""
    for (i = 1; i <= count; i++) {
      c = names[i]
      if (!(c in seen)) { bad = bad " no figures for corner " c; continue }
      printf "%-28s WNS %.2f ps, TNS %.2f ps\n", "setup " c, setup[c], setup_tns[c]
      printf "%-28s WNS %.2f ps, TNS %.2f ps\n", "hold " c, hold[c], hold_tns[c]
      if (setup[c] < 0 || hold[c] < 0) result = "FAIL"
      if (worst == "" || setup[c] < worst) worst = setup[c]
    }
    # Output ports with clear and preset arcs, and the reset paths among them
    for (i = 1; i <= count; i++) {
      c = names[i]
      if (!(c in port_seen)) { bad = bad " no output port figures for corner " c; continue }
      if (block_top && (reset_setup_paths[c] == 0 || reset_hold_paths[c] == 0))
        bad = bad " no reset paths to output ports at " c
      slack[1] = number(port_setup[c]); slack[3] = number(port_hold[c])
      slack[2] = (reset_setup_paths[c] == 0 ? 0 : number(reset_setup[c]))
      slack[4] = (reset_hold_paths[c] == 0 ? 0 : number(reset_hold[c]))
      port_line("output ports setup " c, slack[1], reset_setup_paths[c], slack[2])
      port_line("output ports hold " c, slack[3], reset_hold_paths[c], slack[4])
      for (k = 1; k <= 4; k++) if (slack[k] < 0) result = "FAIL"
    }
    # The flow reports the worst setup slack over all corners.
    if (worst != "" && (worst - number(flow_ws) > 0.5 || number(flow_ws) - worst > 0.5))
      bad = bad " corner setup slack " worst " differs from the flow report " flow_ws
    if (bad != "") { print "error:" bad; result = "FAIL" }
    print "pnr: " result
  }' "$corner_report")

summary=$(printf '%s\n%s' "$synth_line" "$summary")
echo "$summary" | tee "$reports/pnr_summary.txt"
[ "$(echo "$summary" | tail -n 1)" = "pnr: PASS" ]
