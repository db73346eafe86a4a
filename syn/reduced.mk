# =============================================================================
# reduced.mk
# Parameters of the reduced correlator build
# =============================================================================
# The layout flow, the reduced-size suite and the gate-level run all read this
# line, as name and value pairs of fu_top parameters.
FU_REDUCED_PARAMS := TRACKS 8 HADRONIC 6 EM 4 MUONS 2 PAIR_UNITS 2 LINK_LANES 3 CANDIDATES 8
