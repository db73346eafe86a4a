// =============================================================================
// fu_fields.vh
// Link, record and output word fields
// =============================================================================

// -----------------------------------------------------------------------------
// Common widths
// -----------------------------------------------------------------------------
localparam WORD_WIDTH          = 64;
localparam PT_WIDTH            = 16;
localparam COORD_WIDTH         = 10;
localparam OFFSET_WIDTH        = 11;
localparam Z0_WIDTH            = 10;
localparam QUALITY_WIDTH       = 4;
localparam EVENT_ID_WIDTH      = 16;
localparam MODE_WIDTH          = 2;
localparam WEIGHT_WIDTH        = 8;
localparam TYPE_WIDTH          = 3;
localparam INDEX_WIDTH         = 6;
localparam CLUSTER_INDEX_WIDTH = 6;
localparam TRACK_INDEX_WIDTH   = 5;
localparam DR2_WIDTH           = 15;
localparam DELTA_LIMIT         = 127;
localparam CUT_WIDTH           = 14;
localparam CALIBRATED_WIDTH    = 18;
localparam GAIN_WIDTH          = 10;
localparam GAIN_FRACTION       = 8;
localparam GAIN_BIN_WIDTH      = 3;
localparam PT2_WIDTH           = 16;
localparam PT2_CLIP            = 255;
localparam RECIPROCAL_WIDTH    = 16;
localparam RECIPROCAL_SHIFT    = 11;
localparam DR2_MINIMUM         = 32;
localparam PUPPI_SUM_WIDTH     = 24;
localparam LOG2_WIDTH          = 11;
localparam LOG2_FRACTION       = 6;
localparam LOGISTIC_INDEX_WIDTH = 8;
localparam WEIGHT_ONE          = 255;

// -----------------------------------------------------------------------------
// Modes
// -----------------------------------------------------------------------------
localparam [MODE_WIDTH-1:0] MODE_BARREL   = 2'd0;
localparam [MODE_WIDTH-1:0] MODE_ENDCAP   = 2'd1;
localparam [MODE_WIDTH-1:0] MODE_FORWARD  = 2'd2;
localparam [MODE_WIDTH-1:0] MODE_RESERVED = 2'd3;

// -----------------------------------------------------------------------------
// Link words
// -----------------------------------------------------------------------------
localparam HEADER_BIT         = 63;
localparam HEADER_ID_LSB      = 0;
localparam HEADER_MODE_LSB    = 16;

localparam OBJECT_PT_LSB      = 0;
localparam OBJECT_ETA_LSB     = 16;
localparam OBJECT_PHI_LSB     = 26;
localparam COORD_RESERVED     = 10'h200;

localparam TRACK_Z0_LSB       = 36;
localparam TRACK_QUALITY_LSB  = 46;
localparam TRACK_RESERVED_LSB = 50;

localparam CLUSTER_EM_BIT       = 36;
localparam CLUSTER_RESERVED_LSB = 37;

localparam MUON_CHARGE_BIT      = 36;
localparam MUON_RESERVED_LSB    = 37;

localparam VERTEX_Z0_LSB        = 0;
localparam VERTEX_VALID0_BIT    = 10;
localparam VERTEX_Z1_LSB        = 16;
localparam VERTEX_VALID1_BIT    = 26;
localparam VERTEX_RESERVED_LSB  = 27;

// -----------------------------------------------------------------------------
// Stored records
// -----------------------------------------------------------------------------
localparam TRACK_RECORD_PT_LSB      = 0;
localparam TRACK_RECORD_ETA_LSB     = 16;
localparam TRACK_RECORD_PHI_LSB     = 26;
localparam TRACK_RECORD_Z0_LSB      = 36;
localparam TRACK_RECORD_QUALITY_LSB = 46;
localparam TRACK_RECORD_OVERLAP_BIT = 50;
localparam TRACK_RECORD_WIDTH       = 51;

localparam CLUSTER_RECORD_PT_LSB      = 0;
localparam CLUSTER_RECORD_ETA_LSB     = 16;
localparam CLUSTER_RECORD_PHI_LSB     = 26;
localparam CLUSTER_RECORD_EM_BIT      = 36;
localparam CLUSTER_RECORD_OVERLAP_BIT = 37;
localparam CLUSTER_RECORD_WIDTH       = 38;

localparam LANE_RECORD_ETA_LSB = 0;
localparam LANE_RECORD_PHI_LSB = 10;
localparam LANE_RECORD_EM_BIT  = 20;
localparam LANE_RECORD_WIDTH   = 21;

// -----------------------------------------------------------------------------
// Candidate payload, shared by the charged and neutral stores
// -----------------------------------------------------------------------------
localparam PAYLOAD_PT_LSB     = 0;
localparam PAYLOAD_ETA_LSB    = 16;
localparam PAYLOAD_PHI_LSB    = 26;
localparam PAYLOAD_WEIGHT_LSB = 36;
localparam PAYLOAD_TYPE_LSB   = 44;
localparam PAYLOAD_WIDTH      = 47;

// -----------------------------------------------------------------------------
// Candidate types
// -----------------------------------------------------------------------------
localparam [TYPE_WIDTH-1:0] TYPE_CHARGED_HADRON = 3'd0;
localparam [TYPE_WIDTH-1:0] TYPE_ELECTRON       = 3'd1;
localparam [TYPE_WIDTH-1:0] TYPE_MUON           = 3'd2;
localparam [TYPE_WIDTH-1:0] TYPE_PHOTON         = 3'd3;
localparam [TYPE_WIDTH-1:0] TYPE_NEUTRAL_HADRON = 3'd4;

// -----------------------------------------------------------------------------
// Output words
// -----------------------------------------------------------------------------
localparam OUT_HEADER_ID_LSB    = 0;
localparam OUT_HEADER_MODE_LSB  = 16;
localparam OUT_HEADER_BANK_BIT  = 18;
localparam OUT_HEADER_COUNT_LSB = 19;
localparam OUT_HEADER_COUNT_WIDTH = 6;
localparam OUT_HEADER_FLAGS_LSB = 25;
localparam OUT_HEADER_DROPS_LSB = 34;
localparam OUT_HEADER_DROPS_WIDTH = 8;

localparam OUT_CANDIDATE_PT_LSB     = 0;
localparam OUT_CANDIDATE_ETA_LSB    = 16;
localparam OUT_CANDIDATE_PHI_LSB    = 26;
localparam OUT_CANDIDATE_WEIGHT_LSB = 36;
localparam OUT_CANDIDATE_TYPE_LSB   = 44;
localparam OUT_CANDIDATE_INDEX_LSB  = 47;

// -----------------------------------------------------------------------------
// Event error flags
// -----------------------------------------------------------------------------
localparam FLAG_WIDTH          = 9;
localparam FLAG_CAPACITY       = 0;
localparam FLAG_RANGE          = 1;
localparam FLAG_FRAMING        = 2;
localparam FLAG_MODE           = 3;
localparam FLAG_DISCARD        = 4;
localparam FLAG_NO_VERTEX      = 5;
localparam FLAG_NEUTRAL_TRUNC  = 6;
localparam FLAG_CANDIDATE_TRUNC = 7;
localparam FLAG_PUPPI_SATURATE = 8;

localparam STATUS_WIDTH        = 11;
localparam STATUS_OUTPUT_DROP  = 9;
localparam STATUS_OUTPUT_STALL = 10;

// -----------------------------------------------------------------------------
// Neutral list and reference records
// -----------------------------------------------------------------------------
localparam NEUTRAL_RECORD_PT_LSB      = 0;
localparam NEUTRAL_RECORD_ETA_LSB     = 16;
localparam NEUTRAL_RECORD_PHI_LSB     = 26;
localparam NEUTRAL_RECORD_PHOTON_BIT  = 36;
localparam NEUTRAL_RECORD_OVERLAP_BIT = 37;
localparam NEUTRAL_RECORD_CLUSTER_LSB = 38;
localparam NEUTRAL_RECORD_WIDTH       = 44;

localparam REFERENCE_RECORD_PT_LSB  = 0;
localparam REFERENCE_RECORD_ETA_LSB = 16;
localparam REFERENCE_RECORD_PHI_LSB = 26;
localparam REFERENCE_RECORD_WIDTH   = 36;
