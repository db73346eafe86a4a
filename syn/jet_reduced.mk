# =============================================================================
# jet_reduced.mk
# Parameters of the reduced jet engine build
# =============================================================================
# The layout flow and the reduced-size suite read this line, as name and value
# pairs of fu_jet_top parameters.
FU_JET_REDUCED_PARAMS := REGIONS 6 KEPT 4
