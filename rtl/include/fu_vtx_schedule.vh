// =============================================================================
// fu_vtx_schedule.vh
// Vertex finder schedule offsets in cycles after C
// =============================================================================

// -----------------------------------------------------------------------------
// Event rate and latency
// -----------------------------------------------------------------------------
localparam VTX_EVENT_INTERVAL        = 63;
localparam VTX_LATENCY               = 84;

// -----------------------------------------------------------------------------
// Front end
// -----------------------------------------------------------------------------
localparam VTX_CLOSE_TAKE_OFFSET     = 2;
localparam VTX_ACCEPT_OFFSET         = 3;
localparam VTX_HIST_DELAY            = VTX_ACCEPT_OFFSET;
localparam VTX_CLOSE_OFFSET          = 4;

// -----------------------------------------------------------------------------
// Back end strobes
// -----------------------------------------------------------------------------
localparam VTX_MERGE_READ_OFFSET     = 6;
localparam VTX_MERGE_GROUP_OFFSET    = 11;
localparam VTX_PEAK_DONE_OFFSET      = 70;
localparam VTX_CENTROID_DONE_OFFSET  = 78;
localparam VTX_OUT_HEADER_OFFSET     = VTX_LATENCY - 1;
