// =============================================================================
// fu_jet_csr_map.vh
// Jet engine register addresses, fields and reset values
// =============================================================================

// -----------------------------------------------------------------------------
// Addresses
// -----------------------------------------------------------------------------
localparam JET_APB_ADDRESS_WIDTH     = 16;
localparam JET_ADDR_CONTROL          = 16'h0000;
localparam JET_ADDR_STATUS           = 16'h0004;
localparam JET_ADDR_STICKY           = 16'h0008;
localparam JET_ADDR_IRQ_ENABLE       = 16'h000C;
localparam JET_ADDR_EVENT_COUNT      = 16'h0010;
localparam JET_ADDR_DISCARD_COUNT    = 16'h0014;
localparam JET_ADDR_CONFIG_ID        = 16'h0018;
localparam JET_ADDR_LAST_EVENT       = 16'h0020;
localparam JET_ADDR_LAST_MET         = 16'h0024;
localparam JET_ADDR_LAST_HT          = 16'h0028;
localparam JET_ADDR_TYPE_MASK        = 16'h0040;
localparam JET_ADDR_CANDIDATE_PT_MIN = 16'h0044;
localparam JET_ADDR_SEED_PT_MIN      = 16'h0048;
localparam JET_ADDR_CONE_R2          = 16'h004C;
localparam JET_ADDR_HT_JET_PT_MIN    = 16'h0050;
localparam JET_ADDR_HT_ETA_MAX       = 16'h0054;
localparam JET_ADDR_REGION_ENABLE    = 16'h0058;
localparam JET_ADDR_REGION_FLAG_MASK = 16'h005C;
localparam JET_ADDR_REGION_OFFSET    = 16'h0080;
localparam JET_ACTIVE_OFFSET         = 16'h0100;
localparam JET_REGION_SLOTS          = 32;

// -----------------------------------------------------------------------------
// Fields
// -----------------------------------------------------------------------------
localparam JET_CONTROL_ENABLE_BIT    = 0;
localparam JET_CONTROL_COMMIT_BIT    = 1;

localparam JET_STATUS_COMMIT_PENDING_BIT = 0;
localparam JET_STATUS_EMPTY_BIT      = 1;
localparam JET_STATUS_IDLE_BIT       = 2;
localparam JET_STATUS_FILL_BANK_LSB  = 3;

localparam JET_OFFSET_ETA_LSB        = 0;
localparam JET_OFFSET_PHI_LSB        = 16;

localparam JET_CONFIG_REGIONS_LSB    = 0;
localparam JET_CONFIG_KEPT_LSB       = 8;
localparam JET_CONFIG_JETS_LSB       = 16;
localparam JET_CONFIG_EXAMINE_LSB    = 24;

localparam JET_LAST_JETS_LSB         = 16;
localparam JET_LAST_FLAGS_LSB        = 20;
localparam JET_LAST_ANGLE_LSB        = 16;

// -----------------------------------------------------------------------------
// Reset values
// -----------------------------------------------------------------------------
localparam [ 4:0] JET_RESET_TYPE_MASK        = 5'h1F;
localparam [15:0] JET_RESET_CANDIDATE_PT_MIN = 16'd0;
localparam [15:0] JET_RESET_SEED_PT_MIN      = 16'd20;
localparam [13:0] JET_RESET_CONE_R2          = 14'd8403;
localparam [15:0] JET_RESET_HT_JET_PT_MIN    = 16'd120;
localparam [11:0] JET_RESET_HT_ETA_MAX       = 12'h800;
localparam [ 8:0] JET_RESET_REGION_FLAG_MASK = 9'h017;
