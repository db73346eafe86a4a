// =============================================================================
// fu_schedule.vh
// Event schedule offsets in cycles
// =============================================================================

// -----------------------------------------------------------------------------
// Event rate and latency
// -----------------------------------------------------------------------------
localparam EVENT_INTERVAL   = 63;
localparam CLOSE_OFFSET     = 4;
localparam LATENCY          = 296;

// -----------------------------------------------------------------------------
// Unit strobes, cycles after the close strobe
// -----------------------------------------------------------------------------
localparam LINK_START_OFFSET   = 38;
localparam PV_START_OFFSET     = 41;
localparam PV_DONE_OFFSET      = 72;
localparam ESUM_DONE_OFFSET    = 116;
localparam PUPPI_START_OFFSET  = 172;
localparam PUPPI_SECOND_BLOCK  = 30;
localparam PUPPI_DONE_OFFSET   = 217;
localparam SORT_START_OFFSET   = 240;
localparam OUT_LAST_OFFSET     = LATENCY - CLOSE_OFFSET;
