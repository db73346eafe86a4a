// =============================================================================
// fu_vtx_in.v
// Track link framing, histogram words and event close
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_in #(
    parameter TRACK_LINKS  = `FU_VTX_TRACK_LINKS,
    parameter LINK_TRACKS  = `FU_VTX_LINK_TRACKS,
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    clk,
    rst_n,
    track_tdata,
    track_tvalid,
    track_tlast,
    csr_enable,
    csr_enable_set,
    csr_window,
    csr_vertex_min_sum,
    csr_output_mode,
    in_hist_object,
    in_hist_header,
    in_hist_pt,
    in_hist_quality,
    in_hist_word,
    in_hist_lane,
    in_fill_bank,
    in_accept,
    in_close,
    in_close_bank,
    in_close_event_id,
    in_close_flags,
    in_close_window,
    in_close_vertex_min_sum,
    in_close_output_mode,
    in_error_capacity,
    in_error_range,
    in_error_framing,
    in_discard
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MODE_BUS_WIDTH = OUTPUT_LINKS * VTX_MODE_WIDTH;
  localparam ID_BUS_WIDTH = TRACK_LINKS * VTX_EVENT_ID_WIDTH;
  localparam PT_BUS_WIDTH = TRACK_LINKS * VTX_PT_WIDTH;
  localparam QUALITY_BUS_WIDTH = TRACK_LINKS * VTX_QUALITY_WIDTH;
  localparam BIN_BUS_WIDTH = TRACK_LINKS * VTX_BIN_WIDTH;
  localparam WORD_BUS_WIDTH = TRACK_LINKS * VTX_HIST_ADDRESS_WIDTH;
  localparam LANE_BUS_WIDTH = TRACK_LINKS * VTX_LANE_WIDTH;

  localparam SINCE_WIDTH = 6;
  localparam [SINCE_WIDTH-1:0] SINCE_LIMIT = VTX_EVENT_INTERVAL;
  localparam [SINCE_WIDTH-1:0] SINCE_ONE = 1;
  // The spacing test runs one cycle ahead of the accept cycle.
  localparam [SINCE_WIDTH-1:0] SINCE_READY =
      VTX_EVENT_INTERVAL - (VTX_ACCEPT_OFFSET - VTX_CLOSE_TAKE_OFFSET);
  localparam [VTX_FRONT_FLAG_WIDTH-1:0] FRAMING_FLAG = 1 << VTX_FLAG_FRAMING;

  input wire clk;
  input wire rst_n;
  input wire [TRACK_LINKS*VTX_WORD_WIDTH-1:0] track_tdata;
  input wire [TRACK_LINKS-1:0] track_tvalid;
  input wire [TRACK_LINKS-1:0] track_tlast;
  input wire csr_enable;
  input wire csr_enable_set;
  input wire [VTX_WINDOW_WIDTH-1:0] csr_window;
  input wire [VTX_SUM_WIDTH-1:0] csr_vertex_min_sum;
  input wire [MODE_BUS_WIDTH-1:0] csr_output_mode;
  output reg [TRACK_LINKS-1:0] in_hist_object;
  output reg [TRACK_LINKS-1:0] in_hist_header;
  output reg [PT_BUS_WIDTH-1:0] in_hist_pt;
  output reg [QUALITY_BUS_WIDTH-1:0] in_hist_quality;
  output reg [WORD_BUS_WIDTH-1:0] in_hist_word;
  output reg [LANE_BUS_WIDTH-1:0] in_hist_lane;
  output reg in_fill_bank;
  output reg in_accept;
  output reg in_close;
  output reg in_close_bank;
  output reg [VTX_EVENT_ID_WIDTH-1:0] in_close_event_id;
  output wire [VTX_FRONT_FLAG_WIDTH-1:0] in_close_flags;
  output reg [VTX_WINDOW_WIDTH-1:0] in_close_window;
  output reg [VTX_SUM_WIDTH-1:0] in_close_vertex_min_sum;
  output reg [MODE_BUS_WIDTH-1:0] in_close_output_mode;
  output reg in_error_capacity;
  output reg in_error_range;
  output wire in_error_framing;
  output reg in_discard;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  reg [TRACK_LINKS-1:0] word_valid_p1;
  reg [TRACK_LINKS-1:0] word_header_p1;
  reg [TRACK_LINKS-1:0] word_last_p1;
  reg [TRACK_LINKS-1:0] word_invalid_p1;
  reg [PT_BUS_WIDTH-1:0] word_data_p1;
  reg [QUALITY_BUS_WIDTH-1:0] word_quality_p1;
  reg [BIN_BUS_WIDTH-1:0] word_bin_p1;

  wire [TRACK_LINKS-1:0] word_invalid_p0;
  wire [BIN_BUS_WIDTH-1:0] word_bin_p0;

  // The range test and the bin are formed ahead of the register, so only one
  // flag and eight bin bits are stored instead of the fields they come from.
  genvar link;
  generate
    for (link = 0; link < TRACK_LINKS; link = link + 1) begin : g_port
      wire [VTX_WORD_WIDTH-1:0] word = track_tdata[link*VTX_WORD_WIDTH+:VTX_WORD_WIDTH];
      wire [VTX_COORD_WIDTH-1:0] eta = word[VTX_TRACK_ETA_LSB+:VTX_COORD_WIDTH];
      wire [VTX_COORD_WIDTH-1:0] phi = word[VTX_TRACK_PHI_LSB+:VTX_COORD_WIDTH];
      wire [VTX_Z0_WIDTH-1:0] z0 = word[VTX_TRACK_Z0_LSB+:VTX_Z0_WIDTH];

      assign word_invalid_p0[link] = (|word[VTX_TRACK_RESERVED_MSB:VTX_TRACK_RESERVED_LSB])
                                   | (eta == VTX_COORD_RESERVED)
                                   | (phi == VTX_COORD_RESERVED)
                                   | (z0 == VTX_COORD_RESERVED);

      // b = (z0 + 512) >> 2 flips the sign bit of z0 and drops two bits
      assign word_bin_p0[link*VTX_BIN_WIDTH+:VTX_BIN_WIDTH] = {
        ~z0[VTX_Z0_WIDTH-1], z0[VTX_Z0_WIDTH-2:VTX_BIN_SHIFT]
      };

      always @(posedge clk) begin
        word_header_p1[link] <= word[VTX_HEADER_BIT];
        word_data_p1[link*VTX_PT_WIDTH+:VTX_PT_WIDTH] <= word[VTX_TRACK_PT_LSB+:VTX_PT_WIDTH];
        word_quality_p1[link*VTX_QUALITY_WIDTH+:VTX_QUALITY_WIDTH] <=
            word[VTX_TRACK_QUALITY_LSB+:VTX_QUALITY_WIDTH];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_p1 <= {TRACK_LINKS{1'b0}};
    end else begin
      word_valid_p1 <= track_tvalid;
    end
  end

  always @(posedge clk) begin
    word_last_p1    <= track_tlast;
    word_invalid_p1 <= word_invalid_p0;
    word_bin_p1     <= word_bin_p0;
  end

  // ---------------------------------------------------------------------------
  // Enable alignment
  // ---------------------------------------------------------------------------
  reg enable_p1;
  reg enable_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_p1 <= 1'b0;
      enable_p2 <= 1'b0;
    end else begin
      enable_p1 <= csr_enable;
      enable_p2 <= enable_p1;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame trackers
  // ---------------------------------------------------------------------------
  wire [TRACK_LINKS-1:0] frame_pending;
  wire [ID_BUS_WIDTH-1:0] frame_id;
  wire [ID_BUS_WIDTH-1:0] frame_next_id;
  wire [TRACK_LINKS-2:0] frame_same;
  wire [TRACK_LINKS-1:0] frame_capacity;
  wire [TRACK_LINKS-1:0] frame_range;
  wire [TRACK_LINKS-1:0] frame_start_p1;
  wire [TRACK_LINKS-1:0] frame_keep_p1;
  wire [TRACK_LINKS-1:0] frame_framing_error_p1;
  wire [TRACK_LINKS-1:0] frame_capacity_error_p1;
  wire [TRACK_LINKS-1:0] frame_range_error_p1;
  wire [TRACK_LINKS-1:0] frame_drop_p1;
  wire close_take_p1;

  generate
    for (link = 0; link < TRACK_LINKS; link = link + 1) begin : g_frame
      fu_vtx_in_frame #(
          .LINK_TRACKS(LINK_TRACKS)
      ) u_frame (
          .clk                 (clk),
          .rst_n               (rst_n),
          .frame_flush         (csr_enable_set),
          .frame_take          (close_take_p1),
          .frame_drop          (frame_drop_p1[link]),
          .word_valid          (word_valid_p1[link]),
          .word_header         (word_header_p1[link]),
          .word_last           (word_last_p1[link]),
          .word_invalid        (word_invalid_p1[link]),
          .word_id             (word_data_p1[link*VTX_PT_WIDTH+:VTX_EVENT_ID_WIDTH]),
          .frame_pending       (frame_pending[link]),
          .frame_id            (frame_id[link*VTX_EVENT_ID_WIDTH+:VTX_EVENT_ID_WIDTH]),
          .frame_next_id       (frame_next_id[link*VTX_EVENT_ID_WIDTH+:VTX_EVENT_ID_WIDTH]),
          .frame_capacity      (frame_capacity[link]),
          .frame_range         (frame_range[link]),
          .frame_start         (frame_start_p1[link]),
          .frame_keep          (frame_keep_p1[link]),
          .frame_framing_error (frame_framing_error_p1[link]),
          .frame_capacity_error(frame_capacity_error_p1[link]),
          .frame_range_error   (frame_range_error_p1[link])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Older pending frames
  // ---------------------------------------------------------------------------
  // Pending frames older than the newest pending ID are discarded. When every
  // pending frame holds one ID none is older, so no further test is needed.
  // newest_present and newest_id are kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire newest_present;
  wire [VTX_EVENT_ID_WIDTH-1:0] newest_id;
  /* verilator lint_on UNUSEDSIGNAL */

  fu_vtx_in_newest #(
      .LINKS(TRACK_LINKS)
  ) u_newest (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_present  (frame_pending),
      .link_id       (frame_id),
      .link_next_id  (frame_next_id),
      .newest_present(newest_present),
      .newest_id     (newest_id),
      .link_older    (frame_drop_p1),
      .link_same     (frame_same)
  );

  // ---------------------------------------------------------------------------
  // Event close
  // ---------------------------------------------------------------------------
  // ENABLE is tested as it was in cycle C, two cycles before the take.
  assign close_take_p1 = (&frame_pending) & (&frame_same) & enable_p2 & ~csr_enable_set;

  reg [SINCE_WIDTH-1:0] since_count;
  reg close_reject_p2;
  reg [VTX_EVENT_ID_WIDTH-1:0] close_id_p2;
  reg close_capacity_p2;
  reg close_range_p2;

  wire close_ready_p1 = (since_count >= SINCE_READY) & ~in_accept;
  wire close_accept_p1 = close_take_p1 & close_ready_p1;
  wire close_reject_p1 = close_take_p1 & ~close_ready_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_count     <= SINCE_LIMIT;
      in_accept       <= 1'b0;
      close_reject_p2 <= 1'b0;
      in_discard      <= 1'b0;
      in_close        <= 1'b0;
      in_fill_bank    <= 1'b0;
    end else begin
      if (in_accept) begin
        since_count <= SINCE_ONE;
      end else if (since_count != SINCE_LIMIT) begin
        since_count <= since_count + SINCE_ONE;
      end
      in_accept       <= close_accept_p1;
      close_reject_p2 <= close_reject_p1;
      in_discard      <= close_reject_p2;
      in_close        <= in_accept;
      in_fill_bank    <= in_fill_bank ^ in_accept;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_id_p2       <= {VTX_EVENT_ID_WIDTH{1'b0}};
      close_capacity_p2 <= 1'b0;
      close_range_p2    <= 1'b0;
    end else if (close_take_p1) begin
      close_id_p2       <= frame_id[0+:VTX_EVENT_ID_WIDTH];
      close_capacity_p2 <= |frame_capacity;
      close_range_p2    <= |frame_range;
    end
  end

  // ---------------------------------------------------------------------------
  // Framing pulse
  // ---------------------------------------------------------------------------
  // The discard vector is registered and reduced in the pulse cycle, which
  // keeps the wide OR off the path through the newest-ID tree. The enable
  // flush discards every frame without a flag, so an older-ID discard at the
  // same edge raises none either.
  reg [TRACK_LINKS-1:0] drop_p2;
  reg replace_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_p2    <= {TRACK_LINKS{1'b0}};
      replace_p2 <= 1'b0;
    end else begin
      drop_p2    <= frame_drop_p1 & {TRACK_LINKS{~csr_enable_set}};
      replace_p2 <= |frame_framing_error_p1;
    end
  end

  assign in_error_framing = replace_p2 | (|drop_p2);

  // ---------------------------------------------------------------------------
  // Event flags
  // ---------------------------------------------------------------------------
  // A framing pulse reports the discards of the edge before it. The pulse in
  // the close cycle reports the accept edge itself, so it still counts for the
  // closing event and is merged into its descriptor in that cycle.
  reg framing_seen;
  reg discard_seen;
  reg [VTX_FRONT_FLAG_WIDTH-1:0] close_flags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_seen <= 1'b0;
      discard_seen <= 1'b0;
    end else if (in_accept) begin
      framing_seen <= 1'b0;
      discard_seen <= 1'b0;
    end else if (in_close) begin
      discard_seen <= discard_seen | close_reject_p2;
    end else begin
      framing_seen <= framing_seen | in_error_framing;
      discard_seen <= discard_seen | close_reject_p2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_flags <= {VTX_FRONT_FLAG_WIDTH{1'b0}};
    end else if (in_accept) begin
      close_flags[VTX_FLAG_CAPACITY] <= close_capacity_p2;
      close_flags[VTX_FLAG_RANGE]    <= close_range_p2;
      close_flags[VTX_FLAG_FRAMING]  <= framing_seen | in_error_framing;
      close_flags[VTX_FLAG_DISCARD]  <= discard_seen;
    end else if (in_close) begin
      close_flags[VTX_FLAG_FRAMING] <= close_flags[VTX_FLAG_FRAMING] | in_error_framing;
    end
  end

  assign in_close_flags = close_flags
                        | ({VTX_FRONT_FLAG_WIDTH{in_close & in_error_framing}} & FRAMING_FLAG);

  // ---------------------------------------------------------------------------
  // Event descriptor
  // ---------------------------------------------------------------------------
  // The back-end fields are sampled in the accept cycle, before a commit that
  // applies with the same edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_close_bank           <= 1'b0;
      in_close_event_id       <= {VTX_EVENT_ID_WIDTH{1'b0}};
      in_close_window         <= {VTX_WINDOW_WIDTH{1'b0}};
      in_close_vertex_min_sum <= {VTX_SUM_WIDTH{1'b0}};
      in_close_output_mode    <= {MODE_BUS_WIDTH{1'b0}};
    end else if (in_accept) begin
      in_close_bank           <= in_fill_bank;
      in_close_event_id       <= close_id_p2;
      in_close_window         <= csr_window;
      in_close_vertex_min_sum <= csr_vertex_min_sum;
      in_close_output_mode    <= csr_output_mode;
    end
  end

  // ---------------------------------------------------------------------------
  // Error pulses
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_error_capacity <= 1'b0;
      in_error_range    <= 1'b0;
    end else begin
      in_error_capacity <= |frame_capacity_error_p1;
      in_error_range    <= |frame_range_error_p1;
    end
  end

  // ---------------------------------------------------------------------------
  // Histogram words
  // ---------------------------------------------------------------------------
  reg [TRACK_LINKS-1:0] hist_object_p2;
  reg [TRACK_LINKS-1:0] hist_header_p2;
  reg [PT_BUS_WIDTH-1:0] hist_pt_p2;
  reg [QUALITY_BUS_WIDTH-1:0] hist_quality_p2;
  reg [BIN_BUS_WIDTH-1:0] hist_bin_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_object_p2 <= {TRACK_LINKS{1'b0}};
      hist_header_p2 <= {TRACK_LINKS{1'b0}};
      in_hist_object <= {TRACK_LINKS{1'b0}};
      in_hist_header <= {TRACK_LINKS{1'b0}};
    end else begin
      hist_object_p2 <= frame_keep_p1;
      hist_header_p2 <= frame_start_p1;
      in_hist_object <= hist_object_p2;
      in_hist_header <= hist_header_p2;
    end
  end

  always @(posedge clk) begin
    hist_pt_p2      <= word_data_p1;
    hist_quality_p2 <= word_quality_p1;
    hist_bin_p2     <= word_bin_p1;
    in_hist_pt      <= hist_pt_p2;
    in_hist_quality <= hist_quality_p2;
  end

  // ---------------------------------------------------------------------------
  // Word and lane
  // ---------------------------------------------------------------------------
  // The word is b / 5 and the lane b mod 5, by long division with two
  // quotient bits per step. The remainder stays below 5 between steps.
  function [VTX_LANE_WIDTH+1:0] lane_step;
    input [VTX_LANE_WIDTH-1:0] remainder;
    input [1:0] next_bits;
    reg [VTX_LANE_WIDTH+1:0] value;
    // The new remainder is below 5, so only its three low bits are kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [VTX_LANE_WIDTH+1:0] rest;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      value = {remainder, next_bits};
      if (value >= 5'd15) begin
        rest      = value - 5'd15;
        lane_step = {2'd3, rest[VTX_LANE_WIDTH-1:0]};
      end else if (value >= 5'd10) begin
        rest      = value - 5'd10;
        lane_step = {2'd2, rest[VTX_LANE_WIDTH-1:0]};
      end else if (value >= 5'd5) begin
        rest      = value - 5'd5;
        lane_step = {2'd1, rest[VTX_LANE_WIDTH-1:0]};
      end else begin
        rest      = value;
        lane_step = value;
      end
    end
  endfunction

  function [VTX_BIN_WIDTH+VTX_LANE_WIDTH-1:0] bin_split;
    input [VTX_BIN_WIDTH-1:0] bin;
    reg [VTX_LANE_WIDTH-1:0] remainder;
    reg [VTX_BIN_WIDTH-1:0] quotient;
    integer position;
    begin
      remainder = {VTX_LANE_WIDTH{1'b0}};
      for (position = VTX_BIN_WIDTH - 2; position >= 0; position = position - 2) begin
        {quotient[position+:2], remainder} = lane_step(remainder, bin[position+:2]);
      end
      bin_split = {quotient, remainder};
    end
  endfunction

  generate
    for (link = 0; link < TRACK_LINKS; link = link + 1) begin : g_word
      wire [ VTX_BIN_WIDTH-1:0] quotient;
      wire [VTX_LANE_WIDTH-1:0] remainder;

      assign {quotient, remainder} = bin_split(hist_bin_p2[link*VTX_BIN_WIDTH+:VTX_BIN_WIDTH]);

      // The quotient of an eight-bit bin is below 52, so its upper bits are zero
      wire unused_bits = &{1'b0, quotient[VTX_BIN_WIDTH-1:VTX_HIST_ADDRESS_WIDTH]};

      always @(posedge clk) begin
        in_hist_word[link*VTX_HIST_ADDRESS_WIDTH+:VTX_HIST_ADDRESS_WIDTH] <=
            quotient[VTX_HIST_ADDRESS_WIDTH-1:0];
        in_hist_lane[link*VTX_LANE_WIDTH+:VTX_LANE_WIDTH] <= remainder;
      end
    end
  endgenerate

endmodule
