// =============================================================================
// fu_jet_fields.vh
// Jet engine word fields, widths, flags and descriptor
// =============================================================================
// Included inside a module body after its REGIONS and KEPT parameters.

// -----------------------------------------------------------------------------
// Region link words
// -----------------------------------------------------------------------------
localparam JET_WORD_WIDTH            = 64;
localparam JET_PT_WIDTH              = 16;
localparam JET_LOCAL_WIDTH           = 10;
localparam JET_TYPE_WIDTH            = 3;
localparam JET_TYPES                 = 5;
localparam JET_EVENT_ID_WIDTH        = 16;
localparam JET_COUNT_WIDTH           = 6;
localparam JET_REGION_FLAGS_WIDTH    = 9;

localparam JET_HEADER_BIT            = 63;
localparam JET_HEADER_ID_LSB         = 0;
localparam JET_HEADER_COUNT_LSB      = 19;
localparam JET_HEADER_FLAGS_LSB      = 25;
localparam JET_CANDIDATE_PT_LSB      = 0;
localparam JET_CANDIDATE_ETA_LSB     = 16;
localparam JET_CANDIDATE_PHI_LSB     = 26;
localparam JET_CANDIDATE_TYPE_LSB    = 44;
localparam JET_CANDIDATE_RESERVED_LSB = 53;
localparam JET_CANDIDATE_RESERVED_MSB = 62;
localparam JET_LOCAL_RESERVED        = 10'h200;
localparam JET_FRAME_CAPACITY        = 32;

// -----------------------------------------------------------------------------
// Global coordinates and kept candidates
// -----------------------------------------------------------------------------
localparam JET_ETA_WIDTH             = 12;
localparam JET_PHI_WIDTH             = 11;
localparam JET_PHI_STEPS             = 1440;
localparam JET_PHI_HALF_TURN         = 720;
localparam JET_PHI_QUADRANT          = 360;
localparam JET_DELTA_LIMIT           = 128;
localparam JET_CONE_R2_WIDTH         = 14;
localparam JET_CONE_R2_MAXIMUM       = 16129;

localparam JET_BANKS                 = 4;
localparam JET_BANK_WIDTH            = 2;
localparam JET_POSITION_WIDTH        = 3;
localparam JET_KEPT_COUNT_WIDTH      = 4;
localparam JET_STORE_DEPTH           = JET_BANKS * KEPT;
localparam JET_STORE_ADDRESS_WIDTH   = JET_BANK_WIDTH + JET_POSITION_WIDTH;

// Store word
localparam JET_STORE_PT_LSB          = 0;
localparam JET_STORE_ETA_LSB         = JET_STORE_PT_LSB + JET_PT_WIDTH;
localparam JET_STORE_PHI_LSB         = JET_STORE_ETA_LSB + JET_ETA_WIDTH;
localparam JET_STORE_TYPE_LSB        = JET_STORE_PHI_LSB + JET_PHI_WIDTH;
localparam JET_STORE_WIDTH           = JET_STORE_TYPE_LSB + JET_TYPE_WIDTH;

// -----------------------------------------------------------------------------
// Seeds, jets and sums
// -----------------------------------------------------------------------------
localparam JET_SEEDS                 = 10;
localparam JET_SEED_INDEX_WIDTH      = 4;
localparam JET_SEED_EXAMINE          = 48;
localparam JET_CANDIDATES            = REGIONS * KEPT;
localparam JET_KEPT_TOTAL_WIDTH      = 8;
localparam JET_CONSTITUENT_WIDTH     = 8;
localparam JET_CLUSTER_CYCLES_LIMIT  = 48;
localparam JET_CLUSTER_LANES         = (JET_CANDIDATES + JET_CLUSTER_CYCLES_LIMIT - 1)
                                       / JET_CLUSTER_CYCLES_LIMIT;

localparam JET_TRIG_ENTRIES          = 361;
localparam JET_TRIG_INDEX_WIDTH      = 9;
localparam JET_TRIG_WIDTH            = 16;
localparam JET_TRIG_ONE              = 32768;
localparam JET_VECTOR_SHIFT          = 11;
localparam JET_VECTOR_WIDTH          = 22;
localparam JET_CORDIC_ITERATIONS     = 12;
localparam JET_CORDIC_WIDTH          = 24;
localparam JET_CORDIC_ANGLE_WIDTH    = 16;
localparam JET_CORDIC_ANGLE_FRACTION = 6;
localparam JET_CORDIC_GAIN           = 39797;
localparam JET_CORDIC_GAIN_SHIFT     = 20;
localparam JET_SUM_MAXIMUM           = 65535;

// -----------------------------------------------------------------------------
// Result words
// -----------------------------------------------------------------------------
localparam JET_OUT_ID_LSB            = 0;
localparam JET_OUT_JETS_LSB          = 16;
localparam JET_OUT_FLAGS_LSB         = 20;
localparam JET_OUT_KEPT_LSB          = 28;

localparam JET_OUT_MAGNITUDE_LSB     = 0;
localparam JET_OUT_ANGLE_LSB         = 16;
localparam JET_OUT_SCALAR_LSB        = 32;

localparam JET_OUT_PT_LSB            = 0;
localparam JET_OUT_ETA_LSB           = 16;
localparam JET_OUT_PHI_LSB           = 28;
localparam JET_OUT_CONSTITUENTS_LSB  = 39;
localparam JET_OUT_SEED_LSB          = 47;

// -----------------------------------------------------------------------------
// Event error flags
// -----------------------------------------------------------------------------
localparam JET_FLAG_WIDTH            = 8;
localparam JET_FLAG_CAPACITY         = 0;
localparam JET_FLAG_RANGE            = 1;
localparam JET_FLAG_FRAMING          = 2;
localparam JET_FLAG_DISCARD          = 3;
localparam JET_FLAG_ORDER            = 4;
localparam JET_FLAG_REGION_FLAG      = 5;
localparam JET_FLAG_SEED_LIMIT       = 6;
localparam JET_FLAG_SATURATE         = 7;

// -----------------------------------------------------------------------------
// Event descriptor
// -----------------------------------------------------------------------------
// Formed by fu_jet_in at the accept edge and handed from unit to unit. The
// kept total is filled in by fu_jet_seed and the flags gather on the way.
localparam JET_DESC_ID_LSB           = 0;
localparam JET_DESC_BANK_LSB         = JET_DESC_ID_LSB + JET_EVENT_ID_WIDTH;
localparam JET_DESC_FLAGS_LSB        = JET_DESC_BANK_LSB + JET_BANK_WIDTH;
localparam JET_DESC_KEPT_LSB         = JET_DESC_FLAGS_LSB + JET_FLAG_WIDTH;
localparam JET_DESC_SEED_PT_MIN_LSB  = JET_DESC_KEPT_LSB + JET_KEPT_TOTAL_WIDTH;
localparam JET_DESC_CONE_R2_LSB      = JET_DESC_SEED_PT_MIN_LSB + JET_PT_WIDTH;
localparam JET_DESC_HT_PT_MIN_LSB    = JET_DESC_CONE_R2_LSB + JET_CONE_R2_WIDTH;
localparam JET_DESC_HT_ETA_MAX_LSB   = JET_DESC_HT_PT_MIN_LSB + JET_PT_WIDTH;
localparam JET_DESC_ENABLE_LSB       = JET_DESC_HT_ETA_MAX_LSB + JET_ETA_WIDTH;
localparam JET_DESC_WIDTH            = JET_DESC_ENABLE_LSB + REGIONS;
