// =============================================================================
// fu_csr_mode_fields.v
// Packs one mode's registers into its configuration fields
// =============================================================================
module fu_csr_mode_fields (
    input  wire [ 31:0] link_cut,
    input  wire [ 31:0] track_select,
    input  wire [ 31:0] resolution,
    input  wire [ 31:0] eta_band,
    input  wire [ 31:0] z0_cut_low,
    input  wire [ 31:0] z0_cut_high,
    input  wire [ 31:0] puppi_cone,
    input  wire [ 31:0] logistic_index,
    input  wire [ 31:0] weighted_pt_min,
    output wire [157:0] mode_config
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  assign mode_config[CFG_CLUSTER_CUT+:CUT_WIDTH]               = link_cut[13:0];
  assign mode_config[CFG_MUON_CUT+:CUT_WIDTH]                  = link_cut[29:16];
  assign mode_config[CFG_QUALITY_MIN+:QUALITY_WIDTH]           = track_select[3:0];
  assign mode_config[CFG_VERTEX_SELECT]                        = track_select[8];
  assign mode_config[CFG_RESOLUTION_HAD+:RESOLUTION_WIDTH]     = resolution[15:0];
  assign mode_config[CFG_RESOLUTION_EM+:RESOLUTION_WIDTH]      = resolution[31:16];
  assign mode_config[CFG_ETA_EDGE0+:COORD_WIDTH]               = eta_band[9:0];
  assign mode_config[CFG_ETA_EDGE1+:COORD_WIDTH]               = eta_band[25:16];
  assign mode_config[CFG_Z0_CUT0+:Z0_WIDTH]                    = z0_cut_low[9:0];
  assign mode_config[CFG_Z0_CUT1+:Z0_WIDTH]                    = z0_cut_low[25:16];
  assign mode_config[CFG_Z0_CUT2+:Z0_WIDTH]                    = z0_cut_high[9:0];
  assign mode_config[CFG_CONE+:CUT_WIDTH]                      = puppi_cone[13:0];
  assign mode_config[CFG_LOGISTIC_BASE+:LOGISTIC_BASE_WIDTH]   = logistic_index[10:0];
  assign mode_config[CFG_LOGISTIC_SHIFT+:LOGISTIC_SHIFT_WIDTH] = logistic_index[17:16];
  assign mode_config[CFG_WEIGHTED_PT_MIN+:PT_WIDTH]            = weighted_pt_min[15:0];

  wire unused_bits = &{
    1'b0,
    link_cut[31:30],
    link_cut[15:14],
    track_select[31:9],
    track_select[7:4],
    eta_band[31:26],
    eta_band[15:10],
    z0_cut_low[31:26],
    z0_cut_low[15:10],
    z0_cut_high[31:10],
    puppi_cone[31:14],
    logistic_index[31:18],
    logistic_index[15:11],
    weighted_pt_min[31:16]
  };

endmodule
