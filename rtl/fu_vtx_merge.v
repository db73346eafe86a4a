// =============================================================================
// fu_vtx_merge.v
// Lockstep readout and sum of the partial histograms
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_merge #(
    parameter TRACK_LINKS  = `FU_VTX_TRACK_LINKS,
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    input wire clk,
    input wire rst_n,

    input wire                            in_close,
    input wire                            in_close_bank,
    input wire [  VTX_EVENT_ID_WIDTH-1:0] in_close_event_id,
    input wire [VTX_FRONT_FLAG_WIDTH-1:0] in_close_flags,
    input wire [    VTX_WINDOW_WIDTH-1:0] in_close_window,
    input wire [       VTX_SUM_WIDTH-1:0] in_close_vertex_min_sum,
    input wire [      MODE_BUS_WIDTH-1:0] in_close_output_mode,

    input wire [TRACK_LINKS*VTX_HIST_WORD_WIDTH-1:0] hist_read_data,
    input wire [          TRACK_LINKS*VTX_BANKS-1:0] hist_saturate,

    output reg                              merge_read_enable,
    output reg [VTX_HIST_ADDRESS_WIDTH-1:0] merge_read_word,
    output reg                              merge_read_bank,

    output reg                           merge_group_valid,
    output reg                           merge_group_first,
    output reg                           merge_group_last,
    output wire [        BINS_WIDTH-1:0] merge_group_bins,
    output reg  [VTX_EVENT_ID_WIDTH-1:0] merge_event_id,
    output reg  [    VTX_FLAG_WIDTH-1:0] merge_flags,
    output reg  [  VTX_WINDOW_WIDTH-1:0] merge_window,
    output reg  [     VTX_SUM_WIDTH-1:0] merge_vertex_min_sum,
    output reg  [    MODE_BUS_WIDTH-1:0] merge_output_mode
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MODE_BUS_WIDTH = OUTPUT_LINKS * VTX_MODE_WIDTH;
  localparam BINS_WIDTH = VTX_LANES * VTX_GLOBAL_WIDTH;
  localparam PHASE_WIDTH = $clog2(VTX_MERGE_GROUP_OFFSET - VTX_CLOSE_OFFSET + VTX_HIST_WORDS);
  localparam TREE_LATENCY = VTX_MERGE_GROUP_OFFSET - VTX_MERGE_READ_OFFSET - 1;

  `include "fu_vtx_phase.vh"

  localparam [PHASE_WIDTH-1:0] READ_FIRST = phase_value(VTX_MERGE_READ_OFFSET - VTX_CLOSE_OFFSET);
  localparam [PHASE_WIDTH-1:0] READ_LAST = phase_value(
      VTX_MERGE_READ_OFFSET - VTX_CLOSE_OFFSET + VTX_HIST_WORDS - 1
  );
  localparam [PHASE_WIDTH-1:0] GROUP_FIRST = phase_value(VTX_MERGE_GROUP_OFFSET - VTX_CLOSE_OFFSET);
  localparam [PHASE_WIDTH-1:0] GROUP_LAST = phase_value(
      VTX_MERGE_GROUP_OFFSET - VTX_CLOSE_OFFSET + VTX_HIST_WORDS - 1
  );

  // ---------------------------------------------------------------------------
  // Event phase
  // ---------------------------------------------------------------------------
  // merge_phase is the number of cycles since in_close. The outputs below are
  // registered from the phase of the next cycle.
  reg merge_busy;
  reg [PHASE_WIDTH-1:0] merge_phase;

  wire merge_busy_next = in_close | (merge_busy & (merge_phase != GROUP_LAST));
  wire [PHASE_WIDTH-1:0] merge_phase_next = in_close ? {{(PHASE_WIDTH - 1) {1'b0}}, 1'b1}
                                                     : merge_phase + 1'b1;

  wire read_next = merge_busy_next & (merge_phase_next >= READ_FIRST)
                 & (merge_phase_next <= READ_LAST);
  wire group_next = merge_busy_next & (merge_phase_next >= GROUP_FIRST)
                  & (merge_phase_next <= GROUP_LAST);
  wire group_first_next = merge_busy_next & (merge_phase_next == GROUP_FIRST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_busy  <= 1'b0;
      merge_phase <= {PHASE_WIDTH{1'b0}};
    end else if (merge_busy_next) begin
      merge_busy  <= 1'b1;
      merge_phase <= merge_phase_next;
    end else begin
      merge_busy  <= 1'b0;
      merge_phase <= {PHASE_WIDTH{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  wire [PHASE_WIDTH-1:0] read_word_next = merge_phase_next - READ_FIRST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_read_enable <= 1'b0;
      merge_read_word   <= {VTX_HIST_ADDRESS_WIDTH{1'b0}};
      merge_read_bank   <= 1'b0;
    end else begin
      merge_read_enable <= read_next;
      if (read_next) begin
        merge_read_word <= read_word_next[VTX_HIST_ADDRESS_WIDTH-1:0];
      end
      if (in_close) begin
        merge_read_bank <= in_close_bank;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adder trees
  // ---------------------------------------------------------------------------
  genvar lane;
  genvar link;
  generate
    for (lane = 0; lane < VTX_LANES; lane = lane + 1) begin : g_lane
      wire [TRACK_LINKS*VTX_PARTIAL_WIDTH-1:0] lane_addends;

      for (link = 0; link < TRACK_LINKS; link = link + 1) begin : g_link
        assign lane_addends[link*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH] =
            hist_read_data[link*VTX_HIST_WORD_WIDTH+lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH];
      end

      fu_vtx_merge_tree #(
          .INPUTS      (TRACK_LINKS),
          .INPUT_WIDTH (VTX_PARTIAL_WIDTH),
          .OUTPUT_WIDTH(VTX_GLOBAL_WIDTH),
          .LATENCY     (TREE_LATENCY)
      ) u_tree (
          .clk         (clk),
          .tree_addends(lane_addends),
          .tree_sum    (merge_group_bins[lane*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Group strobes
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_group_valid <= 1'b0;
      merge_group_first <= 1'b0;
      merge_group_last  <= 1'b0;
    end else begin
      merge_group_valid <= group_next;
      merge_group_first <= group_first_next;
      merge_group_last  <= merge_busy_next & (merge_phase_next == GROUP_LAST);
    end
  end

  // ---------------------------------------------------------------------------
  // Event descriptor
  // ---------------------------------------------------------------------------
  // The close descriptor holds until the next in_close, at least 63 cycles
  // on, so it is taken straight from fu_vtx_in with group 0. The bank's
  // saturation flags are final by then because its last write landed with
  // the edge ending C+4.
  reg     [   TRACK_LINKS-1:0] saturate_bank;
  reg     [VTX_FLAG_WIDTH-1:0] flags_next;
  integer                      link_index;

  always @(*) begin
    for (link_index = 0; link_index < TRACK_LINKS; link_index = link_index + 1) begin
      saturate_bank[link_index] = merge_read_bank ? hist_saturate[link_index*VTX_BANKS+1]
                                                  : hist_saturate[link_index*VTX_BANKS];
    end
  end

  always @(*) begin
    flags_next                           = {VTX_FLAG_WIDTH{1'b0}};
    flags_next[VTX_FRONT_FLAG_WIDTH-1:0] = in_close_flags;
    flags_next[VTX_FLAG_HIST_SATURATE]   = |saturate_bank;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_event_id       <= {VTX_EVENT_ID_WIDTH{1'b0}};
      merge_flags          <= {VTX_FLAG_WIDTH{1'b0}};
      merge_window         <= {VTX_WINDOW_WIDTH{1'b0}};
      merge_vertex_min_sum <= {VTX_SUM_WIDTH{1'b0}};
      merge_output_mode    <= {MODE_BUS_WIDTH{1'b0}};
    end else if (group_first_next) begin
      merge_event_id       <= in_close_event_id;
      merge_flags          <= flags_next;
      merge_window         <= in_close_window;
      merge_vertex_min_sum <= in_close_vertex_min_sum;
      merge_output_mode    <= in_close_output_mode;
    end
  end

endmodule
