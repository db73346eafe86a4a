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
  localparam GROUP_POSITION_WIDTH = VTX_POSITION_WIDTH + 1;
  localparam POSITION_PAD = VTX_POSITION_WIDTH - VTX_LANE_WIDTH;
  localparam PHASE_WIDTH = 6;

  `include "fu_vtx_phase.vh"

  localparam [VTX_LANES-1:0] ONE_LANE = 1;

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
  // Ripple-carry arithmetic
  // ---------------------------------------------------------------------------
  // Sum comparison as the carry chain of a - b, one majority gate per bit.
  // Synthesis maps a comparison operator to a larger parallel-prefix
  // circuit, and these paths have time to spare. With tie set it gives
  // a >= b, otherwise a > b.
  function sum_above;
    input [VTX_SUM_WIDTH-1:0] left;
    input [VTX_SUM_WIDTH-1:0] right;
    input tie;
    integer bit_index;
    begin
      sum_above = tie;
      for (bit_index = 0; bit_index < VTX_SUM_WIDTH; bit_index = bit_index + 1) begin
        sum_above = (left[bit_index] & ~right[bit_index])
                  | (left[bit_index] & sum_above)
                  | (~right[bit_index] & sum_above);
      end
    end
  endfunction

  // Ripple-carry sum, the smallest adder, for paths with time to spare
  function [VTX_SUM_WIDTH-1:0] sum_add;
    input [VTX_SUM_WIDTH-1:0] left;
    input [VTX_SUM_WIDTH-1:0] right;
    integer bit_index;
    reg carry;
    begin
      carry = 1'b0;
      for (bit_index = 0; bit_index < VTX_SUM_WIDTH; bit_index = bit_index + 1) begin
        sum_add[bit_index] = left[bit_index] ^ right[bit_index] ^ carry;
        carry = (left[bit_index] & right[bit_index]) | (left[bit_index] & carry)
              | (right[bit_index] & carry);
      end
    end
  endfunction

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

  // Neighbouring bins are added in pairs that the lanes share. A window adds
  // the pair or the single bin at p to the pair, the single bin or zero at
  // p + 2, as W selects, so a W above 4 sums four bins.
  wire [(SOURCE_BINS-1)*VTX_SUM_WIDTH-1:0] pair_sum;

  generate
    for (offset = 0; offset < SOURCE_BINS - 1; offset = offset + 1) begin : g_pair
      wire [VTX_SUM_WIDTH-1:0] low_bin = {
        2'b00, sum_source[offset*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH]
      };
      wire [VTX_SUM_WIDTH-1:0] high_bin = {
        2'b00, sum_source[(offset+1)*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH]
      };
      assign pair_sum[offset*VTX_SUM_WIDTH+:VTX_SUM_WIDTH] = sum_add(low_bin, high_bin);
    end
  endgenerate

  // S(q) is zero for q outside 0 to 256 - W. Group 0 is preceded by the
  // zero group -1, and the windows above 256 - W are forced to zero, not
  // summed over bins 256 to 259.
  generate
    for (lane = 0; lane < VTX_LANES; lane = lane + 1) begin : g_sum
      localparam [GROUP_POSITION_WIDTH-1:0] LANE_OFFSET = lane;
      wire [GROUP_POSITION_WIDTH-1:0] position = sum_base + LANE_OFFSET;
      wire in_range = (phase != {PHASE_WIDTH{1'b0}}) & (position <= sum_limit);
      wire [VTX_SUM_WIDTH-1:0] bin0 = {2'b00, sum_source[lane*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH]};
      wire [VTX_SUM_WIDTH-1:0] bin2 = {
        2'b00, sum_source[(lane+2)*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH]
      };
      wire [VTX_SUM_WIDTH-1:0] pair0 = pair_sum[lane*VTX_SUM_WIDTH+:VTX_SUM_WIDTH];
      wire [VTX_SUM_WIDTH-1:0] pair2 = pair_sum[(lane+2)*VTX_SUM_WIDTH+:VTX_SUM_WIDTH];
      wire [VTX_SUM_WIDTH-1:0] low_half = window_use[1] ? pair0 : (bin0 & {VTX_SUM_WIDTH{window_use[0]}});
      wire [VTX_SUM_WIDTH-1:0] high_half = window_use[3] ? pair2 : (bin2 & {VTX_SUM_WIDTH{window_use[2]}});
      wire [VTX_SUM_WIDTH-1:0] total = sum_add(low_half, high_half);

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
  // One comparison S(b) > S(b - d) gives the left test of b at distance d
  // and, inverted, the right test of b - d at distance d. A rise whose lower
  // position lies in the same group is used by the right test one cycle on,
  // so only those rises are registered.
  wire [SOURCE_SUMS*VTX_SUM_WIDTH-1:0] left_source = {sums_s1, sums_s2[SUMS_WIDTH-1:VTX_SUM_WIDTH]};
  wire [VTX_LANES-1:0] left_pass;
  reg [VTX_LANES-1:0] left_pass_s3;

  generate
    for (lane = 0; lane < VTX_LANES; lane = lane + 1) begin : g_left
      wire [VTX_SUM_WIDTH-1:0] centre = left_source[(lane+VTX_LANES-1)*VTX_SUM_WIDTH+:VTX_SUM_WIDTH];
      wire [VTX_WINDOW_MAXIMUM-1:0] rise;
      wire [VTX_WINDOW_MAXIMUM-1:0] above;
      for (offset = 0; offset < VTX_WINDOW_MAXIMUM; offset = offset + 1) begin : g_distance
        wire [VTX_SUM_WIDTH-1:0] neighbour =
            left_source[(lane+VTX_LANES-offset-2)*VTX_SUM_WIDTH+:VTX_SUM_WIDTH];
        assign rise[offset]  = sum_above(centre, neighbour, 1'b0);
        assign above[offset] = ~window_use[offset] | rise[offset];

        if (lane > offset) begin : g_same_group
          reg rise_s3;

          always @(posedge clk) begin
            rise_s3 <= rise[offset];
          end
        end
      end
      assign left_pass[lane] = (&above) & sum_above(centre, event_threshold, 1'b1);
    end
  endgenerate

  always @(posedge clk) begin
    left_pass_s3 <= left_pass;
  end

  // ---------------------------------------------------------------------------
  // Peak test, right neighbours
  // ---------------------------------------------------------------------------
  wire [VTX_LANES-1:0] peak;

  generate
    for (lane = 0; lane < VTX_LANES; lane = lane + 1) begin : g_right
      wire [VTX_WINDOW_MAXIMUM-1:0] not_below;
      for (offset = 0; offset < VTX_WINDOW_MAXIMUM; offset = offset + 1) begin : g_distance
        localparam NEIGHBOUR = lane + offset + 1;
        wire neighbour_rise;

        if (NEIGHBOUR < VTX_LANES) begin : g_same_group
          assign neighbour_rise = g_left[NEIGHBOUR].g_distance[offset].g_same_group.rise_s3;
        end else begin : g_next_group
          assign neighbour_rise = g_left[NEIGHBOUR-VTX_LANES].rise[offset];
        end
        assign not_below[offset] = ~window_use[offset] | ~neighbour_rise;
      end
      assign peak[lane] = left_pass_s3[lane] & (&not_below);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Group ranking
  // ---------------------------------------------------------------------------
  // Entry a beats entry b on a higher sum, or on an equal sum at a lower
  // position. The registered rises of the group are the comparisons of all
  // ten pairs of its positions, so the ranking needs no comparator. The best
  // entry is the peak that no peak beats, the second the one that exactly
  // one peak beats.
  wire [VTX_LANES*VTX_LANES-1:0] beats;

  genvar winner;
  genvar loser;
  generate
    for (winner = 0; winner < VTX_LANES; winner = winner + 1) begin : g_self
      assign beats[winner*VTX_LANES+winner] = 1'b0;
    end

    for (winner = 0; winner < VTX_LANES; winner = winner + 1) begin : g_pair_first
      for (loser = winner + 1; loser < VTX_LANES; loser = loser + 1) begin : g_pair_second
        wire lower_holds = ~g_left[loser].g_distance[loser-winner-1].g_same_group.rise_s3;

        assign beats[winner*VTX_LANES+loser] = peak[winner] & lower_holds;
        assign beats[loser*VTX_LANES+winner] = peak[loser] & ~lower_holds;
      end
    end
  endgenerate

  wire [VTX_LANES-1:0] first_select;
  wire [VTX_LANES-1:0] second_select;

  generate
    for (loser = 0; loser < VTX_LANES; loser = loser + 1) begin : g_place
      wire [VTX_LANES-1:0] beaten_by;
      wire [VTX_LANES-1:0] below_one;
      for (winner = 0; winner < VTX_LANES; winner = winner + 1) begin : g_column
        localparam [VTX_LANES-1:0] OTHERS = ~(ONE_LANE << winner);
        assign beaten_by[winner] = beats[winner*VTX_LANES+loser];
        assign below_one[winner] = beaten_by[winner] & ~|(beaten_by & OTHERS);
      end
      assign first_select[loser]  = peak[loser] & ~|beaten_by;
      assign second_select[loser] = peak[loser] & |below_one;
    end
  endgenerate

  // A group without a peak gives sum zero, the mark of an empty entry.
  reg  [               VTX_SUM_WIDTH-1:0] group_sum0;
  reg  [               VTX_SUM_WIDTH-1:0] group_sum1;
  reg  [              VTX_LANE_WIDTH-1:0] group_lane0;
  reg  [              VTX_LANE_WIDTH-1:0] group_lane1;
  reg  [           WINDOW_BINS_WIDTH-1:0] group_bins0;
  reg  [           WINDOW_BINS_WIDTH-1:0] group_bins1;
  wire [SOURCE_BINS*VTX_GLOBAL_WIDTH-1:0] window_source = {bins_s2[REACH_BINS_WIDTH-1:0], bins_s3};

  always @(*) begin : p_group_select
    integer entry;
    group_sum0  = {VTX_SUM_WIDTH{1'b0}};
    group_sum1  = {VTX_SUM_WIDTH{1'b0}};
    group_lane0 = {VTX_LANE_WIDTH{1'b0}};
    group_lane1 = {VTX_LANE_WIDTH{1'b0}};
    group_bins0 = {WINDOW_BINS_WIDTH{1'b0}};
    group_bins1 = {WINDOW_BINS_WIDTH{1'b0}};
    for (entry = 0; entry < VTX_LANES; entry = entry + 1) begin
      group_sum0 = group_sum0
                 | (sums_s2[entry*VTX_SUM_WIDTH+:VTX_SUM_WIDTH] & {VTX_SUM_WIDTH{first_select[entry]}});
      group_sum1 = group_sum1
                 | (sums_s2[entry*VTX_SUM_WIDTH+:VTX_SUM_WIDTH] & {VTX_SUM_WIDTH{second_select[entry]}});
      group_lane0 = group_lane0 | (entry[VTX_LANE_WIDTH-1:0] & {VTX_LANE_WIDTH{first_select[entry]}});
      group_lane1 = group_lane1 | (entry[VTX_LANE_WIDTH-1:0] & {VTX_LANE_WIDTH{second_select[entry]}});
      group_bins0 = group_bins0
                  | (window_source[entry*VTX_GLOBAL_WIDTH+:WINDOW_BINS_WIDTH]
                     & {WINDOW_BINS_WIDTH{first_select[entry]}});
      group_bins1 = group_bins1
                  | (window_source[entry*VTX_GLOBAL_WIDTH+:WINDOW_BINS_WIDTH]
                     & {WINDOW_BINS_WIDTH{second_select[entry]}});
    end
  end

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
  wire [VTX_POSITION_WIDTH-1:0] group_position0 = update_base + {{POSITION_PAD{1'b0}}, group_lane0};
  wire [VTX_POSITION_WIDTH-1:0] group_position1 = update_base + {{POSITION_PAD{1'b0}}, group_lane1};

  // The running entries lie below every position of the group and are in
  // order, so three comparisons merge them with the group's best two. A
  // running first that loses first place is second when its sum is at least
  // the group's second. Sum zero never beats a peak, so an empty entry needs
  // no valid bit here.
  wire keep_first = sum_above(top_sum0, group_sum0, 1'b1);
  wire keep_second = sum_above(top_sum1, group_sum0, 1'b1);
  wire first_over_second = sum_above(top_sum0, group_sum1, 1'b1);

  reg [VTX_SUM_WIDTH-1:0] next_sum0;
  reg [VTX_SUM_WIDTH-1:0] next_sum1;
  reg [VTX_POSITION_WIDTH-1:0] next_position0;
  reg [VTX_POSITION_WIDTH-1:0] next_position1;
  reg [WINDOW_BINS_WIDTH-1:0] next_bins0;
  reg [WINDOW_BINS_WIDTH-1:0] next_bins1;

  always @(*) begin
    if (keep_first) begin
      next_sum0      = top_sum0;
      next_position0 = top_position0;
      next_bins0     = top_bins0;
    end else begin
      next_sum0      = group_sum0;
      next_position0 = group_position0;
      next_bins0     = group_bins0;
    end
    if (keep_first & keep_second) begin
      next_sum1      = top_sum1;
      next_position1 = top_position1;
      next_bins1     = top_bins1;
    end else if (keep_first) begin
      next_sum1      = group_sum0;
      next_position1 = group_position0;
      next_bins1     = group_bins0;
    end else if (first_over_second) begin
      next_sum1      = top_sum0;
      next_position1 = top_position0;
      next_bins1     = top_bins0;
    end else begin
      next_sum1      = group_sum1;
      next_position1 = group_position1;
      next_bins1     = group_bins1;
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
