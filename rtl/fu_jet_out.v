// =============================================================================
// fu_jet_out.v
// Result frame at fixed latency
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_out #(
    parameter REGIONS = `FU_JET_REGIONS
) (
    input wire clk,
    input wire rst_n,

    input wire                                       sums_done,
    // The frame carries the event ID, flags and kept total of the descriptor.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                 JET_DESC_WIDTH-1:0] sums_descriptor,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [           JET_SEED_INDEX_WIDTH-1:0] sums_jet_count,
    input wire [         JET_SEEDS*JET_PT_WIDTH-1:0] sums_jet_pt,
    input wire [        JET_SEEDS*JET_ETA_WIDTH-1:0] sums_jet_eta,
    input wire [        JET_SEEDS*JET_PHI_WIDTH-1:0] sums_jet_phi,
    input wire [JET_SEEDS*JET_CONSTITUENT_WIDTH-1:0] sums_jet_constituents,
    input wire [ JET_SEEDS*JET_SEED_INDEX_WIDTH-1:0] sums_jet_seed,
    input wire [                   JET_PT_WIDTH-1:0] sums_met,
    input wire [                  JET_PHI_WIDTH-1:0] sums_met_phi,
    input wire [                   JET_PT_WIDTH-1:0] sums_scalar_sum,
    input wire [                   JET_PT_WIDTH-1:0] sums_mht,
    input wire [                  JET_PHI_WIDTH-1:0] sums_mht_phi,
    input wire [                   JET_PT_WIDTH-1:0] sums_ht,

    output reg [JET_WORD_WIDTH-1:0] jet_tdata,
    output reg                      jet_tvalid,
    output reg                      jet_tlast,

    output reg                             out_event_done,
    output wire [  JET_EVENT_ID_WIDTH-1:0] out_event_id,
    output wire [      JET_FLAG_WIDTH-1:0] out_event_flags,
    output wire [JET_SEED_INDEX_WIDTH-1:0] out_event_jets,
    output wire [        JET_PT_WIDTH-1:0] out_event_met,
    output wire [       JET_PHI_WIDTH-1:0] out_event_met_phi,
    output wire [        JET_PT_WIDTH-1:0] out_event_ht
);

  // The field file sizes the stores by KEPT, which this unit does not use.
  localparam KEPT = `FU_JET_KEPT;

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DISTANCE_WIDTH = 4;
  localparam JET_FIELDS_WIDTH = JET_OUT_SEED_LSB + JET_SEED_INDEX_WIDTH;

  // The word for cycle X is chosen in cycle X - 1 by its distance from the
  // last word, which leaves LAST_DELAY cycles after sums_done.
  localparam LAST_DELAY = JET_OUT_LAST_OFFSET - JET_SUMS_DONE_OFFSET;
  localparam FIRST_DISTANCE = LAST_DELAY - 2;
  localparam [DISTANCE_WIDTH-1:0] START_DISTANCE = FIRST_DISTANCE[DISTANCE_WIDTH-1:0];
  localparam [DISTANCE_WIDTH-1:0] HEADER_AHEAD = 2;
  localparam [DISTANCE_WIDTH-1:0] FIRST_SUMS_AHEAD = 1;

  generate
    if (FIRST_DISTANCE < JET_SEEDS + 2 || FIRST_DISTANCE >= (1 << DISTANCE_WIDTH))
    begin : g_schedule_check
      fu_jet_out_window_outside_range u_schedule_check ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  reg                       frame_active;
  reg  [DISTANCE_WIDTH-1:0] word_distance;

  wire                      frame_last = frame_active && (word_distance == {DISTANCE_WIDTH{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active  <= 1'b0;
      word_distance <= {DISTANCE_WIDTH{1'b0}};
    end else if (sums_done) begin
      frame_active  <= 1'b1;
      word_distance <= START_DISTANCE;
    end else if (frame_active) begin
      frame_active  <= ~frame_last;
      word_distance <= word_distance - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Word select
  // ---------------------------------------------------------------------------
  // Distance J + 2 is the header, J + 1 and J the sums words, and a distance
  // d below J the jet of slot J - 1 - d.
  wire [DISTANCE_WIDTH-1:0] jet_count = sums_jet_count;
  wire [DISTANCE_WIDTH-1:0] header_distance = jet_count + HEADER_AHEAD;
  wire [DISTANCE_WIDTH-1:0] first_sums_distance = jet_count + FIRST_SUMS_AHEAD;

  wire select_header = frame_active && (word_distance == header_distance);
  wire select_first_sums = frame_active && (word_distance == first_sums_distance);
  wire select_second_sums = frame_active && (word_distance == jet_count);
  wire select_jet = frame_active && (word_distance < jet_count);
  wire [JET_SEED_INDEX_WIDTH-1:0] jet_slot = jet_count - word_distance - 1'b1;

  reg [JET_FIELDS_WIDTH-1:0] jet_fields;

  integer slot;

  always @(*) begin
    jet_fields = {JET_FIELDS_WIDTH{1'b0}};
    for (slot = 0; slot < JET_SEEDS; slot = slot + 1) begin
      if (jet_slot == slot[JET_SEED_INDEX_WIDTH-1:0]) begin
        jet_fields = {
          sums_jet_seed[slot*JET_SEED_INDEX_WIDTH+:JET_SEED_INDEX_WIDTH],
          sums_jet_constituents[slot*JET_CONSTITUENT_WIDTH+:JET_CONSTITUENT_WIDTH],
          sums_jet_phi[slot*JET_PHI_WIDTH+:JET_PHI_WIDTH],
          sums_jet_eta[slot*JET_ETA_WIDTH+:JET_ETA_WIDTH],
          sums_jet_pt[slot*JET_PT_WIDTH+:JET_PT_WIDTH]
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame words
  // ---------------------------------------------------------------------------
  reg [JET_WORD_WIDTH-1:0] header_word;
  reg [JET_WORD_WIDTH-1:0] first_sums_word;
  reg [JET_WORD_WIDTH-1:0] second_sums_word;
  reg [JET_WORD_WIDTH-1:0] next_word;

  always @(*) begin
    header_word = {JET_WORD_WIDTH{1'b0}};
    header_word[JET_HEADER_BIT] = 1'b1;
    header_word[JET_OUT_KEPT_LSB+:JET_KEPT_TOTAL_WIDTH]          =
        sums_descriptor[JET_DESC_KEPT_LSB+:JET_KEPT_TOTAL_WIDTH];
    header_word[JET_OUT_FLAGS_LSB+:JET_FLAG_WIDTH]               =
        sums_descriptor[JET_DESC_FLAGS_LSB+:JET_FLAG_WIDTH];
    header_word[JET_OUT_JETS_LSB+:JET_SEED_INDEX_WIDTH] = sums_jet_count;
    header_word[JET_OUT_ID_LSB+:JET_EVENT_ID_WIDTH]              =
        sums_descriptor[JET_DESC_ID_LSB+:JET_EVENT_ID_WIDTH];

    first_sums_word = {JET_WORD_WIDTH{1'b0}};
    first_sums_word[JET_OUT_MAGNITUDE_LSB+:JET_PT_WIDTH] = sums_met;
    first_sums_word[JET_OUT_ANGLE_LSB+:JET_PHI_WIDTH] = sums_met_phi;
    first_sums_word[JET_OUT_SCALAR_LSB+:JET_PT_WIDTH] = sums_scalar_sum;

    second_sums_word = {JET_WORD_WIDTH{1'b0}};
    second_sums_word[JET_OUT_MAGNITUDE_LSB+:JET_PT_WIDTH] = sums_mht;
    second_sums_word[JET_OUT_ANGLE_LSB+:JET_PHI_WIDTH] = sums_mht_phi;
    second_sums_word[JET_OUT_SCALAR_LSB+:JET_PT_WIDTH] = sums_ht;

    next_word = {JET_WORD_WIDTH{1'b0}};
    if (select_header) begin
      next_word = header_word;
    end else if (select_first_sums) begin
      next_word = first_sums_word;
    end else if (select_second_sums) begin
      next_word = second_sums_word;
    end else if (select_jet) begin
      next_word[JET_FIELDS_WIDTH-1:0] = jet_fields;
    end
  end

  wire next_valid = select_header || select_first_sums || select_second_sums || select_jet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jet_tdata      <= {JET_WORD_WIDTH{1'b0}};
      jet_tvalid     <= 1'b0;
      jet_tlast      <= 1'b0;
      out_event_done <= 1'b0;
    end else begin
      jet_tdata      <= next_word;
      jet_tvalid     <= next_valid;
      jet_tlast      <= frame_last;
      out_event_done <= frame_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Event record
  // ---------------------------------------------------------------------------
  assign out_event_id      = sums_descriptor[JET_DESC_ID_LSB+:JET_EVENT_ID_WIDTH];
  assign out_event_flags   = sums_descriptor[JET_DESC_FLAGS_LSB+:JET_FLAG_WIDTH];
  assign out_event_jets    = sums_jet_count;
  assign out_event_met     = sums_met;
  assign out_event_met_phi = sums_met_phi;
  assign out_event_ht      = sums_ht;

endmodule
