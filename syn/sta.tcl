# =============================================================================
# sta.tcl
# Slow-corner timing of the synthesized netlist
# =============================================================================
set top     $::env(FU_SYNTH_TOP)
set out     $::env(FU_SYNTH_OUT)
set sdc     $::env(FU_SYNTH_SDC)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set report  $out/timing.txt
set target  [expr {[info exists ::env(FU_SYNTH_TARGET)] ? $::env(FU_SYNTH_TARGET) : "synth"}]

# Standard cells first, so the SDC takes their picosecond unit
foreach lib [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] {
  read_liberty $lib
}
foreach lib [lsort [glob $lib_dir/fakeregfile*.lib]] {
  read_liberty $lib
}

read_verilog $out/$top.v
link_design $top
read_sdc $sdc

# The synchronized reset is one unbuffered net before placement, so its paths
# are left to the layout sign-off. These are recovery and removal at the reset
# pins, clear and preset arcs to the outputs, and the jet engine's
# region_tready, which the synchronizer drives directly.
set sta_recovery_removal_checks_enabled 0
set sta_preset_clear_arcs_enabled       0
set reset_pins [list]
foreach instance [get_cells -hierarchical -filter "ref_name =~ fu_reset_sync*"] {
  lappend reset_pins [get_pins [get_full_name $instance]/rst_n_sync]
}
if {[llength $reset_pins] > 0} {
  set_false_path -through $reset_pins
}

set handle [open $report w]
puts $handle "# Timing of $top at the ASAP7 RVT slow corner (make $target)"
puts $handle "# Synthesized netlist, ideal clock, no wire load"
puts $handle "# Timed: setup and hold of data paths between ports, flops and macros"
puts $handle "# Not timed: rst_n, a false path into the reset synchronizer's first flop"
puts $handle "# Not timed: paths through the reset synchronizer output ([llength $reset_pins] found),"
puts $handle "# recovery and removal, clear and preset arcs, left to the layout sign-off"
puts $handle [format "worst_setup_slack_ps %.1f" [worst_slack -max]]
puts $handle [format "total_negative_setup_slack_ps %.1f" [total_negative_slack -max]]
puts $handle [format "worst_hold_slack_ps %.1f" [worst_slack -min]]
puts $handle ""
close $handle

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $report
report_checks -path_delay min -group_path_count 3 -digits 1 >> $report
