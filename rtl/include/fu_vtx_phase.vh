// =============================================================================
// fu_vtx_phase.vh
// Schedule phase constants of the back-end units
// =============================================================================
// Included in a module body after its PHASE_WIDTH.

// Sizes a schedule count, which always fits the phase range
function [PHASE_WIDTH-1:0] phase_value;
  /* verilator lint_off UNUSEDSIGNAL */
  input integer value;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    phase_value = value[PHASE_WIDTH-1:0];
  end
endfunction
