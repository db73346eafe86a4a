// =============================================================================
// fu_vtx_defaults.vh
// Default sizes of the vertex finder
// =============================================================================
`ifndef FU_VTX_DEFAULTS_VH
`define FU_VTX_DEFAULTS_VH

`define FU_VTX_TRACK_LINKS   18
`define FU_VTX_LINK_TRACKS   48
`define FU_VTX_OUTPUT_LINKS  3

`endif
