// =============================================================================
// fu_vtx_in_frame.v
// Frame tracker of one track link
// =============================================================================

module fu_vtx_in_frame #(
    parameter LINK_TRACKS = 48
) (
    clk,
    rst_n,
    frame_flush,
    frame_take,
    frame_drop,
    word_valid,
    word_header,
    word_last,
    word_invalid,
    word_id,
    frame_pending,
    frame_id,
    frame_next_id,
    frame_capacity,
    frame_range,
    frame_start,
    frame_keep,
    frame_framing_error,
    frame_capacity_error,
    frame_range_error
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [VTX_COUNT_WIDTH-1:0] COUNT_LIMIT = LINK_TRACKS[VTX_COUNT_WIDTH-1:0];

  input wire clk;
  input wire rst_n;
  input wire frame_flush;
  input wire frame_take;
  input wire frame_drop;
  input wire word_valid;
  input wire word_header;
  input wire word_last;
  input wire word_invalid;
  input wire [VTX_EVENT_ID_WIDTH-1:0] word_id;
  output reg frame_pending;
  output reg [VTX_EVENT_ID_WIDTH-1:0] frame_id;
  output wire [VTX_EVENT_ID_WIDTH-1:0] frame_next_id;
  output reg frame_capacity;
  output reg frame_range;
  output wire frame_start;
  output wire frame_keep;
  output wire frame_framing_error;
  output wire frame_capacity_error;
  output wire frame_range_error;

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  reg frame_open;
  reg [VTX_COUNT_WIDTH-1:0] frame_count;

  // A close or an older-ID discard takes the pending frame with the same edge
  // that frames this word, so the word sees the link without a frame.
  wire still_open = frame_open & ~frame_flush;
  wire still_pending = frame_pending & ~frame_flush & ~frame_take & ~frame_drop;

  wire header = word_valid & word_header & ~frame_flush;
  wire object = word_valid & ~word_header & still_open;
  wire full = (frame_count == COUNT_LIMIT);

  assign frame_start          = header;
  assign frame_next_id        = header ? word_id : frame_id;
  assign frame_keep           = object & ~word_invalid & ~full;
  // A header on a frame that is dropped for age in the same cycle is a framing
  // error either way, so the test leaves the drop out of its path.
  assign frame_framing_error  = header & (still_open | (frame_pending & ~frame_take));
  assign frame_capacity_error = object & ~word_invalid & full;
  assign frame_range_error    = object & word_invalid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open     <= 1'b0;
      frame_pending  <= 1'b0;
      frame_count    <= {VTX_COUNT_WIDTH{1'b0}};
      frame_capacity <= 1'b0;
      frame_range    <= 1'b0;
    end else if (header) begin
      frame_open     <= ~word_last;
      frame_pending  <= word_last;
      frame_count    <= {VTX_COUNT_WIDTH{1'b0}};
      frame_capacity <= 1'b0;
      frame_range    <= 1'b0;
    end else if (object) begin
      frame_open     <= ~word_last;
      frame_pending  <= word_last;
      frame_count    <= frame_count + {{VTX_COUNT_WIDTH - 1{1'b0}}, frame_keep};
      frame_capacity <= frame_capacity | frame_capacity_error;
      frame_range    <= frame_range | frame_range_error;
    end else begin
      frame_open    <= still_open;
      frame_pending <= still_pending;
    end
  end

  // The event ID is read only while the frame is open or pending, and the
  // header that opens it loads the ID, so the register has no reset.
  always @(posedge clk) begin
    frame_id <= frame_next_id;
  end

endmodule
