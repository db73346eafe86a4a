// =============================================================================
// fu_jet_cluster_jets.v
// Jet pT and constituent accumulators, MHT jet select
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_cluster_jets #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire clk,
    input wire rst_n,

    input wire [LANE_CHOICE_WIDTH-1:0] lane_choice,
    input wire [    LANE_PT_WIDTH-1:0] lane_pt,

    input wire                            jets_clear,
    input wire                            jets_select,
    input wire [JET_SEED_INDEX_WIDTH-1:0] jets_select_index,
    input wire [JET_SEED_INDEX_WIDTH-1:0] jets_count,
    input wire [      SEED_ETA_WIDTH-1:0] jets_eta,
    input wire [      SEED_PHI_WIDTH-1:0] jets_phi,
    input wire [        JET_PT_WIDTH-1:0] jets_ht_pt_min,
    input wire [       JET_ETA_WIDTH-1:0] jets_ht_eta_max,

    output wire [     JET_PT_BUS_WIDTH-1:0] jets_pt,
    output wire [            JET_SEEDS-1:0] jets_saturated,
    output wire [CONSTITUENT_BUS_WIDTH-1:0] jets_constituents,

    output reg                     jets_mht_valid,
    output reg [ JET_PT_WIDTH-1:0] jets_mht_pt,
    output reg [JET_PHI_WIDTH-1:0] jets_mht_phi
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = JET_CLUSTER_LANES;
  localparam LANE_CHOICE_WIDTH = LANES * JET_SEEDS;
  localparam LANE_PT_WIDTH = LANES * JET_PT_WIDTH;
  localparam SEED_ETA_WIDTH = JET_SEEDS * JET_ETA_WIDTH;
  localparam SEED_PHI_WIDTH = JET_SEEDS * JET_PHI_WIDTH;
  localparam JET_PT_BUS_WIDTH = JET_SEEDS * JET_PT_WIDTH;
  // Up to LANES candidates join a jet in one cycle.
  localparam SUM_WIDTH = JET_PT_WIDTH + $clog2(LANES + 1);
  localparam CONSTITUENT_BUS_WIDTH = JET_SEEDS * JET_CONSTITUENT_WIDTH;
  localparam [JET_PT_WIDTH-1:0] PT_MAXIMUM = JET_SUM_MAXIMUM;

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  // pT only grows, so a 16-bit sum with a sticky carry gives the saturated
  // jet pT and the SATURATE finding of the exact sum.
  genvar jet;
  generate
    for (jet = 0; jet < JET_SEEDS; jet = jet + 1) begin : g_jet
      reg     [         JET_PT_WIDTH-1:0] sum;
      reg                                 overflow;
      reg     [JET_CONSTITUENT_WIDTH-1:0] constituents;
      reg     [            SUM_WIDTH-1:0] sum_next;
      reg     [JET_CONSTITUENT_WIDTH-1:0] constituents_next;
      integer                             lane_index;

      always @(*) begin
        sum_next          = {{(SUM_WIDTH - JET_PT_WIDTH) {1'b0}}, sum};
        constituents_next = constituents;
        for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
          sum_next = sum_next + ({SUM_WIDTH{lane_choice[lane_index*JET_SEEDS+jet]}}
                               & {{(SUM_WIDTH - JET_PT_WIDTH) {1'b0}},
                                  lane_pt[lane_index*JET_PT_WIDTH+:JET_PT_WIDTH]});
          constituents_next = constituents_next
                            + {{(JET_CONSTITUENT_WIDTH - 1) {1'b0}}, lane_choice[lane_index*JET_SEEDS+jet]};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sum          <= {JET_PT_WIDTH{1'b0}};
          overflow     <= 1'b0;
          constituents <= {JET_CONSTITUENT_WIDTH{1'b0}};
        end else if (jets_clear) begin
          sum          <= {JET_PT_WIDTH{1'b0}};
          overflow     <= 1'b0;
          constituents <= {JET_CONSTITUENT_WIDTH{1'b0}};
        end else begin
          sum          <= sum_next[JET_PT_WIDTH-1:0];
          overflow     <= overflow | (|sum_next[SUM_WIDTH-1:JET_PT_WIDTH]);
          constituents <= constituents_next;
        end
      end

      assign jets_pt[jet*JET_PT_WIDTH+:JET_PT_WIDTH] = overflow ? PT_MAXIMUM : sum;
      assign jets_saturated[jet] = overflow;
      assign jets_constituents[jet*JET_CONSTITUENT_WIDTH+:JET_CONSTITUENT_WIDTH] = constituents;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // MHT jet select
  // ---------------------------------------------------------------------------
  // One jet a cycle in seed order. A jet outside the HT cuts, or beyond the
  // seed count, goes to lane 0 as an empty slot.
  reg     [ JET_PT_WIDTH-1:0] selected_pt;
  reg     [JET_ETA_WIDTH-1:0] selected_eta;
  reg     [JET_PHI_WIDTH-1:0] selected_phi;
  integer                     jet_index;

  always @(*) begin
    selected_pt  = {JET_PT_WIDTH{1'b0}};
    selected_eta = {JET_ETA_WIDTH{1'b0}};
    selected_phi = {JET_PHI_WIDTH{1'b0}};
    for (jet_index = 0; jet_index < JET_SEEDS; jet_index = jet_index + 1) begin
      if (jets_select_index == jet_index[JET_SEED_INDEX_WIDTH-1:0]) begin
        selected_pt  = jets_pt[jet_index*JET_PT_WIDTH+:JET_PT_WIDTH];
        selected_eta = jets_eta[jet_index*JET_ETA_WIDTH+:JET_ETA_WIDTH];
        selected_phi = jets_phi[jet_index*JET_PHI_WIDTH+:JET_PHI_WIDTH];
      end
    end
  end

  // |eta_g| of -2,048 is 2,048, which the 12-bit unsigned magnitude holds.
  wire [JET_ETA_WIDTH-1:0] selected_eta_magnitude = selected_eta[JET_ETA_WIDTH-1] ? -selected_eta : selected_eta;

  always @(*) begin
    jets_mht_valid = jets_select & (jets_select_index < jets_count) & (selected_pt >= jets_ht_pt_min)
                   & (selected_eta_magnitude <= jets_ht_eta_max);
    jets_mht_pt = selected_pt;
    jets_mht_phi = selected_phi;
  end

endmodule
