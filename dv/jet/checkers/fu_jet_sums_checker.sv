// =============================================================================
// fu_jet_sums_checker.sv
// Bound assertions for the jet order and sums
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_sums_checker #(
    parameter REGIONS = `FU_JET_REGIONS
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             cluster_done,
    input wire [       JET_DESC_WIDTH-1:0] cluster_descriptor,
    input wire [ JET_SEED_INDEX_WIDTH-1:0] cluster_jet_count,
    input wire [         PT_BUS_WIDTH-1:0] cluster_jet_pt,
    input wire [        ETA_BUS_WIDTH-1:0] cluster_jet_eta,
    input wire [        PHI_BUS_WIDTH-1:0] cluster_jet_phi,
    input wire [CONSTITUENT_BUS_WIDTH-1:0] cluster_jet_constituents,
    input wire [         JET_PT_WIDTH-1:0] cluster_scalar_sum,
    input wire                             sums_done,
    input wire [       JET_DESC_WIDTH-1:0] sums_descriptor,
    input wire [ JET_SEED_INDEX_WIDTH-1:0] sums_jet_count,
    input wire [         PT_BUS_WIDTH-1:0] sums_jet_pt,
    input wire [        ETA_BUS_WIDTH-1:0] sums_jet_eta,
    input wire [        PHI_BUS_WIDTH-1:0] sums_jet_phi,
    input wire [CONSTITUENT_BUS_WIDTH-1:0] sums_jet_constituents,
    input wire [       SEED_BUS_WIDTH-1:0] sums_jet_seed,
    input wire [         JET_PT_WIDTH-1:0] sums_met,
    input wire [        JET_PHI_WIDTH-1:0] sums_met_phi,
    input wire [         JET_PT_WIDTH-1:0] sums_scalar_sum,
    input wire [         JET_PT_WIDTH-1:0] sums_mht,
    input wire [        JET_PHI_WIDTH-1:0] sums_mht_phi,
    input wire [         JET_PT_WIDTH-1:0] sums_ht,
    input wire                             cordic_start,
    input wire                             cordic_busy,
    input wire                             cordic_done
);

  localparam KEPT = `FU_JET_KEPT;

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PT_BUS_WIDTH = JET_SEEDS * JET_PT_WIDTH;
  localparam ETA_BUS_WIDTH = JET_SEEDS * JET_ETA_WIDTH;
  localparam PHI_BUS_WIDTH = JET_SEEDS * JET_PHI_WIDTH;
  localparam CONSTITUENT_BUS_WIDTH = JET_SEEDS * JET_CONSTITUENT_WIDTH;
  localparam SEED_BUS_WIDTH = JET_SEEDS * JET_SEED_INDEX_WIDTH;
  localparam DONE_DELAY = JET_SUMS_DONE_OFFSET - JET_CLUSTER_DONE_OFFSET;
  localparam SATURATE_BIT = JET_DESC_FLAGS_LSB + JET_FLAG_SATURATE;

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  // The results are valid from sums_done until the next cluster_done.
  integer cluster_age;
  reg     cluster_seen;
  reg     results_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_age   <= 0;
      cluster_seen  <= 1'b0;
      results_valid <= 1'b0;
    end else begin
      cluster_age <= cluster_done ? 1 : cluster_age + 1;
      if (cluster_done) begin
        cluster_seen <= 1'b1;
      end
      if (sums_done) begin
        results_valid <= 1'b1;
      end else if (cluster_done) begin
        results_valid <= 1'b0;
      end
    end
  end

  a_done_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_done == (cluster_seen && cluster_age == DONE_DELAY));

  a_cluster_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      cluster_done && cluster_seen |-> cluster_age >= JET_EVENT_INTERVAL);

  a_results_hold :
  assert property (@(posedge clk) disable iff (!rst_n) results_valid && !cluster_done |-> $stable(
      sums_descriptor
  ) && $stable(
      sums_jet_count
  ) && $stable(
      sums_jet_pt
  ) && $stable(
      sums_jet_eta
  ) && $stable(
      sums_jet_phi
  ) && $stable(
      sums_jet_constituents
  ) && $stable(
      sums_jet_seed
  ) && $stable(
      sums_met
  ) && $stable(
      sums_met_phi
  ) && $stable(
      sums_scalar_sum
  ) && $stable(
      sums_mht
  ) && $stable(
      sums_mht_phi
  ) && $stable(
      sums_ht
  ));

  // ---------------------------------------------------------------------------
  // CORDIC engine
  // ---------------------------------------------------------------------------
  a_cordic_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cordic_start |-> !cordic_busy);

  a_cordic_starts :
  assert property (@(posedge clk) disable iff (!rst_n) cordic_start |-> cluster_done || cluster_seen);

  // MHT is taken from the engine in its done cycle, the load step
  a_mht_in_done_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) sums_done |-> $past(cordic_done));

  // ---------------------------------------------------------------------------
  // Jet order
  // ---------------------------------------------------------------------------
  function automatic [JET_PT_WIDTH-1:0] slot_pt(input integer slot);
    slot_pt = sums_jet_pt[slot*JET_PT_WIDTH+:JET_PT_WIDTH];
  endfunction

  function automatic [JET_SEED_INDEX_WIDTH-1:0] slot_seed(input integer slot);
    slot_seed = sums_jet_seed[slot*JET_SEED_INDEX_WIDTH+:JET_SEED_INDEX_WIDTH];
  endfunction

  function automatic bit slot_copies_seed(input integer slot, input integer seed);
    bit same;
    same = slot_pt(slot) == cluster_jet_pt[seed*JET_PT_WIDTH+:JET_PT_WIDTH];
    same = same && sums_jet_eta[slot*JET_ETA_WIDTH+:JET_ETA_WIDTH]
        == cluster_jet_eta[seed*JET_ETA_WIDTH+:JET_ETA_WIDTH];
    same = same && sums_jet_phi[slot*JET_PHI_WIDTH+:JET_PHI_WIDTH]
        == cluster_jet_phi[seed*JET_PHI_WIDTH+:JET_PHI_WIDTH];
    same = same && sums_jet_constituents[slot*JET_CONSTITUENT_WIDTH+:JET_CONSTITUENT_WIDTH]
        == cluster_jet_constituents[seed*JET_CONSTITUENT_WIDTH+:JET_CONSTITUENT_WIDTH];
    slot_copies_seed = same;
  endfunction

  function automatic bit slot_ahead(input integer slot);
    slot_ahead = slot_pt(slot) > slot_pt(slot + 1) ||
        (slot_pt(slot) == slot_pt(slot + 1) && slot_seed(slot) < slot_seed(slot + 1));
  endfunction

  // Slots before the jet count in descending pT, ties in seed order, each a
  // copy of its seed's jet. Strict order makes the seeds distinct.
  function automatic bit jets_sorted();
    integer slot;
    integer seed;
    jets_sorted = 1'b1;
    for (slot = 0; slot < int'(sums_jet_count); slot = slot + 1) begin
      seed = int'(slot_seed(slot));
      if (seed >= int'(sums_jet_count) || !slot_copies_seed(slot, seed)) begin
        jets_sorted = 1'b0;
      end
      if (slot + 1 < int'(sums_jet_count) && !slot_ahead(slot)) begin
        jets_sorted = 1'b0;
      end
    end
  endfunction

  function automatic bit empty_slots_zero();
    integer slot;
    empty_slots_zero = 1'b1;
    for (slot = 0; slot < JET_SEEDS; slot = slot + 1) begin
      if (slot >= int'(sums_jet_count) && (slot_pt(
              slot
          ) != '0 || slot_seed(
              slot
          ) != '0 || sums_jet_eta[slot*JET_ETA_WIDTH+:JET_ETA_WIDTH] != '0 ||
              sums_jet_phi[slot*JET_PHI_WIDTH+:JET_PHI_WIDTH] != '0 ||
              sums_jet_constituents[slot*JET_CONSTITUENT_WIDTH+:JET_CONSTITUENT_WIDTH] != '0)) begin
        empty_slots_zero = 1'b0;
      end
    end
  endfunction

  a_jets_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) sums_done |-> jets_sorted())
  else $error("fu_jet_sums %m: jets out of order or not copies of their seeds' jets");

  a_empty_slots_zero :
  assert property (@(posedge clk) disable iff (!rst_n) sums_done |-> empty_slots_zero());

  // ---------------------------------------------------------------------------
  // Scalar results
  // ---------------------------------------------------------------------------
  function automatic integer expected_ht();
    integer jet;
    integer eta;
    integer total;
    total = 0;
    for (jet = 0; jet < JET_SEEDS; jet = jet + 1) begin
      eta = int'($signed(cluster_jet_eta[jet*JET_ETA_WIDTH+:JET_ETA_WIDTH]));
      eta = (eta < 0) ? -eta : eta;
      if (jet < int'(cluster_jet_count)
          && cluster_jet_pt[jet*JET_PT_WIDTH+:JET_PT_WIDTH]
             >= cluster_descriptor[JET_DESC_HT_PT_MIN_LSB+:JET_PT_WIDTH]
          && eta <= int'(cluster_descriptor[JET_DESC_HT_ETA_MAX_LSB+:JET_ETA_WIDTH])) begin
        total = total + int'(cluster_jet_pt[jet*JET_PT_WIDTH+:JET_PT_WIDTH]);
      end
    end
    expected_ht = total;
  endfunction

  a_ht :
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_done |-> int'(sums_ht) == ((expected_ht() > JET_SUM_MAXIMUM) ? JET_SUM_MAXIMUM : expected_ht()));

  a_ht_saturate_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_done && expected_ht() > JET_SUM_MAXIMUM |-> sums_descriptor[SATURATE_BIT]);

  a_descriptor_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_done |-> (sums_descriptor | (JET_DESC_WIDTH'(1) << SATURATE_BIT))
                    == (cluster_descriptor | (JET_DESC_WIDTH'(1) << SATURATE_BIT))
                    && (!cluster_descriptor[SATURATE_BIT] || sums_descriptor[SATURATE_BIT])
                    && sums_jet_count == cluster_jet_count && sums_scalar_sum == cluster_scalar_sum);

  a_angles_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_done |-> sums_met_phi < JET_PHI_STEPS && sums_mht_phi < JET_PHI_STEPS);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_full_jets :
  cover property (@(posedge clk) disable iff (!rst_n) sums_done && sums_jet_count == JET_SEEDS);

  c_no_jets :
  cover property (@(posedge clk) disable iff (!rst_n) sums_done && sums_jet_count == '0);

  c_equal_pt :
  cover property (@(posedge clk) disable iff (!rst_n) sums_done && sums_jet_count > 1 && slot_pt(
      0
  ) == slot_pt(
      1
  ));

  c_ht_saturate :
  cover property (@(posedge clk) disable iff (!rst_n) sums_done && expected_ht() > JET_SUM_MAXIMUM);

endmodule

bind fu_jet_sums fu_jet_sums_checker #(.REGIONS(REGIONS)) u_checker (.*);
