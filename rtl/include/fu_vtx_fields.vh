// =============================================================================
// fu_vtx_fields.vh
// Vertex finder word fields, widths and flags
// =============================================================================

// -----------------------------------------------------------------------------
// Link words
// -----------------------------------------------------------------------------
localparam VTX_WORD_WIDTH          = 64;
localparam VTX_PT_WIDTH            = 16;
localparam VTX_COORD_WIDTH         = 10;
localparam VTX_Z0_WIDTH            = 10;
localparam VTX_QUALITY_WIDTH       = 4;
localparam VTX_EVENT_ID_WIDTH      = 16;
localparam VTX_MODE_WIDTH          = 2;
localparam VTX_COUNT_WIDTH         = 6;

localparam VTX_HEADER_BIT          = 63;
localparam VTX_HEADER_ID_LSB       = 0;
localparam VTX_TRACK_PT_LSB        = 0;
localparam VTX_TRACK_ETA_LSB       = 16;
localparam VTX_TRACK_PHI_LSB       = 26;
localparam VTX_TRACK_Z0_LSB        = 36;
localparam VTX_TRACK_QUALITY_LSB   = 46;
localparam VTX_TRACK_RESERVED_LSB  = 50;
localparam VTX_TRACK_RESERVED_MSB  = 62;
localparam VTX_COORD_RESERVED      = 10'h200;

// -----------------------------------------------------------------------------
// Histogram
// -----------------------------------------------------------------------------
localparam VTX_BINS                = 256;
localparam VTX_BIN_WIDTH           = 8;
localparam VTX_BIN_OFFSET          = 512;
localparam VTX_BIN_SHIFT           = 2;
localparam VTX_LANES               = 5;
localparam VTX_LANE_WIDTH          = 3;
localparam VTX_HIST_WORDS          = 52;
localparam VTX_HIST_ADDRESS_WIDTH  = 6;
localparam VTX_PARTIAL_WIDTH       = 12;
localparam VTX_PARTIAL_MAXIMUM     = 4095;
localparam VTX_HIST_WORD_WIDTH     = VTX_LANES * VTX_PARTIAL_WIDTH;
localparam VTX_WEIGHT_WIDTH        = 15;
localparam VTX_BANKS               = 2;

// -----------------------------------------------------------------------------
// Merge, peak and centroid
// -----------------------------------------------------------------------------
localparam VTX_GLOBAL_WIDTH        = 17;
localparam VTX_WINDOW_WIDTH        = 3;
localparam VTX_WINDOW_MAXIMUM      = 4;
localparam VTX_SUM_WIDTH           = 19;
localparam VTX_MOMENT_WIDTH        = 20;
localparam VTX_POSITION_WIDTH      = 8;
localparam VTX_RECIPROCAL_WIDTH    = 15;
localparam VTX_RECIPROCAL_INDEX_WIDTH = 8;
localparam VTX_RECIPROCAL_SHIFT    = 10;
localparam VTX_CENTROID_FRACTION   = 3;
localparam VTX_CENTROID_ORIGIN     = 4084;
localparam VTX_Z0_MAXIMUM          = 511;

// -----------------------------------------------------------------------------
// Output words
// -----------------------------------------------------------------------------
localparam VTX_OUT_HEADER_ID_LSB    = 0;
localparam VTX_OUT_HEADER_MODE_LSB  = 16;
localparam VTX_OUT_HEADER_FLAGS_LSB = 18;
localparam VTX_OUT_HEADER_SUM0_LSB  = 24;
localparam VTX_OUT_HEADER_SUM1_LSB  = 43;

localparam VTX_OUT_Z0_0_LSB         = 0;
localparam VTX_OUT_VALID0_BIT       = 10;
localparam VTX_OUT_Z0_1_LSB         = 16;
localparam VTX_OUT_VALID1_BIT       = 26;
localparam VTX_OUT_VERTEX_WIDTH     = 27;

// -----------------------------------------------------------------------------
// Event error flags
// -----------------------------------------------------------------------------
localparam VTX_FLAG_WIDTH          = 6;
localparam VTX_FRONT_FLAG_WIDTH    = 4;
localparam VTX_FLAG_CAPACITY       = 0;
localparam VTX_FLAG_RANGE          = 1;
localparam VTX_FLAG_FRAMING        = 2;
localparam VTX_FLAG_DISCARD        = 3;
localparam VTX_FLAG_HIST_SATURATE  = 4;
localparam VTX_FLAG_NO_VERTEX      = 5;
