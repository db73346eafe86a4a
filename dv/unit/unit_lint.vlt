`verilator_config
// =============================================================================
// unit_lint.vlt
// Lint scope of the unit testbench builds
// =============================================================================
// The RTL and the bound checkers are linted by their own targets. The unit
// builds report only the warnings of the testbenches themselves.
lint_off -file "*rtl/*"
lint_off -rule UNUSEDPARAM -file "*rtl/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/*"
lint_off -rule UNDRIVEN -file "*rtl/*"
lint_off -rule TICKCOUNT -file "*rtl/*"
lint_off -rule WIDTHEXPAND -file "*rtl/*"
lint_off -rule WIDTHTRUNC -file "*rtl/*"
lint_off -rule DECLFILENAME -file "*rtl/*"
lint_off -rule SYNCASYNCNET -file "*rtl/*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/*"
lint_off -rule VARHIDDEN -file "*rtl/*"
lint_off -file "*dv/checkers/*"
lint_off -rule UNUSEDPARAM -file "*dv/checkers/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/*"
lint_off -rule UNDRIVEN -file "*dv/checkers/*"
lint_off -rule TICKCOUNT -file "*dv/checkers/*"
lint_off -rule WIDTHEXPAND -file "*dv/checkers/*"
lint_off -rule WIDTHTRUNC -file "*dv/checkers/*"
lint_off -rule DECLFILENAME -file "*dv/checkers/*"
lint_off -rule SYNCASYNCNET -file "*dv/checkers/*"
lint_off -rule PINCONNECTEMPTY -file "*dv/checkers/*"
lint_off -rule VARHIDDEN -file "*dv/checkers/*"
