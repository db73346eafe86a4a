// =============================================================================
// fu_csr_map.vh
// Register addresses and configuration vector layout
// =============================================================================

// -----------------------------------------------------------------------------
// Control and status registers
// -----------------------------------------------------------------------------
localparam APB_ADDRESS_WIDTH    = 16;
localparam ADDR_CONTROL         = 16'h0000;
localparam ADDR_STATUS          = 16'h0004;
localparam ADDR_STICKY          = 16'h0008;
localparam ADDR_IRQ_ENABLE      = 16'h000C;
localparam ADDR_EVENT_COUNT     = 16'h0010;
localparam ADDR_DROP_COUNT      = 16'h0014;
localparam ADDR_DISCARD_COUNT   = 16'h0018;
localparam ADDR_CONFIG_ID       = 16'h001C;

localparam CONTROL_ENABLE_BIT   = 0;
localparam CONTROL_SWAP_BIT     = 1;

localparam STATUS_ACTIVE_BANK_BIT  = 0;
localparam STATUS_SWAP_PENDING_BIT = 1;
localparam STATUS_BANK0_BUSY_BIT   = 2;
localparam STATUS_BANK1_BUSY_BIT   = 3;
localparam STATUS_EMPTY_BIT        = 4;

// -----------------------------------------------------------------------------
// Configuration bank windows
// -----------------------------------------------------------------------------
localparam BANK0_BASE           = 16'h4000;
localparam BANK1_BASE           = 16'h8000;
localparam BANK_SPAN            = 16'h2000;

localparam BANK_LINK_OFFSET     = 13'h000;
localparam BANK_ETA_GEOMETRY    = 13'h010;
localparam BANK_PHI_GEOMETRY    = 13'h014;
localparam BANK_SLACK           = 13'h018;
localparam BANK_MODE_BASE       = 13'h100;
localparam BANK_MODE_STRIDE     = 13'h040;
localparam BANK_GAIN_TABLE      = 13'h0400;
localparam BANK_LOGISTIC_TABLE  = 13'h1000;

localparam MODE_LINK_CUT        = 6'h00;
localparam MODE_TRACK_SELECT    = 6'h04;
localparam MODE_RESOLUTION      = 6'h08;
localparam MODE_ETA_BAND        = 6'h0C;
localparam MODE_Z0_CUT_LOW      = 6'h10;
localparam MODE_Z0_CUT_HIGH     = 6'h14;
localparam MODE_PUPPI_CONE      = 6'h18;
localparam MODE_LOGISTIC_INDEX  = 6'h1C;
localparam MODE_WEIGHTED_PT_MIN = 6'h20;

localparam GAIN_TABLE_DEPTH         = 64;
localparam GAIN_ADDRESS_WIDTH       = 6;
localparam LOGISTIC_TABLE_DEPTH     = 1024;
localparam LOGISTIC_ADDRESS_WIDTH   = 10;

// -----------------------------------------------------------------------------
// Configuration vector, one per bank
// -----------------------------------------------------------------------------
localparam LINK_TRACK           = 0;
localparam LINK_HADRONIC        = 1;
localparam LINK_EM              = 2;
localparam LINK_MUON            = 3;

localparam GEOMETRY_WIDTH       = 9;
localparam SLACK_WIDTH          = 6;
localparam LOGISTIC_BASE_WIDTH  = 11;
localparam LOGISTIC_SHIFT_WIDTH = 2;
localparam RESOLUTION_WIDTH     = 16;

localparam CFG_OFFSET_LSB       = 0;
localparam CFG_OFFSET_STRIDE    = 22;
localparam CFG_OFFSET_ETA       = 0;
localparam CFG_OFFSET_PHI       = 11;
localparam CFG_ETA_CORE_LSB     = 88;
localparam CFG_ETA_MARGIN_LSB   = 97;
localparam CFG_PHI_CORE_LSB     = 106;
localparam CFG_PHI_MARGIN_LSB   = 115;
localparam CFG_SLACK_LSB        = 124;
localparam CFG_MODE_LSB         = 130;
localparam CFG_MODE_WIDTH       = 158;
localparam CFG_WIDTH            = 604;

localparam CFG_CLUSTER_CUT      = 0;
localparam CFG_MUON_CUT         = 14;
localparam CFG_QUALITY_MIN      = 28;
localparam CFG_VERTEX_SELECT    = 32;
localparam CFG_RESOLUTION_HAD   = 33;
localparam CFG_RESOLUTION_EM    = 49;
localparam CFG_ETA_EDGE0        = 65;
localparam CFG_ETA_EDGE1        = 75;
localparam CFG_Z0_CUT0          = 85;
localparam CFG_Z0_CUT1          = 95;
localparam CFG_Z0_CUT2          = 105;
localparam CFG_CONE             = 115;
localparam CFG_LOGISTIC_BASE    = 129;
localparam CFG_LOGISTIC_SHIFT   = 140;
localparam CFG_WEIGHTED_PT_MIN  = 142;
