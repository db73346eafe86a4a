// =============================================================================
// fu_vtx_peak.v
// Window sums, peak test and running top two
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_peak #(
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    input wire clk,
    input wire rst_n,

    input wire                                   merge_group_valid,
    input wire                                   merge_group_first,
    // The schedule places every group, and the bound checker holds the
    // framing, so the last-group marker is not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                                   merge_group_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ VTX_LANES*VTX_GLOBAL_WIDTH-1:0] merge_group_bins,
    input wire [         VTX_EVENT_ID_WIDTH-1:0] merge_event_id,
    input wire [             VTX_FLAG_WIDTH-1:0] merge_flags,
    input wire [           VTX_WINDOW_WIDTH-1:0] merge_window,
    input wire [              VTX_SUM_WIDTH-1:0] merge_vertex_min_sum,
    input wire [OUTPUT_LINKS*VTX_MODE_WIDTH-1:0] merge_output_mode,

    output reg                                           peak_done,
    output reg [                                    1:0] peak_valid,
    output reg [                 VTX_POSITION_WIDTH-1:0] peak_position0,
    output reg [                 VTX_POSITION_WIDTH-1:0] peak_position1,
    output reg [                      VTX_SUM_WIDTH-1:0] peak_sum0,
    output reg [                      VTX_SUM_WIDTH-1:0] peak_sum1,
    output reg [VTX_WINDOW_MAXIMUM*VTX_GLOBAL_WIDTH-1:0] peak_bins0,
    output reg [VTX_WINDOW_MAXIMUM*VTX_GLOBAL_WIDTH-1:0] peak_bins1,
    output reg [                 VTX_EVENT_ID_WIDTH-1:0] peak_event_id,
    output reg [                     VTX_FLAG_WIDTH-1:0] peak_flags,
    output reg [                   VTX_WINDOW_WIDTH-1:0] peak_window,
    output reg [        OUTPUT_LINKS*VTX_MODE_WIDTH-1:0] peak_output_mode
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MODE_BUS_WIDTH = OUTPUT_LINKS * VTX_MODE_WIDTH;
  localparam BINS_WIDTH = VTX_LANES * VTX_GLOBAL_WIDTH;
  localparam SUMS_WIDTH = VTX_LANES * VTX_SUM_WIDTH;
  localparam WINDOW_BINS_WIDTH = VTX_WINDOW_MAXIMUM * VTX_GLOBAL_WIDTH;
  localparam SOURCE_BINS = VTX_LANES + VTX_WINDOW_MAXIMUM - 1;
  localparam SOURCE_SUMS = VTX_LANES + VTX_WINDOW_MAXIMUM;
  localparam REACH_BINS_WIDTH = (VTX_WINDOW_MAXIMUM - 1) * VTX_GLOBAL_WIDTH;
  localparam REACH_SUMS_WIDTH = VTX_WINDOW_MAXIMUM * VTX_SUM_WIDTH;
  localparam GROUP_POSITION_WIDTH = VTX_POSITION_WIDTH + 1;
  localparam ENTRIES = VTX_LANES + 2;
  localparam TOP0 = VTX_LANES;
  localparam TOP1 = VTX_LANES + 1;
  localparam PHASE_WIDTH = 6;

  `include "fu_vtx_phase.vh"

  localparam [ENTRIES-1:0] ONE_ENTRY = 1;

  // Group g is on the input in phase g. Its window sums are formed in phase
  // g + 1, the left half of the peak test runs in g + 2 and the right half,
  // which needs the sums of group g + 1, runs with the top-two update in
  // g + 3. Two zero groups after the last one flush the tail.
  localparam [PHASE_WIDTH-1:0] UPDATE_PHASE_FIRST = phase_value(3);
  localparam [PHASE_WIDTH-1:0] UPDATE_PHASE_LAST = phase_value(VTX_HIST_WORDS + 2);
  localparam [PHASE_WIDTH-1:0] DONE_PHASE = phase_value(
      VTX_PEAK_DONE_OFFSET - VTX_MERGE_GROUP_OFFSET - 1
  );
  localparam [GROUP_POSITION_WIDTH-1:0] BIN_COUNT = VTX_BINS;

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  reg phase_active;
  reg [PHASE_WIDTH-1:0] phase_count;

  wire group_start = merge_group_valid & merge_group_first;
  wire [PHASE_WIDTH-1:0] phase = group_start ? {PHASE_WIDTH{1'b0}} : phase_count;
  wire update_enable = phase_active & (phase >= UPDATE_PHASE_FIRST) & (phase <= UPDATE_PHASE_LAST);
  wire done_load = phase_active & (phase == DONE_PHASE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_active <= 1'b0;
      phase_count  <= {PHASE_WIDTH{1'b0}};
    end else if (group_start) begin
      phase_active <= 1'b1;
      phase_count  <= {{(PHASE_WIDTH - 1) {1'b0}}, 1'b1};
    end else if (phase_active) begin
      phase_active <= ~done_load;
      phase_count  <= phase_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Event descriptor
  // ---------------------------------------------------------------------------
  reg [VTX_EVENT_ID_WIDTH-1:0] event_id;
  reg [VTX_FLAG_WIDTH-1:0] event_flags;
  reg [VTX_WINDOW_WIDTH-1:0] event_window;
  reg [VTX_SUM_WIDTH-1:0] event_threshold;
  reg [MODE_BUS_WIDTH-1:0] event_output_mode;

  wire minimum_zero = (merge_vertex_min_sum == {VTX_SUM_WIDTH{1'b0}});
  wire [VTX_SUM_WIDTH-1:0] merge_threshold = merge_vertex_min_sum | {{(VTX_SUM_WIDTH - 1) {1'b0}}, minimum_zero};

  always @(posedge clk) begin
    if (group_start) begin
      event_id          <= merge_event_id;
      event_flags       <= merge_flags;
      event_window      <= merge_window;
      event_threshold   <= merge_threshold;
      event_output_mode <= merge_output_mode;
    end
  end

  // Window lane i and neighbour distance i + 1 are used when W > i
  wire [VTX_WINDOW_MAXIMUM-1:0] window_use;

  genvar lane;
  genvar offset;
  generate
    for (offset = 0; offset < VTX_WINDOW_MAXIMUM; offset = offset + 1) begin : g_window_use
      assign window_use[offset] = (event_window > offset);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  reg [BINS_WIDTH-1:0] bins_s1;
  reg [BINS_WIDTH-1:0] bins_s2;
  reg [BINS_WIDTH-1:0] bins_s3;
  reg [SUMS_WIDTH-1:0] sums_s1;
  reg [SUMS_WIDTH-1:0] sums_s2;

  wire [BINS_WIDTH-1:0] group_bins = merge_group_valid ? merge_group_bins : {BINS_WIDTH{1'b0}};
  wire [SOURCE_BINS*VTX_GLOBAL_WIDTH-1:0] sum_source = {group_bins[REACH_BINS_WIDTH-1:0], bins_s1};
  wire [PHASE_WIDTH-1:0] sum_group = phase - 1'b1;
  wire [GROUP_POSITION_WIDTH-1:0] sum_base = {1'b0, sum_group, 2'b00} + {3'b000, sum_group};
  wire [GROUP_POSITION_WIDTH-1:0] window_width = {
    {(GROUP_POSITION_WIDTH - VTX_WINDOW_WIDTH) {1'b0}}, event_window
  };
  wire [GROUP_POSITION_WIDTH-1:0] sum_limit = BIN_COUNT - window_width;
  wire [SUMS_WIDTH-1:0] sums_new;

  // S(q) is zero for q outside 0 to 256 - W. Group 0 is preceded by the
  // zero group -1, and the windows above 256 - W are forced to zero, not
  // summed over bins 256 to 259.
  generate
    for (lane = 0; lane < VTX_LANES; lane = lane + 1) begin : g_sum
      localparam [GROUP_POSITION_WIDTH-1:0] LANE_OFFSET = lane;
      wire [GROUP_POSITION_WIDTH-1:0] position = sum_base + LANE_OFFSET;
      wire in_range = (phase != {PHASE_WIDTH{1'b0}}) & (position <= sum_limit);
      wire [VTX_SUM_WIDTH-1:0] total;
      wire [VTX_GLOBAL_WIDTH-1:0] bin0 = sum_source[lane*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH];
      wire [VTX_GLOBAL_WIDTH-1:0] bin1 = sum_source[(lane+1)*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH];
      wire [VTX_GLOBAL_WIDTH-1:0] bin2 = sum_source[(lane+2)*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH];
      wire [VTX_GLOBAL_WIDTH-1:0] bin3 = sum_source[(lane+3)*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH];

      assign total = {2'b00, bin0 & {VTX_GLOBAL_WIDTH{window_use[0]}}}
                   + {2'b00, bin1 & {VTX_GLOBAL_WIDTH{window_use[1]}}}
                   + {2'b00, bin2 & {VTX_GLOBAL_WIDTH{window_use[2]}}}
                   + {2'b00, bin3 & {VTX_GLOBAL_WIDTH{window_use[3]}}};
      assign sums_new[lane*VTX_SUM_WIDTH+:VTX_SUM_WIDTH] = in_range ? total : {VTX_SUM_WIDTH{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    bins_s1 <= group_bins;
    bins_s2 <= bins_s1;
    bins_s3 <= bins_s2;
    sums_s1 <= sums_new;
    sums_s2 <= sums_s1;
  end

  // ---------------------------------------------------------------------------
  // Peak test, left neighbours and minimum sum
  // ---------------------------------------------------------------------------
  wire [SOURCE_SUMS*VTX_SUM_WIDTH-1:0] left_source = {sums_s1, sums_s2[SUMS_WIDTH-1:VTX_SUM_WIDTH]};
  wire [VTX_LANES-1:0] left_pass;
  reg [VTX_LANES-1:0] left_pass_s3;

  generate
    for (lane = 0; lane < VTX_LANES; lane = lane + 1) begin : g_left
      wire [VTX_SUM_WIDTH-1:0] centre = left_source[(lane+VTX_LANES-1)*VTX_SUM_WIDTH+:VTX_SUM_WIDTH];
      wire [VTX_WINDOW_MAXIMUM-1:0] above;
      for (offset = 0; offset < VTX_WINDOW_MAXIMUM; offset = offset + 1) begin : g_distance
        wire [VTX_SUM_WIDTH-1:0] neighbour =
            left_source[(lane+VTX_LANES-offset-2)*VTX_SUM_WIDTH+:VTX_SUM_WIDTH];
        assign above[offset] = ~window_use[offset] | (centre > neighbour);
      end
      assign left_pass[lane] = (&above) & (centre >= event_threshold);
    end
  endgenerate

  always @(posedge clk) begin
    left_pass_s3 <= left_pass;
  end

  // ---------------------------------------------------------------------------
  // Peak test, right neighbours
  // ---------------------------------------------------------------------------
  wire [SOURCE_SUMS*VTX_SUM_WIDTH-1:0] right_source = {sums_s1[REACH_SUMS_WIDTH-1:0], sums_s2};
  wire [VTX_LANES-1:0] peak;

  generate
    for (lane = 0; lane < VTX_LANES; lane = lane + 1) begin : g_right
      wire [VTX_SUM_WIDTH-1:0] centre = right_source[lane*VTX_SUM_WIDTH+:VTX_SUM_WIDTH];
      wire [VTX_WINDOW_MAXIMUM-1:0] not_below;
      for (offset = 0; offset < VTX_WINDOW_MAXIMUM; offset = offset + 1) begin : g_distance
        wire [VTX_SUM_WIDTH-1:0] neighbour = right_source[(lane+offset+1)*VTX_SUM_WIDTH+:VTX_SUM_WIDTH];
        assign not_below[offset] = ~window_use[offset] | (centre >= neighbour);
      end
      assign peak[lane] = left_pass_s3[lane] & (&not_below);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Running top two
  // ---------------------------------------------------------------------------
  reg [VTX_SUM_WIDTH-1:0] top_sum0;
  reg [VTX_SUM_WIDTH-1:0] top_sum1;
  reg [VTX_POSITION_WIDTH-1:0] top_position0;
  reg [VTX_POSITION_WIDTH-1:0] top_position1;
  reg [WINDOW_BINS_WIDTH-1:0] top_bins0;
  reg [WINDOW_BINS_WIDTH-1:0] top_bins1;

  wire [PHASE_WIDTH-1:0] update_group = phase - UPDATE_PHASE_FIRST;
  wire [VTX_POSITION_WIDTH-1:0] update_base = {update_group, 2'b00} + {2'b00, update_group};
  wire [SOURCE_BINS*VTX_GLOBAL_WIDTH-1:0] window_source = {bins_s2[REACH_BINS_WIDTH-1:0], bins_s3};

  // Entries 0 to 4 are the group's positions, 5 and 6 the running top two.
  wire [ENTRIES*VTX_SUM_WIDTH-1:0] entry_sum;
  wire [ENTRIES*VTX_POSITION_WIDTH-1:0] entry_position;
  wire [ENTRIES*WINDOW_BINS_WIDTH-1:0] entry_bins;
  wire [ENTRIES-1:0] entry_valid;

  generate
    for (lane = 0; lane < VTX_LANES; lane = lane + 1) begin : g_entry
      assign entry_sum[lane*VTX_SUM_WIDTH+:VTX_SUM_WIDTH] = sums_s2[lane*VTX_SUM_WIDTH+:VTX_SUM_WIDTH];
      localparam [VTX_POSITION_WIDTH-1:0] LANE_OFFSET = lane;
      assign entry_position[lane*VTX_POSITION_WIDTH+:VTX_POSITION_WIDTH] = update_base + LANE_OFFSET;
      assign entry_bins[lane*WINDOW_BINS_WIDTH+:WINDOW_BINS_WIDTH] =
          window_source[lane*VTX_GLOBAL_WIDTH+:WINDOW_BINS_WIDTH];
      assign entry_valid[lane] = peak[lane];
    end
  endgenerate

  assign entry_sum[TOP0*VTX_SUM_WIDTH+:VTX_SUM_WIDTH] = top_sum0;
  assign entry_sum[TOP1*VTX_SUM_WIDTH+:VTX_SUM_WIDTH] = top_sum1;
  assign entry_position[TOP0*VTX_POSITION_WIDTH+:VTX_POSITION_WIDTH] = top_position0;
  assign entry_position[TOP1*VTX_POSITION_WIDTH+:VTX_POSITION_WIDTH] = top_position1;
  assign entry_bins[TOP0*WINDOW_BINS_WIDTH+:WINDOW_BINS_WIDTH] = top_bins0;
  assign entry_bins[TOP1*WINDOW_BINS_WIDTH+:WINDOW_BINS_WIDTH] = top_bins1;
  assign entry_valid[TOP0] = |top_sum0;
  assign entry_valid[TOP1] = |top_sum1;

  // Entry a beats entry b on a higher sum, or on an equal sum at a lower
  // position. The running entries lie below every position of the group,
  // and the running top two are already in order. One comparison per pair
  // decides both directions.
  wire [ENTRIES*ENTRIES-1:0] beats;

  genvar winner;
  genvar loser;
  generate
    for (winner = 0; winner < ENTRIES; winner = winner + 1) begin : g_self
      assign beats[winner*ENTRIES+winner] = 1'b0;
    end

    for (winner = 0; winner < ENTRIES; winner = winner + 1) begin : g_pair_first
      for (loser = winner + 1; loser < ENTRIES; loser = loser + 1) begin : g_pair_second
        localparam LOWER = (loser >= VTX_LANES) ? loser : winner;
        localparam HIGHER = (loser >= VTX_LANES) ? winner : loser;

        if ((winner == TOP0) && (loser == TOP1)) begin : g_running
          assign beats[TOP0*ENTRIES+TOP1] = entry_valid[TOP0];
          assign beats[TOP1*ENTRIES+TOP0] = 1'b0;
        end else begin : g_compare
          wire [VTX_SUM_WIDTH-1:0] lower_sum = entry_sum[LOWER*VTX_SUM_WIDTH+:VTX_SUM_WIDTH];
          wire [VTX_SUM_WIDTH-1:0] higher_sum = entry_sum[HIGHER*VTX_SUM_WIDTH+:VTX_SUM_WIDTH];
          wire lower_holds = (lower_sum >= higher_sum);

          assign beats[LOWER*ENTRIES+HIGHER] = entry_valid[LOWER] & lower_holds;
          assign beats[HIGHER*ENTRIES+LOWER] = entry_valid[HIGHER] & ~lower_holds;
        end
      end
    end
  endgenerate

  // First place has no valid entry above it, second place exactly one.
  wire [ENTRIES-1:0] first_select;
  wire [ENTRIES-1:0] second_select;

  generate
    for (loser = 0; loser < ENTRIES; loser = loser + 1) begin : g_place
      wire [ENTRIES-1:0] beaten_by;
      wire [ENTRIES-1:0] below_one;
      for (winner = 0; winner < ENTRIES; winner = winner + 1) begin : g_column
        assign beaten_by[winner] = beats[winner*ENTRIES+loser];
        localparam [ENTRIES-1:0] OTHERS = ~(ONE_ENTRY << winner);
        assign below_one[winner] = beaten_by[winner] & ~|(beaten_by & OTHERS);
      end
      assign first_select[loser]  = entry_valid[loser] & ~|beaten_by;
      assign second_select[loser] = entry_valid[loser] & |below_one;
    end
  endgenerate

  reg [     VTX_SUM_WIDTH-1:0] next_sum0;
  reg [     VTX_SUM_WIDTH-1:0] next_sum1;
  reg [VTX_POSITION_WIDTH-1:0] next_position0;
  reg [VTX_POSITION_WIDTH-1:0] next_position1;
  reg [ WINDOW_BINS_WIDTH-1:0] next_bins0;
  reg [ WINDOW_BINS_WIDTH-1:0] next_bins1;

  always @(*) begin : p_select
    integer entry;
    next_sum0      = {VTX_SUM_WIDTH{1'b0}};
    next_sum1      = {VTX_SUM_WIDTH{1'b0}};
    next_position0 = {VTX_POSITION_WIDTH{1'b0}};
    next_position1 = {VTX_POSITION_WIDTH{1'b0}};
    next_bins0     = {WINDOW_BINS_WIDTH{1'b0}};
    next_bins1     = {WINDOW_BINS_WIDTH{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      next_sum0 = next_sum0
                | (entry_sum[entry*VTX_SUM_WIDTH+:VTX_SUM_WIDTH] & {VTX_SUM_WIDTH{first_select[entry]}});
      next_sum1 = next_sum1
                | (entry_sum[entry*VTX_SUM_WIDTH+:VTX_SUM_WIDTH] & {VTX_SUM_WIDTH{second_select[entry]}});
      next_position0 = next_position0
                     | (entry_position[entry*VTX_POSITION_WIDTH+:VTX_POSITION_WIDTH]
                        & {VTX_POSITION_WIDTH{first_select[entry]}});
      next_position1 = next_position1
                     | (entry_position[entry*VTX_POSITION_WIDTH+:VTX_POSITION_WIDTH]
                        & {VTX_POSITION_WIDTH{second_select[entry]}});
      next_bins0 = next_bins0
                 | (entry_bins[entry*WINDOW_BINS_WIDTH+:WINDOW_BINS_WIDTH]
                    & {WINDOW_BINS_WIDTH{first_select[entry]}});
      next_bins1 = next_bins1
                 | (entry_bins[entry*WINDOW_BINS_WIDTH+:WINDOW_BINS_WIDTH]
                    & {WINDOW_BINS_WIDTH{second_select[entry]}});
    end
  end

  // A zero sum marks an empty entry, because every peak reaches a sum of 1.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_sum0 <= {VTX_SUM_WIDTH{1'b0}};
      top_sum1 <= {VTX_SUM_WIDTH{1'b0}};
    end else if (group_start) begin
      top_sum0 <= {VTX_SUM_WIDTH{1'b0}};
      top_sum1 <= {VTX_SUM_WIDTH{1'b0}};
    end else if (update_enable) begin
      top_sum0 <= next_sum0;
      top_sum1 <= next_sum1;
    end
  end

  always @(posedge clk) begin
    if (update_enable) begin
      top_position0 <= next_position0;
      top_position1 <= next_position1;
      top_bins0     <= next_bins0;
      top_bins1     <= next_bins1;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  wire [WINDOW_BINS_WIDTH-1:0] window_mask;

  generate
    for (offset = 0; offset < VTX_WINDOW_MAXIMUM; offset = offset + 1) begin : g_window_mask
      assign window_mask[offset*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH] = {VTX_GLOBAL_WIDTH{window_use[offset]}};
    end
  endgenerate

  wire valid0 = |top_sum0;
  wire valid1 = |top_sum1;
  wire [VTX_FLAG_WIDTH-1:0] no_vertex = {{(VTX_FLAG_WIDTH - 1) {1'b0}}, ~valid0} << VTX_FLAG_NO_VERTEX;
  wire [WINDOW_BINS_WIDTH-1:0] result_bins0 = top_bins0 & window_mask & {WINDOW_BINS_WIDTH{valid0}};
  wire [WINDOW_BINS_WIDTH-1:0] result_bins1 = top_bins1 & window_mask & {WINDOW_BINS_WIDTH{valid1}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_done  <= 1'b0;
      peak_valid <= 2'b00;
    end else begin
      peak_done <= done_load;
      if (done_load) begin
        peak_valid <= {valid1, valid0};
      end
    end
  end

  always @(posedge clk) begin
    if (done_load) begin
      peak_sum0        <= top_sum0;
      peak_sum1        <= top_sum1;
      peak_position0   <= top_position0 & {VTX_POSITION_WIDTH{valid0}};
      peak_position1   <= top_position1 & {VTX_POSITION_WIDTH{valid1}};
      peak_bins0       <= result_bins0;
      peak_bins1       <= result_bins1;
      peak_event_id    <= event_id;
      peak_flags       <= event_flags | no_vertex;
      peak_window      <= event_window;
      peak_output_mode <= event_output_mode;
    end
  end

endmodule
