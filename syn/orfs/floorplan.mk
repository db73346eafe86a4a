# =============================================================================
# floorplan.mk
# Macro channels and core size of the unit-by-unit layouts
# =============================================================================
# The register files carry all their pins on one long edge, about 200 of them
# in 34 um, so the macro placer keeps 20 um between macros side by side and a
# neighbour's halo never closes the channel that those pins and their tie
# cells need. Rows reach to 2 um from a macro, which is the footprint that the
# RAM wrappers' macro selection counts. The core is sized for the wide halos of
# a unit that holds mostly macros, such as fu_csr.
export MACRO_PLACE_HALO     = 10 2
export MACRO_ROWS_HALO_X    = 2
export MACRO_ROWS_HALO_Y    = 2
export CORE_UTILIZATION     = 25
export PLACE_DENSITY        = 0.60
