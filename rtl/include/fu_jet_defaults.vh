// =============================================================================
// fu_jet_defaults.vh
// Default sizes of the jet and missing-energy engine
// =============================================================================
`ifndef FU_JET_DEFAULTS_VH
`define FU_JET_DEFAULTS_VH

`define FU_JET_REGIONS  18
`define FU_JET_KEPT     8

`endif
