// =============================================================================
// fu_esum_tracker.v
// Lowest-ranked neutral tracker and list masks
// =============================================================================
`include "fu_defaults.vh"

module fu_esum_tracker #(
    parameter NEUTRALS        = `FU_HADRONIC + `FU_EM,
    parameter KEEP_LIMIT      = 2 * `FU_PAIR_UNITS,
    parameter REFERENCE_LIMIT = 30
) (
    input wire clk,
    input wire rst_n,

    input wire        tracker_clear,
    input wire        tracker_insert,
    input wire        tracker_overlap,
    input wire [15:0] tracker_pt,
    input wire [ 5:0] tracker_position,

    input  wire [         5:0] tracker_count,
    output wire [NEUTRALS-1:0] tracker_keep,
    output wire [NEUTRALS-1:0] tracker_reference
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // References are drawn from the kept neutrals, so the reference list is the
  // shorter of the two. The entries cover the most neutrals either list drops.
  localparam LIST_LIMIT = (REFERENCE_LIMIT < KEEP_LIMIT) ? REFERENCE_LIMIT : KEEP_LIMIT;
  localparam MOST_DROPS = (NEUTRALS > LIST_LIMIT) ? NEUTRALS - LIST_LIMIT : 0;
  localparam DEPTH = (MOST_DROPS > 0) ? MOST_DROPS : 1;
  localparam DROP_WIDTH = $clog2(DEPTH + 1);
  localparam [CLUSTER_INDEX_WIDTH:0] KEEP_COUNT = KEEP_LIMIT[CLUSTER_INDEX_WIDTH:0];
  localparam [CLUSTER_INDEX_WIDTH:0] LIST_COUNT = LIST_LIMIT[CLUSTER_INDEX_WIDTH:0];

  // ---------------------------------------------------------------------------
  // Entries, lowest rank first
  // ---------------------------------------------------------------------------
  reg     [              DEPTH-1:0] entry_valid;
  reg     [              DEPTH-1:0] entry_overlap;
  reg     [           PT_WIDTH-1:0] entry_pt      [0:DEPTH-1];
  reg     [CLUSTER_INDEX_WIDTH-1:0] entry_position[0:DEPTH-1];

  // A new neutral always has the highest position so far, so it ranks below
  // an entry of the same ownership and equal pT.
  reg     [              DEPTH-1:0] below;
  integer                           rank_slot;
  integer                           valid_slot;
  integer                           data_slot;

  always @(*) begin
    for (rank_slot = 0; rank_slot < DEPTH; rank_slot = rank_slot + 1) begin
      below[rank_slot] = ~entry_valid[rank_slot]
                  | (tracker_overlap & ~entry_overlap[rank_slot])
                  | ((tracker_overlap == entry_overlap[rank_slot]) & (tracker_pt <= entry_pt[rank_slot]));
    end
  end

  // ---------------------------------------------------------------------------
  // Shift insert
  // ---------------------------------------------------------------------------
  reg [DEPTH-1:0] inserted_valid;

  always @(*) begin
    inserted_valid = entry_valid;
    for (valid_slot = 0; valid_slot < DEPTH; valid_slot = valid_slot + 1) begin
      if (below[valid_slot] && ((valid_slot == 0) || !below[valid_slot-1])) begin
        inserted_valid[valid_slot] = 1'b1;
      end else if (below[valid_slot]) begin
        inserted_valid[valid_slot] = entry_valid[valid_slot-1];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {DEPTH{1'b0}};
    end else if (tracker_clear) begin
      entry_valid <= {DEPTH{1'b0}};
    end else if (tracker_insert) begin
      entry_valid <= inserted_valid;
    end
  end

  always @(posedge clk) begin
    if (tracker_insert) begin
      for (data_slot = 0; data_slot < DEPTH; data_slot = data_slot + 1) begin
        if (below[data_slot] && ((data_slot == 0) || !below[data_slot-1])) begin
          entry_overlap[data_slot]  <= tracker_overlap;
          entry_pt[data_slot]       <= tracker_pt;
          entry_position[data_slot] <= tracker_position;
        end else if (below[data_slot]) begin
          entry_overlap[data_slot]  <= entry_overlap[data_slot-1];
          entry_pt[data_slot]       <= entry_pt[data_slot-1];
          entry_position[data_slot] <= entry_position[data_slot-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Masks
  // ---------------------------------------------------------------------------
  wire [CLUSTER_INDEX_WIDTH:0] keep_excess = {1'b0, tracker_count} - KEEP_COUNT;
  wire [CLUSTER_INDEX_WIDTH:0] reference_excess = {1'b0, tracker_count} - LIST_COUNT;
  wire [DROP_WIDTH-1:0] keep_drops = keep_excess[CLUSTER_INDEX_WIDTH] ? {DROP_WIDTH{1'b0}}
                                                                      : keep_excess[DROP_WIDTH-1:0];
  wire [DROP_WIDTH-1:0] reference_drops = reference_excess[CLUSTER_INDEX_WIDTH]
                                        ? {DROP_WIDTH{1'b0}}
                                        : reference_excess[DROP_WIDTH-1:0];

  reg [NEUTRALS-1:0] listed;
  reg [NEUTRALS-1:0] keep_removed;
  reg [NEUTRALS-1:0] reference_removed;
  integer position;
  integer mask_slot;

  always @(*) begin
    listed            = {NEUTRALS{1'b0}};
    keep_removed      = {NEUTRALS{1'b0}};
    reference_removed = {NEUTRALS{1'b0}};
    for (position = 0; position < NEUTRALS; position = position + 1) begin
      listed[position] = (position < tracker_count);
      for (mask_slot = 0; mask_slot < DEPTH; mask_slot = mask_slot + 1) begin
        if (entry_valid[mask_slot] && (entry_position[mask_slot] == position[CLUSTER_INDEX_WIDTH-1:0])) begin
          if (mask_slot < keep_drops) begin
            keep_removed[position] = 1'b1;
          end
          if (mask_slot < reference_drops) begin
            reference_removed[position] = 1'b1;
          end
        end
      end
    end
  end

  assign tracker_keep      = listed & ~keep_removed;
  assign tracker_reference = listed & ~reference_removed;

endmodule
