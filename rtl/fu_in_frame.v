// =============================================================================
// fu_in_frame.v
// Frame tracker for one input link
// =============================================================================

module fu_in_frame (
    clk,
    rst_n,
    frame_flush,
    frame_close,
    frame_drop,
    word_valid,
    word_header,
    word_last,
    word_id,
    frame_pending,
    frame_id,
    frame_start,
    frame_object,
    frame_error
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire frame_flush;
  input wire frame_close;
  input wire frame_drop;
  input wire word_valid;
  input wire word_header;
  input wire word_last;
  input wire [EVENT_ID_WIDTH-1:0] word_id;
  output reg frame_pending;
  output reg [EVENT_ID_WIDTH-1:0] frame_id;
  output wire frame_start;
  output wire frame_object;
  output wire frame_error;

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  reg  frame_open;

  // A close or an older-ID discard takes the pending frame in the same cycle
  // in which the next word is framed, so that word sees the link idle.
  wire still_open = frame_open & ~frame_flush;
  wire still_pending = frame_pending & ~frame_flush & ~frame_close & ~frame_drop;

  wire header = word_valid & word_header;
  wire object = word_valid & ~word_header;

  assign frame_start  = header;
  assign frame_object = object & still_open;
  assign frame_error  = header & (still_open | still_pending);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open    <= 1'b0;
      frame_pending <= 1'b0;
    end else if (header) begin
      frame_open    <= ~word_last;
      frame_pending <= word_last;
    end else if (frame_object) begin
      frame_open    <= ~word_last;
      frame_pending <= word_last;
    end else begin
      frame_open    <= still_open;
      frame_pending <= still_pending;
    end
  end

  always @(posedge clk) begin
    if (header) begin
      frame_id <= word_id;
    end
  end

endmodule
