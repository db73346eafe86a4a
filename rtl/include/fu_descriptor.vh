// =============================================================================
// fu_descriptor.vh
// Event descriptor layout
// =============================================================================
localparam DESC_ID_LSB            = 0;
localparam DESC_MODE_LSB          = 16;
localparam DESC_BANK_BIT          = 18;
localparam DESC_SLOT4_LSB         = 19;
localparam DESC_SLOT3_LSB         = 21;
localparam DESC_VERTEX0_Z_LSB     = 23;
localparam DESC_VERTEX0_VALID_BIT = 33;
localparam DESC_VERTEX1_Z_LSB     = 34;
localparam DESC_VERTEX1_VALID_BIT = 44;
localparam DESC_TRACK_COUNT_LSB   = 45;
localparam DESC_HADRONIC_COUNT_LSB = 50;
localparam DESC_EM_COUNT_LSB      = 55;
localparam DESC_MUON_COUNT_LSB    = 59;
localparam DESC_FLAGS_LSB         = 62;
localparam DESC_WIDTH             = 71;

localparam SLOT_WIDTH             = 2;
localparam TRACK_COUNT_WIDTH      = 5;
localparam HADRONIC_COUNT_WIDTH   = 5;
localparam EM_COUNT_WIDTH         = 4;
localparam MUON_COUNT_WIDTH       = 3;
