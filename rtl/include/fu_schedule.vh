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
localparam SORT_START_OFFSET   = 240;
localparam OUT_LAST_OFFSET     = LATENCY - CLOSE_OFFSET;

// -----------------------------------------------------------------------------
// Offsets that depend on the build
// -----------------------------------------------------------------------------
// The last neutral key leaves with the last pair unit of the second block, so
// puppi_done moves with PAIR_UNITS. It is 217 at the full size.
function integer puppi_done_offset;
  input integer pair_units;
  begin
    puppi_done_offset = PUPPI_START_OFFSET + PUPPI_SECOND_BLOCK + pair_units - 1;
  end
endfunction

