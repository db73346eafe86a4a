// =============================================================================
// fu_defaults.vh
// Default object counts for the full-size build
// =============================================================================
`ifndef FU_DEFAULTS_VH
`define FU_DEFAULTS_VH

`define FU_TRACKS      30
`define FU_HADRONIC    20
`define FU_EM          15
`define FU_MUONS       4
`define FU_PAIR_UNITS  16
`define FU_LINK_LANES  20
`define FU_CANDIDATES  32

`endif
