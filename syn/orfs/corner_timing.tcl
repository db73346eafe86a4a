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

# -----------------------------------------------------------------------------
# Reset paths to output ports
# -----------------------------------------------------------------------------
# The synchronized reset reaches an output port through a flop's clear or
# preset arc, which OpenSTA leaves out unless told. The corner lines above are
# taken first, with the arcs off as in the flow's report they are compared with.
puts $report "arcs recovery_removal $sta_recovery_removal_checks_enabled"
set sta_preset_clear_arcs_enabled 1
set outputs     [all_outputs]
set async_pins  [all_registers -async_pins]
set path_limit  [expr {[llength $outputs] + 1}]

proc worst_path {ends} {
  set worst ""
  foreach path_end $ends {
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$worst == "" || $slack < $worst} {
      set worst $slack
    }
  }
  return [expr {$worst == "" ? "none" : [format %.2f $worst]}]
}

# Path ends last only until the next search, so each is read at once.
foreach corner $::env(CORNERS) {
  set figures [list]
  foreach delay {max min} {
    set ends [find_timing_paths -to $outputs -path_delay $delay -scenes $corner \
      -group_path_count $path_limit -endpoint_path_count 1]
    lappend figures [worst_path $ends]
    set ends [list]
    if {[llength $async_pins] > 0} {
      set ends [find_timing_paths -through $async_pins -to $outputs -path_delay $delay \
        -scenes $corner -group_path_count $path_limit -endpoint_path_count 1]
    }
    lappend figures [llength $ends] [worst_path $ends]
  }
  puts $report [format "ports %s setup_ws %s reset_setup_paths %d reset_setup_ws %s\
    hold_ws %s reset_hold_paths %d reset_hold_ws %s" $corner {*}$figures]
}
puts $report "end"
close $report
