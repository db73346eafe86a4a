// =============================================================================
// fu_jet_schedule.vh
// Jet engine schedule offsets in cycles after C
// =============================================================================

// -----------------------------------------------------------------------------
// Event rate and latency
// -----------------------------------------------------------------------------
localparam JET_EVENT_INTERVAL        = 63;
localparam JET_LATENCY               = 196;

// -----------------------------------------------------------------------------
// Front end
// -----------------------------------------------------------------------------
localparam JET_CLOSE_TAKE_OFFSET     = 2;
localparam JET_ACCEPT_OFFSET         = 3;
localparam JET_STORE_DELAY           = JET_ACCEPT_OFFSET;
localparam JET_DISCARD_OFFSET        = 4;
localparam JET_EVENT_START_OFFSET    = 4;

// -----------------------------------------------------------------------------
// Back end strobes
// -----------------------------------------------------------------------------
localparam JET_SEED_DONE_OFFSET      = 76;
localparam JET_CLUSTER_DONE_OFFSET   = 146;
localparam JET_SUMS_DONE_OFFSET      = 182;
localparam JET_OUT_LAST_OFFSET       = JET_LATENCY;

// -----------------------------------------------------------------------------
// Shared datapath latencies
// -----------------------------------------------------------------------------
localparam JET_CONE_LATENCY          = 2;
