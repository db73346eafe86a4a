// =============================================================================
// fu_jet_in_frame.v
// Frame tracker and frame checks of one region link
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_in_frame #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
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
    word_pt,
    word_count,
    word_flagged,
    frame_open,
    frame_pending,
    frame_id,
    frame_next_id,
    frame_continue,
    frame_capacity,
    frame_range,
    frame_order,
    frame_miscount,
    frame_flagged,
    frame_start,
    frame_keep,
    frame_framing_error,
    frame_capacity_error,
    frame_range_error,
    frame_order_error,
    frame_miscount_error,
    frame_flag_error
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ACCEPTED_WIDTH = 6;
  localparam [ACCEPTED_WIDTH-1:0] ACCEPTED_LIMIT = JET_FRAME_CAPACITY;
  localparam [ACCEPTED_WIDTH-1:0] ACCEPTED_ONE = 1;
  localparam [JET_COUNT_WIDTH-1:0] REMAINING_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire frame_flush;
  input wire frame_take;
  input wire frame_drop;
  input wire word_valid;
  input wire word_header;
  input wire word_last;
  input wire word_invalid;
  input wire [JET_PT_WIDTH-1:0] word_pt;
  input wire [JET_COUNT_WIDTH-1:0] word_count;
  input wire word_flagged;
  output reg frame_open;
  output reg frame_pending;
  output reg [JET_EVENT_ID_WIDTH-1:0] frame_id;
  output wire [JET_EVENT_ID_WIDTH-1:0] frame_next_id;
  output wire frame_continue;
  output reg frame_capacity;
  output reg frame_range;
  output reg frame_order;
  output reg frame_miscount;
  output reg frame_flagged;
  output wire frame_start;
  output wire frame_keep;
  output wire frame_framing_error;
  output wire frame_capacity_error;
  output wire frame_range_error;
  output wire frame_order_error;
  output wire frame_miscount_error;
  output wire frame_flag_error;

  // ---------------------------------------------------------------------------
  // pT comparison
  // ---------------------------------------------------------------------------
  // left > right as the carry chain of left - right, one majority gate per
  // bit. Synthesis maps the operator to a larger parallel-prefix circuit, and
  // the order test has time to spare.
  function pt_above;
    input [JET_PT_WIDTH-1:0] left;
    input [JET_PT_WIDTH-1:0] right;
    integer bit_index;
    begin
      pt_above = 1'b0;
      for (bit_index = 0; bit_index < JET_PT_WIDTH; bit_index = bit_index + 1) begin
        pt_above = (left[bit_index] & ~right[bit_index]) | (left[bit_index] & pt_above)
                 | (~right[bit_index] & pt_above);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  reg [ACCEPTED_WIDTH-1:0] accepted;
  reg [JET_COUNT_WIDTH-1:0] remaining;
  reg excess;
  reg [JET_PT_WIDTH-1:0] previous_pt;

  // A close or an older-ID discard takes the pending frame with the same edge
  // that frames this word, so the word sees the link without a frame.
  wire still_open = frame_open & ~frame_flush;
  wire still_pending = frame_pending & ~frame_flush & ~frame_take & ~frame_drop;

  wire header = word_valid & word_header & ~frame_flush;
  wire object = word_valid & ~word_header & still_open;
  wire full = (accepted == ACCEPTED_LIMIT);
  wire rising = pt_above(word_pt, previous_pt);
  wire remaining_zero = (remaining == {JET_COUNT_WIDTH{1'b0}});
  wire object_miscount = excess | (remaining != REMAINING_ONE);
  wire header_miscount = (word_count != {JET_COUNT_WIDTH{1'b0}});

  assign frame_start = header;
  assign frame_next_id = header ? word_pt : frame_id;
  assign frame_continue = ~header & (still_open | still_pending);
  assign frame_keep = object & ~word_invalid & ~full;
  // A header on a frame that is dropped for age in the same cycle is a framing
  // error either way, so the test leaves the drop out of its path.
  assign frame_framing_error = header & (still_open | (frame_pending & ~frame_take));
  assign frame_capacity_error = object & ~word_invalid & full;
  assign frame_range_error = object & word_invalid;
  assign frame_order_error = object & rising;
  assign frame_miscount_error = word_last & ((object & object_miscount) | (header & header_miscount));
  assign frame_flag_error = header & word_flagged;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open     <= 1'b0;
      frame_pending  <= 1'b0;
      accepted       <= {ACCEPTED_WIDTH{1'b0}};
      remaining      <= {JET_COUNT_WIDTH{1'b0}};
      excess         <= 1'b0;
      frame_capacity <= 1'b0;
      frame_range    <= 1'b0;
      frame_order    <= 1'b0;
      frame_miscount <= 1'b0;
      frame_flagged  <= 1'b0;
    end else if (header) begin
      frame_open     <= ~word_last;
      frame_pending  <= word_last;
      accepted       <= {ACCEPTED_WIDTH{1'b0}};
      remaining      <= word_count;
      excess         <= 1'b0;
      frame_capacity <= 1'b0;
      frame_range    <= 1'b0;
      frame_order    <= 1'b0;
      frame_miscount <= frame_miscount_error;
      frame_flagged  <= word_flagged;
    end else if (object) begin
      frame_open     <= ~word_last;
      frame_pending  <= word_last;
      accepted       <= accepted + (frame_keep ? ACCEPTED_ONE : {ACCEPTED_WIDTH{1'b0}});
      remaining      <= remaining - (remaining_zero ? {JET_COUNT_WIDTH{1'b0}} : REMAINING_ONE);
      excess         <= excess | remaining_zero;
      frame_capacity <= frame_capacity | frame_capacity_error;
      frame_range    <= frame_range | frame_range_error;
      frame_order    <= frame_order | rising;
      frame_miscount <= frame_miscount | frame_miscount_error;
    end else begin
      frame_open    <= still_open;
      frame_pending <= still_pending;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_id <= {JET_EVENT_ID_WIDTH{1'b0}};
    end else begin
      frame_id <= frame_next_id;
    end
  end

  // The first candidate of a frame has no predecessor, so the header loads the
  // largest pT and no first word can rise above it.
  always @(posedge clk) begin
    if (header) begin
      previous_pt <= {JET_PT_WIDTH{1'b1}};
    end else if (object) begin
      previous_pt <= word_pt;
    end
  end

endmodule
