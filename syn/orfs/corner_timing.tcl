# =============================================================================
# corner_timing.tcl
# Routing state and per-corner slack of the final layout
# =============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Parasitics as the final report of the flow takes them
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics spef
} else {
  estimate_parasitics -global_routing
  set parasitics global_route
}

set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] == "SIGNAL"} {
    incr signal_nets
  }
}

set report [open $::env(REPORTS_DIR)/7_corner_timing.rpt w]
puts $report "parasitics $parasitics"
puts $report "signal_nets $signal_nets"
puts $report "routed [design_is_routed]"
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f" $corner \
    [sta::worst_slack -scene $corner -max] [sta::total_negative_slack -scene $corner -max] \
    [sta::worst_slack -scene $corner -min] [sta::total_negative_slack -scene $corner -min]]
}
puts $report "end"
close $report
