// =============================================================================
// fu_vtx_peak_checker.sv
// Bound assertions for the vertex peak search
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_peak_checker #(
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    input wire                                           clk,
    input wire                                           rst_n,
    input wire                                           merge_group_valid,
    input wire                                           merge_group_first,
    input wire                                           merge_group_last,
    input wire [         VTX_LANES*VTX_GLOBAL_WIDTH-1:0] merge_group_bins,
    input wire [                 VTX_EVENT_ID_WIDTH-1:0] merge_event_id,
    input wire [                     VTX_FLAG_WIDTH-1:0] merge_flags,
    input wire [                   VTX_WINDOW_WIDTH-1:0] merge_window,
    input wire [                      VTX_SUM_WIDTH-1:0] merge_vertex_min_sum,
    input wire [        OUTPUT_LINKS*VTX_MODE_WIDTH-1:0] merge_output_mode,
    input wire                                           peak_done,
    input wire [                                    1:0] peak_valid,
    input wire [                 VTX_POSITION_WIDTH-1:0] peak_position0,
    input wire [                 VTX_POSITION_WIDTH-1:0] peak_position1,
    input wire [                      VTX_SUM_WIDTH-1:0] peak_sum0,
    input wire [                      VTX_SUM_WIDTH-1:0] peak_sum1,
    input wire [VTX_WINDOW_MAXIMUM*VTX_GLOBAL_WIDTH-1:0] peak_bins0,
    input wire [VTX_WINDOW_MAXIMUM*VTX_GLOBAL_WIDTH-1:0] peak_bins1,
    input wire [                 VTX_EVENT_ID_WIDTH-1:0] peak_event_id,
    input wire [                     VTX_FLAG_WIDTH-1:0] peak_flags,
    input wire [                   VTX_WINDOW_WIDTH-1:0] peak_window,
    input wire [        OUTPUT_LINKS*VTX_MODE_WIDTH-1:0] peak_output_mode,
    input wire [                      VTX_SUM_WIDTH-1:0] top_sum0,
    input wire [                      VTX_SUM_WIDTH-1:0] top_sum1,
    input wire [                 VTX_POSITION_WIDTH-1:0] top_position0,
    input wire [                 VTX_POSITION_WIDTH-1:0] top_position1,
    input wire                                           update_enable
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MODE_BUS_WIDTH = OUTPUT_LINKS * VTX_MODE_WIDTH;
  localparam WINDOW_BINS_WIDTH = VTX_WINDOW_MAXIMUM * VTX_GLOBAL_WIDTH;
  localparam HISTOGRAM_BINS = VTX_HIST_WORDS * VTX_LANES;
  localparam DONE_DELAY = VTX_PEAK_DONE_OFFSET - VTX_MERGE_GROUP_OFFSET;
  localparam LAST_UPDATE_DELAY = VTX_HIST_WORDS + 2;

  // ---------------------------------------------------------------------------
  // Group framing from the merge
  // ---------------------------------------------------------------------------
  integer group_count;
  integer start_age;
  reg     inside_event;
  reg     started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_count  <= 0;
      start_age    <= 0;
      inside_event <= 1'b0;
      started      <= 1'b0;
    end else begin
      start_age <= (merge_group_valid && merge_group_first) ? 1 : start_age + 1;
      if (merge_group_valid && merge_group_first) begin
        started <= 1'b1;
      end
      if (merge_group_valid) begin
        group_count  <= merge_group_first ? 1 : group_count + 1;
        inside_event <= !merge_group_last;
      end
    end
  end

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_group_valid && !inside_event |-> merge_group_first);

  a_first_only_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_group_valid && inside_event |-> !merge_group_first);

  a_groups_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) inside_event |-> merge_group_valid);

  a_last_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_group_valid |-> merge_group_last == ((merge_group_first ? 0 : group_count) == VTX_HIST_WORDS - 1));

  // Bins 256 to 259 of the last group are zero.
  a_tail_bins_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_group_valid && merge_group_last
      |-> merge_group_bins[VTX_LANES*VTX_GLOBAL_WIDTH-1:(VTX_BINS-VTX_LANES*(VTX_HIST_WORDS-1))*VTX_GLOBAL_WIDTH] == '0);

  a_event_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_group_valid && merge_group_first && started |-> start_age >= VTX_EVENT_INTERVAL);

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  a_done_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      peak_done == (started && start_age == DONE_DELAY));

  a_update_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_enable |-> started && start_age >= 3 && start_age <= LAST_UPDATE_DELAY);

  a_results_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !peak_done |-> $stable(
      peak_valid
  ) && $stable(
      peak_position0
  ) && $stable(
      peak_position1
  ) && $stable(
      peak_sum0
  ) && $stable(
      peak_sum1
  ) && $stable(
      peak_bins0
  ) && $stable(
      peak_bins1
  ) && $stable(
      peak_event_id
  ) && $stable(
      peak_flags
  ) && $stable(
      peak_window
  ) && $stable(
      peak_output_mode
  ));

  // ---------------------------------------------------------------------------
  // Running top two
  // ---------------------------------------------------------------------------
  a_running_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      top_sum1 != 0 |-> top_sum0 > top_sum1 || (top_sum0 == top_sum1 && top_position0 < top_position1));

  a_running_never_drops :
  assert property (@(posedge clk) disable iff (!rst_n) update_enable |=> top_sum0 >= $past(
      top_sum0
  ) && top_sum1 >= $past(
      top_sum1
  ));

  // ---------------------------------------------------------------------------
  // Results against the received histogram
  // ---------------------------------------------------------------------------
  localparam RANK_WIDTH = 1 + VTX_SUM_WIDTH + VTX_POSITION_WIDTH;

  reg [VTX_GLOBAL_WIDTH-1:0] histogram[0:HISTOGRAM_BINS-1];
  reg [VTX_EVENT_ID_WIDTH-1:0] captured_event_id;
  reg [VTX_FLAG_WIDTH-1:0] captured_flags;
  reg [VTX_WINDOW_WIDTH-1:0] captured_window;
  reg [VTX_SUM_WIDTH-1:0] captured_threshold;
  reg [MODE_BUS_WIDTH-1:0] captured_output_mode;

  wire [31:0] group_index = merge_group_first ? 0 : group_count;

  genvar lane;
  generate
    for (lane = 0; lane < VTX_LANES; lane = lane + 1) begin : g_capture
      always @(posedge clk) begin
        if (merge_group_valid && group_index < VTX_HIST_WORDS) begin
          histogram[group_index*VTX_LANES+lane] <= merge_group_bins[lane*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (merge_group_valid && merge_group_first) begin
      captured_event_id    <= merge_event_id;
      captured_flags       <= merge_flags;
      captured_window      <= merge_window;
      captured_threshold   <= (merge_vertex_min_sum == 0) ? 1 : merge_vertex_min_sum;
      captured_output_mode <= merge_output_mode;
    end
  end

  function automatic integer window_sum(input integer position, input integer width);
    integer offset;
    begin
      window_sum = 0;
      if (position >= 0 && position <= VTX_BINS - width) begin
        for (offset = 0; offset < width; offset = offset + 1) begin
          window_sum = window_sum + int'(histogram[position+offset]);
        end
      end
    end
  endfunction

  function automatic bit is_peak(input integer position, input integer width,
                                 input integer threshold);
    integer distance;
    integer centre;
    begin
      centre  = window_sum(position, width);
      is_peak = centre >= threshold;
      for (distance = 1; distance <= width; distance = distance + 1) begin
        if (window_sum(position - distance, width) >= centre) is_peak = 1'b0;
        if (window_sum(position + distance, width) > centre) is_peak = 1'b0;
      end
    end
  endfunction

  // Valid bit, sum and position of the peak of the given rank
  function automatic [RANK_WIDTH-1:0] ranked_peak(input bit rank);
    integer width;
    integer position;
    integer candidate;
    integer sum       [0:1];
    integer place     [0:1];
    begin
      width = int'(captured_window);
      sum[0] = 0;
      sum[1] = 0;
      place[0] = 0;
      place[1] = 0;
      for (position = 0; position <= VTX_BINS - width; position = position + 1) begin
        if (is_peak(position, width, int'(captured_threshold))) begin
          candidate = window_sum(position, width);
          if (candidate > sum[0]) begin
            sum[1]   = sum[0];
            place[1] = place[0];
            sum[0]   = candidate;
            place[0] = position;
          end else if (candidate > sum[1]) begin
            sum[1]   = candidate;
            place[1] = position;
          end
        end
      end
      ranked_peak = {
        sum[rank] != 0, sum[rank][VTX_SUM_WIDTH-1:0], place[rank][VTX_POSITION_WIDTH-1:0]
      };
    end
  endfunction

  function automatic [WINDOW_BINS_WIDTH-1:0] window_bins(input [RANK_WIDTH-1:0] ranked);
    integer offset;
    integer position;
    begin
      window_bins = '0;
      position = int'(ranked[VTX_POSITION_WIDTH-1:0]);
      for (offset = 0; offset < int'(captured_window); offset = offset + 1) begin
        if (ranked[RANK_WIDTH-1]) begin
          window_bins[offset*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH] = histogram[position+offset];
        end
      end
    end
  endfunction

  wire check_results = peak_done && started;
  wire [VTX_FLAG_WIDTH-1:0] no_vertex_flag = {{(VTX_FLAG_WIDTH - 1) {1'b0}}, ~peak_valid[0]} << VTX_FLAG_NO_VERTEX;

  a_vertex0_is_best_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_results |-> {peak_valid[0], peak_sum0, peak_position0} == ranked_peak(
      1'b0
  ));

  a_vertex1_is_next_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_results |-> {peak_valid[1], peak_sum1, peak_position1} == ranked_peak(
      1'b1
  ));

  a_bins0_of_window :
  assert property (@(posedge clk) disable iff (!rst_n) check_results |-> peak_bins0 == window_bins(
      ranked_peak(1'b0)
  ));

  a_bins1_of_window :
  assert property (@(posedge clk) disable iff (!rst_n) check_results |-> peak_bins1 == window_bins(
      ranked_peak(1'b1)
  ));

  a_descriptor_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_results |-> peak_event_id == captured_event_id && peak_window == captured_window
                        && peak_output_mode == captured_output_mode);

  a_no_vertex_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_results |-> peak_flags == (captured_flags | no_vertex_flag));

endmodule

bind fu_vtx_peak fu_vtx_peak_checker #(.OUTPUT_LINKS(OUTPUT_LINKS)) u_checker (.*);
