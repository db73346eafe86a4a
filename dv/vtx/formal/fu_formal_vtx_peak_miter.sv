// =============================================================================
// fu_formal_vtx_peak_miter.sv
// Miter of fu_vtx_peak against a changed copy
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_formal_vtx_peak_miter #(
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   merge_group_valid,
    input wire                                   merge_group_first,
    input wire                                   merge_group_last,
    input wire [ VTX_LANES*VTX_GLOBAL_WIDTH-1:0] merge_group_bins,
    input wire [         VTX_EVENT_ID_WIDTH-1:0] merge_event_id,
    input wire [             VTX_FLAG_WIDTH-1:0] merge_flags,
    input wire [           VTX_WINDOW_WIDTH-1:0] merge_window,
    input wire [              VTX_SUM_WIDTH-1:0] merge_vertex_min_sum,
    input wire [OUTPUT_LINKS*VTX_MODE_WIDTH-1:0] merge_output_mode
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MODE_BUS_WIDTH = OUTPUT_LINKS * VTX_MODE_WIDTH;
  localparam WINDOW_BINS_WIDTH = VTX_WINDOW_MAXIMUM * VTX_GLOBAL_WIDTH;
  localparam POSITION_WIDTH = VTX_POSITION_WIDTH + 4;
  localparam [POSITION_WIDTH-1:0] FIRST_ABSENT_BIN = VTX_BINS;
  localparam PHASE_WIDTH = 6;
  localparam [PHASE_WIDTH-1:0] ZONE_PHASE_FIRST = (VTX_BINS - VTX_WINDOW_MAXIMUM + 1) / VTX_LANES + 1;
  localparam [PHASE_WIDTH-1:0] ZONE_PHASE_LAST = (VTX_BINS + VTX_WINDOW_MAXIMUM) / VTX_LANES + 1;

  // ---------------------------------------------------------------------------
  // Units side by side
  // ---------------------------------------------------------------------------
  // The configuration of the job file takes u_gold from the library of the
  // unchanged file and u_gate from the library of the changed one.
  wire                          gold_done;
  wire [                   1:0] gold_valid;
  wire [VTX_POSITION_WIDTH-1:0] gold_position0;
  wire [VTX_POSITION_WIDTH-1:0] gold_position1;
  wire [     VTX_SUM_WIDTH-1:0] gold_sum0;
  wire [     VTX_SUM_WIDTH-1:0] gold_sum1;
  wire [ WINDOW_BINS_WIDTH-1:0] gold_bins0;
  wire [ WINDOW_BINS_WIDTH-1:0] gold_bins1;
  wire [VTX_EVENT_ID_WIDTH-1:0] gold_event_id;
  wire [    VTX_FLAG_WIDTH-1:0] gold_flags;
  wire [  VTX_WINDOW_WIDTH-1:0] gold_window;
  wire [    MODE_BUS_WIDTH-1:0] gold_output_mode;

  wire                          gate_done;
  wire [                   1:0] gate_valid;
  wire [VTX_POSITION_WIDTH-1:0] gate_position0;
  wire [VTX_POSITION_WIDTH-1:0] gate_position1;
  wire [     VTX_SUM_WIDTH-1:0] gate_sum0;
  wire [     VTX_SUM_WIDTH-1:0] gate_sum1;
  wire [ WINDOW_BINS_WIDTH-1:0] gate_bins0;
  wire [ WINDOW_BINS_WIDTH-1:0] gate_bins1;
  wire [VTX_EVENT_ID_WIDTH-1:0] gate_event_id;
  wire [    VTX_FLAG_WIDTH-1:0] gate_flags;
  wire [  VTX_WINDOW_WIDTH-1:0] gate_window;
  wire [    MODE_BUS_WIDTH-1:0] gate_output_mode;

  fu_vtx_peak #(
      .OUTPUT_LINKS(OUTPUT_LINKS)
  ) u_gold (
      .clk                 (clk),
      .rst_n               (rst_n),
      .merge_group_valid   (merge_group_valid),
      .merge_group_first   (merge_group_first),
      .merge_group_last    (merge_group_last),
      .merge_group_bins    (merge_group_bins),
      .merge_event_id      (merge_event_id),
      .merge_flags         (merge_flags),
      .merge_window        (merge_window),
      .merge_vertex_min_sum(merge_vertex_min_sum),
      .merge_output_mode   (merge_output_mode),
      .peak_done           (gold_done),
      .peak_valid          (gold_valid),
      .peak_position0      (gold_position0),
      .peak_position1      (gold_position1),
      .peak_sum0           (gold_sum0),
      .peak_sum1           (gold_sum1),
      .peak_bins0          (gold_bins0),
      .peak_bins1          (gold_bins1),
      .peak_event_id       (gold_event_id),
      .peak_flags          (gold_flags),
      .peak_window         (gold_window),
      .peak_output_mode    (gold_output_mode)
  );

  fu_vtx_peak #(
      .OUTPUT_LINKS(OUTPUT_LINKS)
  ) u_gate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .merge_group_valid   (merge_group_valid),
      .merge_group_first   (merge_group_first),
      .merge_group_last    (merge_group_last),
      .merge_group_bins    (merge_group_bins),
      .merge_event_id      (merge_event_id),
      .merge_flags         (merge_flags),
      .merge_window        (merge_window),
      .merge_vertex_min_sum(merge_vertex_min_sum),
      .merge_output_mode   (merge_output_mode),
      .peak_done           (gate_done),
      .peak_valid          (gate_valid),
      .peak_position0      (gate_position0),
      .peak_position1      (gate_position1),
      .peak_sum0           (gate_sum0),
      .peak_sum1           (gate_sum1),
      .peak_bins0          (gate_bins0),
      .peak_bins1          (gate_bins1),
      .peak_event_id       (gate_event_id),
      .peak_flags          (gate_flags),
      .peak_window         (gate_window),
      .peak_output_mode    (gate_output_mode)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // WINDOW is at most 4, because the register refuses more, and every bin
  // that the unit places at position 256 or above is zero. In the schedule
  // these are bins 256 to 259 of the last group (a_tail_bins_zero of the peak
  // checker). With free framing a group past the last lies at 260 or above.
  wire [POSITION_WIDTH-1:0] group_base = u_gold.phase * VTX_LANES;

  always @(*) begin
    assume (merge_window <= VTX_WINDOW_MAXIMUM);
  end

  genvar lane;
  genvar offset;
  generate
    for (lane = 0; lane < VTX_LANES; lane = lane + 1) begin : g_absent
      localparam [POSITION_WIDTH-1:0] LANE_OFFSET = lane;

      always @(*) begin
        if (merge_group_valid && (group_base + LANE_OFFSET >= FIRST_ABSENT_BIN)) begin
          assume (merge_group_bins[lane*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH] == {VTX_GLOBAL_WIDTH{1'b0}});
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  // The registers without reset hold unrelated values in the two copies until
  // they are first loaded. started marks a group start at any edge, and
  // start_age counts the edges since the first one. loaded marks a result
  // load, and age counts the first edges. The phases of the last three
  // cycles give the positions of the groups and sums in the pipeline.
  reg                   started = 1'b0;
  reg [            2:0] start_age = 3'd0;
  reg                   loaded = 1'b0;
  reg [            2:0] age = 3'd0;
  reg [PHASE_WIDTH-1:0] phase_d1;
  reg [PHASE_WIDTH-1:0] phase_d2;
  reg [PHASE_WIDTH-1:0] phase_d3;

  always @(posedge clk) begin
    if (merge_group_valid && merge_group_first) begin
      started <= 1'b1;
    end
    if (started && (start_age != 3'd7)) begin
      start_age <= start_age + 3'd1;
    end
    if (gold_done) begin
      loaded <= 1'b1;
    end
    if (age != 3'd7) begin
      age <= age + 3'd1;
    end
    phase_d1 <= u_gold.phase;
    phase_d2 <= phase_d1;
    phase_d3 <= phase_d2;
  end

  // Sums formed in the zone phases cover positions 253 to 260, where the
  // change may alter a sum for some WINDOW of 1 to 4.
  wire zone_d1 = (phase_d1 >= ZONE_PHASE_FIRST) && (phase_d1 <= ZONE_PHASE_LAST);
  wire zone_d2 = (phase_d2 >= ZONE_PHASE_FIRST) && (phase_d2 <= ZONE_PHASE_LAST);
  wire zone_d3 = (phase_d3 >= ZONE_PHASE_FIRST) && (phase_d3 <= ZONE_PHASE_LAST);
  wire [POSITION_WIDTH-1:0] position_d1 = phase_d1 * VTX_LANES;
  wire [POSITION_WIDTH-1:0] position_d2 = phase_d2 * VTX_LANES;
  wire [POSITION_WIDTH-1:0] position_d3 = phase_d3 * VTX_LANES;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  wire outputs_equal = (gold_position0 == gate_position0) && (gold_position1 == gate_position1)
                     && (gold_sum0 == gate_sum0) && (gold_sum1 == gate_sum1)
                     && (gold_bins0 == gate_bins0) && (gold_bins1 == gate_bins1)
                     && (gold_event_id == gate_event_id) && (gold_flags == gate_flags)
                     && (gold_window == gate_window) && (gold_output_mode == gate_output_mode);

  always @(*) begin
    if (!first_cycle) begin
      a_done_equal : assert (gold_done == gate_done);
      a_valid_equal : assert (gold_valid == gate_valid);
      if (loaded || gold_done) begin
        a_outputs_equal : assert (outputs_equal);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  // Every register of the two copies is equal once it has been loaded,
  // except the window sums and the rises formed from them, which may differ
  // at the positions 253 to 260 and are equal elsewhere. The left test is
  // equal everywhere. No bin in the pipeline lies at 256 or above.
  wire phase_equal = (u_gold.phase_active == u_gate.phase_active)
                   && (u_gold.phase_count == u_gate.phase_count);
  wire event_equal = (u_gold.event_id == u_gate.event_id) && (u_gold.event_flags == u_gate.event_flags)
                   && (u_gold.event_window == u_gate.event_window)
                   && (u_gold.event_threshold == u_gate.event_threshold)
                   && (u_gold.event_output_mode == u_gate.event_output_mode);
  wire top_sum_equal = (u_gold.top_sum0 == u_gate.top_sum0) && (u_gold.top_sum1 == u_gate.top_sum1);
  wire top0_equal = (u_gold.top_position0 == u_gate.top_position0)
                  && (u_gold.top_bins0 == u_gate.top_bins0);
  wire top1_equal = (u_gold.top_position1 == u_gate.top_position1)
                  && (u_gold.top_bins1 == u_gate.top_bins1);

  always @(*) begin
    if (!first_cycle) begin
      a_phase_equal : assert (phase_equal);
      a_top_sum_equal : assert (top_sum_equal);
      if (!started) begin
        a_idle_before_start : assert (!u_gold.phase_active && (u_gold.phase_count == 0));
      end
      if (started) begin
        a_event_equal : assert (event_equal);
        a_event_window : assert (u_gold.event_window <= VTX_WINDOW_MAXIMUM);
      end
      if (u_gold.top_sum0 != {VTX_SUM_WIDTH{1'b0}}) begin
        a_top0_equal : assert (top0_equal);
      end
      if (u_gold.top_sum1 != {VTX_SUM_WIDTH{1'b0}}) begin
        a_top1_equal : assert (top1_equal);
      end
      if (age >= 3'd1) begin
        a_bins_s1_equal : assert (u_gold.bins_s1 == u_gate.bins_s1);
        if (!zone_d1) begin
          a_sums_s1_equal : assert (u_gold.sums_s1 == u_gate.sums_s1);
        end
      end
      if (age >= 3'd2) begin
        a_bins_s2_equal : assert (u_gold.bins_s2 == u_gate.bins_s2);
        if (!zone_d2) begin
          a_sums_s2_equal : assert (u_gold.sums_s2 == u_gate.sums_s2);
        end
      end
      if (age >= 3'd3) begin
        a_bins_s3_equal : assert (u_gold.bins_s3 == u_gate.bins_s3);
      end
      if ((age >= 3'd4) && (start_age >= 3'd2)) begin
        a_left_pass_equal : assert (u_gold.left_pass_s3 == u_gate.left_pass_s3);
      end
    end
  end

  generate
    for (lane = 0; lane < VTX_LANES; lane = lane + 1) begin : g_pipeline
      localparam [POSITION_WIDTH-1:0] LANE_OFFSET = lane;
      wire [VTX_GLOBAL_WIDTH-1:0] bin_s1 = u_gold.bins_s1[lane*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH];
      wire [VTX_GLOBAL_WIDTH-1:0] bin_s2 = u_gold.bins_s2[lane*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH];
      wire [VTX_GLOBAL_WIDTH-1:0] bin_s3 = u_gold.bins_s3[lane*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH];

      always @(*) begin
        if (!first_cycle) begin
          if ((age >= 3'd1) && (position_d1 + LANE_OFFSET >= FIRST_ABSENT_BIN)) begin
            a_bin_s1_absent : assert (bin_s1 == {VTX_GLOBAL_WIDTH{1'b0}});
          end
          if ((age >= 3'd2) && (position_d2 + LANE_OFFSET >= FIRST_ABSENT_BIN)) begin
            a_bin_s2_absent : assert (bin_s2 == {VTX_GLOBAL_WIDTH{1'b0}});
          end
          if ((age >= 3'd3) && (position_d3 + LANE_OFFSET >= FIRST_ABSENT_BIN)) begin
            a_bin_s3_absent : assert (bin_s3 == {VTX_GLOBAL_WIDTH{1'b0}});
          end
        end
      end
    end

    for (lane = 1; lane < VTX_LANES; lane = lane + 1) begin : g_rise
      for (offset = 0; offset < lane; offset = offset + 1) begin : g_distance
        wire gold_rise = u_gold.g_left[lane].g_distance[offset].g_same_group.rise_s3;
        wire gate_rise = u_gate.g_left[lane].g_distance[offset].g_same_group.rise_s3;

        always @(*) begin
          if (!first_cycle && (age >= 3'd4) && !zone_d2 && !zone_d3) begin
            a_rise_equal : assert (gold_rise == gate_rise);
          end
        end
      end
    end
  endgenerate

endmodule

