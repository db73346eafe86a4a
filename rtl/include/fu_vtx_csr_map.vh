// =============================================================================
// fu_vtx_csr_map.vh
// Vertex finder register addresses and fields
// =============================================================================

// -----------------------------------------------------------------------------
// Addresses
// -----------------------------------------------------------------------------
localparam VTX_APB_ADDRESS_WIDTH     = 16;
localparam VTX_ADDR_CONTROL          = 16'h0000;
localparam VTX_ADDR_STATUS           = 16'h0004;
localparam VTX_ADDR_STICKY           = 16'h0008;
localparam VTX_ADDR_IRQ_ENABLE       = 16'h000C;
localparam VTX_ADDR_EVENT_COUNT      = 16'h0010;
localparam VTX_ADDR_DISCARD_COUNT    = 16'h0014;
localparam VTX_ADDR_CONFIG_ID        = 16'h0018;
localparam VTX_ADDR_LAST_EVENT       = 16'h0020;
localparam VTX_ADDR_LAST_VERTEX      = 16'h0024;
localparam VTX_ADDR_LAST_SUM0        = 16'h0028;
localparam VTX_ADDR_LAST_SUM1        = 16'h002C;
localparam VTX_ADDR_TRACK_SELECT     = 16'h0040;
localparam VTX_ADDR_PT_CAP           = 16'h0044;
localparam VTX_ADDR_WINDOW           = 16'h0048;
localparam VTX_ADDR_VERTEX_MIN_SUM   = 16'h004C;
localparam VTX_ADDR_OUTPUT_MODE      = 16'h0050;
localparam VTX_ACTIVE_OFFSET         = 16'h0040;

// -----------------------------------------------------------------------------
// Fields
// -----------------------------------------------------------------------------
localparam VTX_CONTROL_ENABLE_BIT    = 0;
localparam VTX_CONTROL_COMMIT_BIT    = 1;

localparam VTX_STATUS_COMMIT_PENDING_BIT = 0;
localparam VTX_STATUS_EMPTY_BIT      = 1;
localparam VTX_STATUS_IDLE_BIT       = 2;
localparam VTX_STATUS_FILL_BANK_BIT  = 3;

localparam VTX_SELECT_QUALITY_LSB    = 0;
localparam VTX_SELECT_PT_MIN_LSB     = 16;

localparam VTX_CONFIG_LINKS_LSB      = 0;
localparam VTX_CONFIG_TRACKS_LSB     = 8;
localparam VTX_CONFIG_OUTPUTS_LSB    = 16;

localparam VTX_LAST_FLAGS_LSB        = 16;

// -----------------------------------------------------------------------------
// Reset values
// -----------------------------------------------------------------------------
localparam [15:0] VTX_RESET_PT_CAP         = 16'hFFFF;
localparam [ 2:0] VTX_RESET_WINDOW         = 3'd3;
localparam [18:0] VTX_RESET_VERTEX_MIN_SUM = 19'd1;
