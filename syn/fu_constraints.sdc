# =============================================================================
# fu_constraints.sdc
# Clock and port constraints of every block top
# =============================================================================
# Times are in picoseconds, the unit of the ASAP7 libraries.

set clock_period         2353
set input_delay_maximum  [expr {0.25 * $clock_period}]
set input_delay_minimum  [expr {0.05 * $clock_period}]
set output_delay_maximum [expr {0.25 * $clock_period}]
set output_delay_minimum [expr {0.05 * $clock_period}]

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
create_clock -name clk -period $clock_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# apb_pready, apb_pslverr and apb_prdata leave flops, so no combinational
# path runs from an APB input to an APB output and the two port budgets
# never add up on one APB path.
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_maximum -clock clk $data_inputs
set_input_delay -min $input_delay_minimum -clock clk $data_inputs
set_output_delay -max $output_delay_maximum -clock clk [all_outputs]
set_output_delay -min $output_delay_minimum -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# rst_n of every block top enters only the D input of the reset synchronizer's
# first flop, which may go metastable by design on either edge of rst_n. In a
# unit laid out alone, rst_n is the synchronized reset and is timed like any
# other input.
if {[current_design] in {fu_top fu_vtx_top fu_jet_top}} {
  set_false_path -from [get_ports rst_n]
}
