// =============================================================================
// fu_jet_cover.sv
// Test plan cover points of the jet engine
// =============================================================================
// Each labelled cover of this file is a test plan cover point, and the
// comment line above its label is its description in the coverage report.
`include "fu_jet_defaults.vh"

// One file holds the cover modules of every unit
/* verilator lint_off DECLFILENAME */

// -----------------------------------------------------------------------------
// Framing, close and error pulses
// -----------------------------------------------------------------------------
module fu_jet_in_cover #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  csr_enable,
    input wire                                  csr_enable_set,
    input wire [                   REGIONS-1:0] csr_region_enable,
    input wire [                   REGIONS-1:0] word_valid_p1,
    input wire [                   REGIONS-1:0] word_header_p1,
    input wire [                   REGIONS-1:0] frame_pending,
    input wire [REGIONS*JET_EVENT_ID_WIDTH-1:0] frame_id,
    input wire [                   REGIONS-1:0] frame_drop_p1,
    input wire [                   REGIONS-1:0] frame_take_p1,
    input wire [                   REGIONS-1:0] frame_miscount_error_p1,
    input wire [                   REGIONS-1:0] region_enable_p2,
    input wire [        JET_EVENT_ID_WIDTH-1:0] newest_id,
    input wire                                  close_accept_p1,
    input wire                                  close_reject_p1,
    input wire                                  framing_discard,
    input wire                                  in_accept,
    input wire                                  in_event_start,
    input wire                                  in_error_capacity,
    input wire                                  in_error_range,
    input wire                                  in_error_framing,
    input wire                                  in_error_order,
    input wire                                  in_error_region_flag,
    input wire                                  in_discard
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // (b - a) mod 2^16 in 1 to 32767
  function automatic logic older(input logic [JET_EVENT_ID_WIDTH-1:0] first,
                                 input logic [JET_EVENT_ID_WIDTH-1:0] second);
    logic [JET_EVENT_ID_WIDTH-1:0] difference;
    difference = second - first;
    return !difference[JET_EVENT_ID_WIDTH-1] && (first != second);
  endfunction

  // A present link newer than the tree's result, which happens only when
  // the pending IDs spread over more than half the ID space
  logic [REGIONS-1:0] newer_than_root;

  always_comb begin
    for (int link = 0; link < REGIONS; link++) begin
      newer_than_root[link] = frame_pending[link] && csr_region_enable[link] &&
          older(newest_id, frame_id[link*JET_EVENT_ID_WIDTH+:JET_EVENT_ID_WIDTH]);
    end
  end

  reg [6:0] since_accept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_accept <= 7'd127;
    end else if (in_accept) begin
      since_accept <= 7'd1;
    end else if (since_accept != 7'd127) begin
      since_accept <= since_accept + 7'd1;
    end
  end

  // Accepts 63 cycles apart
  c_accept_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) in_accept && since_accept == 7'd63);

  // Close discarded for spacing
  c_close_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) close_reject_p1);

  // Close taken, ENABLE already clear
  c_close_enable_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) close_accept_p1 && !csr_enable);

  // Disabled link's frame taken
  c_close_disabled_link :
  cover property (@(posedge clk) disable iff (!rst_n) |(frame_take_p1 & ~region_enable_p2));

  // Older pending frame discarded
  c_older_discard :
  cover property (@(posedge clk) disable iff (!rst_n) (|frame_drop_p1) && !csr_enable_set);

  // Older discard, tree order decides
  c_older_discard_tree :
  cover property (@(posedge clk) disable iff (!rst_n)
      (|frame_drop_p1) && (|newer_than_root) && !csr_enable_set);

  // Older discard due at ENABLE edge
  c_enable_older :
  cover property (@(posedge clk) disable iff (!rst_n) csr_enable_set && |frame_drop_p1);

  // Header in the ENABLE edge cycle
  c_enable_header :
  cover property (@(posedge clk) disable iff (!rst_n) csr_enable_set && |(word_valid_p1 & word_header_p1));

  // Count field mismatch at tlast
  c_miscount :
  cover property (@(posedge clk) disable iff (!rst_n) |frame_miscount_error_p1);

  // Framing discard in the start cycle
  c_framing_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) in_event_start && framing_discard);

  // CAPACITY pulse
  c_pulse_capacity :
  cover property (@(posedge clk) disable iff (!rst_n) in_error_capacity);

  // RANGE pulse
  c_pulse_range :
  cover property (@(posedge clk) disable iff (!rst_n) in_error_range);

  // FRAMING pulse
  c_pulse_framing :
  cover property (@(posedge clk) disable iff (!rst_n) in_error_framing);

  // ORDER pulse
  c_pulse_order :
  cover property (@(posedge clk) disable iff (!rst_n) in_error_order);

  // REGION_FLAG pulse
  c_pulse_region_flag :
  cover property (@(posedge clk) disable iff (!rst_n) in_error_region_flag);

  // DISCARD pulse
  c_pulse_discard :
  cover property (@(posedge clk) disable iff (!rst_n) in_discard);

endmodule

// -----------------------------------------------------------------------------
// Keeping rule and global coordinates
// -----------------------------------------------------------------------------
module fu_jet_keep_cover #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      keep_p3,
    input wire [JET_TYPE_WIDTH-1:0] type_p3,
    input wire [  JET_PT_WIDTH-1:0] pt_p3,
    input wire [     JET_TYPES-1:0] csr_type_mask,
    input wire [  JET_PT_WIDTH-1:0] csr_candidate_pt_min,
    input wire                      room,
    input wire                      selected,
    input wire                      write,
    input wire                      turned,
    input wire                      event_start,
    input wire                      carry
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [7:0] type_mask = {3'b000, csr_type_mask};

  // Candidate past the KEPT limit
  c_keep_limit :
  cover property (@(posedge clk) disable iff (!rst_n) keep_p3 && selected && !room);

  // Candidate type not in TYPE_MASK
  c_keep_type_masked :
  cover property (@(posedge clk) disable iff (!rst_n) keep_p3 && !type_mask[type_p3]);

  // Candidate below CANDIDATE_PT_MIN
  c_keep_below_pt_min :
  cover property (@(posedge clk) disable iff (!rst_n) keep_p3 && pt_p3 < csr_candidate_pt_min);

  // Global phi wrapped by a turn
  c_keep_phi_turned :
  cover property (@(posedge clk) disable iff (!rst_n) write && turned);

  // Spanning frame carried at start
  c_keep_carry :
  cover property (@(posedge clk) disable iff (!rst_n) event_start && carry);

endmodule

// -----------------------------------------------------------------------------
// Stores
// -----------------------------------------------------------------------------
module fu_jet_store_cover (
    input wire clk,
    input wire rst_n,
    input wire store_carry,
    input wire in_store_write
);

  // Spanning frame carried by a store
  c_store_carry :
  cover property (@(posedge clk) disable iff (!rst_n) store_carry);

  // Carry with a write in its cycle
  c_store_carry_write :
  cover property (@(posedge clk) disable iff (!rst_n) store_carry && in_store_write);

endmodule

// -----------------------------------------------------------------------------
// Seeds
// -----------------------------------------------------------------------------
module fu_jet_seed_cover #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            qualify_e2,
    input wire                            limit_e2,
    input wire                            room_e2,
    input wire                            covered_e2,
    input wire                            made_e3,
    input wire                            made_e4,
    input wire [           JET_SEEDS-1:0] inside_e2,
    input wire [           JET_SEEDS-1:0] seeds_before_e2,
    input wire [           JET_SEEDS-1:0] ahead_one_e2,
    input wire [           JET_SEEDS-1:0] ahead_two_e2,
    input wire                            stream_examined,
    input wire                            stream_below,
    input wire                            seed_done,
    input wire [JET_SEED_INDEX_WIDTH-1:0] seed_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [JET_SEED_INDEX_WIDTH-1:0] SEED_TOTAL = JET_SEEDS;

  wire earlier_seed = |(inside_e2 & seeds_before_e2);

  // Seed made last cycle covers next
  c_seed_in_flight_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      qualify_e2 && made_e3 && |(inside_e2 & ahead_one_e2) && !earlier_seed);

  // Seed made two cycles back covers
  c_seed_in_flight_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      qualify_e2 && made_e4 && |(inside_e2 & ahead_two_e2) && !earlier_seed);

  // Ten seeds made
  c_seed_ten :
  cover property (@(posedge clk) disable iff (!rst_n) seed_done && seed_count == SEED_TOTAL);

  // Free candidate refused, ten seeds
  c_seed_refused_full :
  cover property (@(posedge clk) disable iff (!rst_n) qualify_e2 && !room_e2 && !covered_e2);

  // SEED_LIMIT reached
  c_seed_limit :
  cover property (@(posedge clk) disable iff (!rst_n) limit_e2 && room_e2);

  // Examination stops below SEED_PT_MIN
  c_seed_stop_below :
  cover property (@(posedge clk) disable iff (!rst_n) stream_examined && stream_below);

  // Event without a seed
  c_seed_none :
  cover property (@(posedge clk) disable iff (!rst_n) seed_done && seed_count == '0);

endmodule

// -----------------------------------------------------------------------------
// Merge nodes
// -----------------------------------------------------------------------------
module fu_jet_node_cover #(
    parameter KEY_WIDTH = 16
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 left_pop,
    input wire                 left_real,
    input wire                 right_real,
    input wire [KEY_WIDTH-1:0] left_key,
    input wire [KEY_WIDTH-1:0] right_key
);

  // Merge node tie, left taken
  c_node_tie :
  cover property (@(posedge clk) disable iff (!rst_n)
      left_pop && left_real && right_real && left_key == right_key);

endmodule

// -----------------------------------------------------------------------------
// Cluster lanes
// -----------------------------------------------------------------------------
module fu_jet_lane_cover #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               candidate_s0,
    input wire [          JET_ETA_WIDTH-1:0] eta_s0,
    input wire [          JET_PHI_WIDTH-1:0] phi_s0,
    input wire [JET_SEEDS*JET_ETA_WIDTH-1:0] seed_eta,
    input wire [JET_SEEDS*JET_PHI_WIDTH-1:0] seed_phi,
    input wire [              JET_SEEDS-1:0] seed_valid,
    input wire [      JET_CONE_R2_WIDTH-1:0] cone_r2,
    input wire                               candidate_s2,
    input wire [              JET_SEEDS-1:0] inside_s2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // dR^2 of the datasheet's cone test, or -1 when a difference is 128 or more
  function automatic int distance(input logic [JET_ETA_WIDTH-1:0] candidate_eta,
                                  input logic [JET_PHI_WIDTH-1:0] candidate_phi,
                                  input logic [JET_ETA_WIDTH-1:0] seed_eta_value,
                                  input logic [JET_PHI_WIDTH-1:0] seed_phi_value);
    int eta_delta;
    int phi_delta;
    eta_delta = int'($signed(candidate_eta)) - int'($signed(seed_eta_value));
    phi_delta = int'(candidate_phi) - int'(seed_phi_value);
    if (phi_delta >= JET_PHI_HALF_TURN) phi_delta -= JET_PHI_STEPS;
    else if (phi_delta < -JET_PHI_HALF_TURN) phi_delta += JET_PHI_STEPS;
    if (eta_delta <= -JET_DELTA_LIMIT || eta_delta >= JET_DELTA_LIMIT) return -1;
    if (phi_delta <= -JET_DELTA_LIMIT || phi_delta >= JET_DELTA_LIMIT) return -1;
    return eta_delta * eta_delta + phi_delta * phi_delta;
  endfunction

  // Near across the phi wrap
  function automatic logic wrapped(input logic [JET_PHI_WIDTH-1:0] candidate_phi,
                                   input logic [JET_PHI_WIDTH-1:0] seed_phi_value);
    int phi_delta;
    phi_delta = int'(candidate_phi) - int'(seed_phi_value);
    return phi_delta > JET_PHI_STEPS - JET_DELTA_LIMIT || phi_delta < JET_DELTA_LIMIT - JET_PHI_STEPS;
  endfunction

  logic [JET_SEEDS-1:0] edge_inside_s0;
  logic [JET_SEEDS-1:0] edge_outside_s0;
  logic [JET_SEEDS-1:0] wrap_s0;
  logic [JET_SEEDS-1:0] edge_inside_s1;
  logic [JET_SEEDS-1:0] edge_outside_s1;
  logic [JET_SEEDS-1:0] wrap_s1;
  logic [JET_SEEDS-1:0] edge_inside_s2;
  logic [JET_SEEDS-1:0] edge_outside_s2;
  logic [JET_SEEDS-1:0] wrap_s2;

  always_comb begin
    for (int seed = 0; seed < JET_SEEDS; seed++) begin
      int value;
      value = distance(
        eta_s0,
        phi_s0,
        seed_eta[seed*JET_ETA_WIDTH+:JET_ETA_WIDTH],
        seed_phi[seed*JET_PHI_WIDTH+:JET_PHI_WIDTH]
      );
      edge_inside_s0[seed] = candidate_s0 && value == int'(cone_r2) - 1;
      edge_outside_s0[seed] = candidate_s0 && value == int'(cone_r2);
      wrap_s0[seed] = candidate_s0 && value >= 0 &&
          wrapped(phi_s0, seed_phi[seed*JET_PHI_WIDTH+:JET_PHI_WIDTH]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_inside_s1  <= '0;
      edge_outside_s1 <= '0;
      wrap_s1         <= '0;
      edge_inside_s2  <= '0;
      edge_outside_s2 <= '0;
      wrap_s2         <= '0;
    end else begin
      edge_inside_s1  <= edge_inside_s0;
      edge_outside_s1 <= edge_outside_s0;
      wrap_s1         <= wrap_s0;
      edge_inside_s2  <= edge_inside_s1;
      edge_outside_s2 <= edge_outside_s1;
      wrap_s2         <= wrap_s1;
    end
  end

  wire [JET_SEEDS-1:0] seeds_s2 = seed_valid & {JET_SEEDS{candidate_s2}};

  // dR^2 = CONE_R2 - 1, inside
  c_cone_edge_inside :
  cover property (@(posedge clk) disable iff (!rst_n) |(seeds_s2 & edge_inside_s2 & inside_s2));

  // dR^2 = CONE_R2, outside
  c_cone_edge_outside :
  cover property (@(posedge clk) disable iff (!rst_n) |(seeds_s2 & edge_outside_s2 & ~inside_s2));

  // Inside a cone across phi wrap
  c_cone_phi_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) |(seeds_s2 & wrap_s2 & inside_s2));

endmodule

// -----------------------------------------------------------------------------
// Jets and vector sums
// -----------------------------------------------------------------------------
module fu_jet_cluster_cover #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            load,
    input wire                            pass_capture,
    input wire [           JET_SEEDS-1:0] jets_saturated,
    input wire                            vector_scalar_saturated,
    input wire [      JET_VECTOR_WIDTH:0] met_x_clamped,
    input wire [      JET_VECTOR_WIDTH:0] met_y_clamped,
    input wire [      JET_VECTOR_WIDTH:0] mht_x_clamped,
    input wire [      JET_VECTOR_WIDTH:0] mht_y_clamped,
    input wire                            jets_mht_valid,
    input wire [JET_SEED_INDEX_WIDTH-1:0] event_jet_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [JET_SEED_INDEX_WIDTH-1:0] SEED_TOTAL = JET_SEEDS;

  // MHT jets of the event on lane 0
  reg [JET_SEED_INDEX_WIDTH-1:0] mht_jets;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mht_jets <= '0;
    end else if (pass_capture) begin
      mht_jets <= '0;
    end else if (jets_mht_valid) begin
      mht_jets <= mht_jets + 1'b1;
    end
  end

  // Jet pT saturated
  c_jet_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) load && |jets_saturated);

  // Scalar sum saturated
  c_scalar_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) load && vector_scalar_saturated);

  // MET component clamped
  c_met_clamped :
  cover property (@(posedge clk) disable iff (!rst_n)
      load && (met_x_clamped[JET_VECTOR_WIDTH] || met_y_clamped[JET_VECTOR_WIDTH]));

  // MHT component clamped
  c_mht_clamped :
  cover property (@(posedge clk) disable iff (!rst_n)
      load && (mht_x_clamped[JET_VECTOR_WIDTH] || mht_y_clamped[JET_VECTOR_WIDTH]));

  // MHT of ten jets through lane 0
  c_mht_ten_jets :
  cover property (@(posedge clk) disable iff (!rst_n)
      load && event_jet_count == SEED_TOTAL && mht_jets == SEED_TOTAL);

endmodule

// -----------------------------------------------------------------------------
// Jet order and HT
// -----------------------------------------------------------------------------
module fu_jet_sums_cover (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              load,
    input wire                              ht_saturate,
    input wire                              met_capture,
    input wire                              cordic_saturate,
    input wire                              rank_valid,
    input wire [  JET_SEED_INDEX_WIDTH-1:0] rank_jet,
    input wire [          JET_PT_WIDTH-1:0] rank_pt,
    input wire [  JET_SEED_INDEX_WIDTH-1:0] cluster_jet_count,
    input wire [JET_SEEDS*JET_PT_WIDTH-1:0] cluster_jet_pt
);

  localparam REGIONS = `FU_JET_REGIONS;
  localparam KEPT = `FU_JET_KEPT;
  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic equal_later;

  always_comb begin
    equal_later = 1'b0;
    for (int jet = 0; jet < JET_SEEDS; jet++) begin
      if (jet < int'(cluster_jet_count) && jet > int'(rank_jet)
          && cluster_jet_pt[jet*JET_PT_WIDTH+:JET_PT_WIDTH] == rank_pt) begin
        equal_later = 1'b1;
      end
    end
  end

  // Equal jet pT in the sort
  c_sort_tie :
  cover property (@(posedge clk) disable iff (!rst_n) rank_valid && equal_later);

  // HT saturated
  c_ht_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) load && ht_saturate);

  // MET magnitude saturated
  c_met_magnitude_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) met_capture && cordic_saturate);

  // MHT magnitude saturated
  c_mht_magnitude_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) load && cordic_saturate);

endmodule

// -----------------------------------------------------------------------------
// CORDIC
// -----------------------------------------------------------------------------
module fu_jet_cordic_cover (
    input wire clk,
    input wire rst_n,
    input wire iterate_finish,
    input wire vector_zero,
    input wire vector_x_negative,
    input wire vector_y_negative,
    input wire angle_wrap
);

  // X >= 0, Y >= 0, not zero
  c_cordic_quadrant_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      iterate_finish && !vector_zero && !vector_x_negative && !vector_y_negative);

  // X < 0, Y >= 0
  c_cordic_quadrant_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      iterate_finish && vector_x_negative && !vector_y_negative);

  // X < 0, Y < 0
  c_cordic_quadrant_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      iterate_finish && vector_x_negative && vector_y_negative);

  // X >= 0, Y < 0
  c_cordic_quadrant_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      iterate_finish && !vector_x_negative && vector_y_negative);

  // Zero vector
  c_cordic_zero :
  cover property (@(posedge clk) disable iff (!rst_n) iterate_finish && vector_zero);

  // Angle 1,440 turned to 0
  c_cordic_angle_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) iterate_finish && !vector_zero && angle_wrap);

endmodule

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
module fu_jet_csr_cover #(
    parameter FLIGHT_WIDTH = 3
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    apb_pwrite,
    input wire                    apb_pready,
    input wire                    sample,
    input wire                    mapped,
    input wire                    hit_staging,
    input wire                    hit_cone_r2,
    input wire                    cone_r2_bad,
    input wire                    hit_region,
    input wire                    phi_bad,
    input wire                    commit_pending,
    input wire                    commit_request,
    input wire                    commit_apply,
    input wire                    in_accept,
    input wire                    idle,
    input wire                    irq,
    input wire [             7:0] sticky_set,
    input wire [             7:0] sticky_clear,
    input wire [FLIGHT_WIDTH-1:0] flight_count
);

  localparam [FLIGHT_WIDTH-1:0] FLIGHT_FOUR = 4;

  reg [1:0] since_reset;
  reg       reset_seen;
  reg       flight_before;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 2'd0;
    end else if (since_reset != 2'd3) begin
      since_reset <= since_reset + 2'd1;
    end
  end

  // Sampled without reset, so the edge at which a reset is first seen still
  // sees the count of the cycle before it. Until an edge has seen the reset
  // low the count is the simulator's initial value, so it is not taken.
  initial reset_seen = 1'b0;
  initial flight_before = 1'b0;

  always @(posedge clk) begin
    reset_seen    <= reset_seen || !rst_n;
    flight_before <= reset_seen && rst_n && (flight_count != '0);
  end

  // Commit at an accept edge
  c_commit_accept :
  cover property (@(posedge clk) disable iff (!rst_n) commit_apply && in_accept);

  // Commit while idle
  c_commit_idle :
  cover property (@(posedge clk) disable iff (!rst_n) commit_apply && !in_accept && idle);

  // COMMIT write absorbed at apply
  c_commit_absorbed :
  cover property (@(posedge clk) disable iff (!rst_n) commit_apply && commit_request);

  // Second COMMIT while pending
  c_commit_repeated :
  cover property (@(posedge clk) disable iff (!rst_n) commit_request && commit_pending && !commit_apply);

  // Staging write refused, pending
  c_refused_pending :
  cover property (@(posedge clk) disable iff (!rst_n) sample && apb_pwrite && hit_staging && commit_pending);

  // Staging write refused at apply
  c_refused_at_apply :
  cover property (@(posedge clk) disable iff (!rst_n) sample && apb_pwrite && hit_staging && commit_apply);

  // CONE_R2 value refused
  c_refused_cone_r2 :
  cover property (@(posedge clk) disable iff (!rst_n) sample && apb_pwrite && hit_cone_r2 && cone_r2_bad);

  // PHI_OFFSET value refused
  c_refused_phi_offset :
  cover property (@(posedge clk) disable iff (!rst_n) sample && apb_pwrite && hit_region && phi_bad);

  // Unmapped address
  c_address_error :
  cover property (@(posedge clk) disable iff (!rst_n) sample && !mapped);

  // Access completes after reset
  c_access_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) apb_pready && since_reset == 2'd1);

  // Sticky set and clear together
  c_sticky_set_clear :
  cover property (@(posedge clk) disable iff (!rst_n) |(sticky_set & sticky_clear));

  // Interrupt raised
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

  // Four events in flight
  c_four_events_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) flight_count == FLIGHT_FOUR);

  // Reset with an event in flight
  c_reset_in_flight :
  cover property (@(posedge clk) !rst_n && flight_before);

endmodule

// -----------------------------------------------------------------------------
// Result frames
// -----------------------------------------------------------------------------
module fu_jet_out_cover #(
    parameter REGIONS = `FU_JET_REGIONS
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            out_event_done,
    input wire [      JET_FLAG_WIDTH-1:0] out_event_flags,
    input wire [JET_SEED_INDEX_WIDTH-1:0] out_event_jets
);

  localparam KEPT = `FU_JET_KEPT;
  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [JET_SEED_INDEX_WIDTH-1:0] SEED_TOTAL = JET_SEEDS;

  // Event flagged CAPACITY
  c_flag_capacity :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_flags[JET_FLAG_CAPACITY]);

  // Event flagged RANGE
  c_flag_range :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_flags[JET_FLAG_RANGE]);

  // Event flagged FRAMING
  c_flag_framing :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_flags[JET_FLAG_FRAMING]);

  // Event flagged DISCARD
  c_flag_discard :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_flags[JET_FLAG_DISCARD]);

  // Event flagged ORDER
  c_flag_order :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_flags[JET_FLAG_ORDER]);

  // Event flagged REGION_FLAG
  c_flag_region_flag :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_event_done && out_event_flags[JET_FLAG_REGION_FLAG]);

  // Event flagged SEED_LIMIT
  c_flag_seed_limit :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_flags[JET_FLAG_SEED_LIMIT]);

  // Event flagged SATURATE
  c_flag_saturate :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_flags[JET_FLAG_SATURATE]);

  // Event with every flag clear
  c_flag_none :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_flags == '0);

  // Frame without a jet
  c_frame_no_jet :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_jets == '0);

  // Frame of ten jets
  c_frame_ten_jets :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_jets == SEED_TOTAL);

endmodule

bind fu_jet_in fu_jet_in_cover #(
    .REGIONS(REGIONS),
    .KEPT   (KEPT)
) u_cover (.*);
bind fu_jet_in_keep fu_jet_keep_cover #(
    .REGIONS(REGIONS),
    .KEPT   (KEPT)
) u_cover (.*);
bind fu_jet_store fu_jet_store_cover u_cover (.*);
bind fu_jet_seed fu_jet_seed_cover #(
    .REGIONS(REGIONS),
    .KEPT   (KEPT)
) u_cover (.*);
bind fu_jet_seed_node fu_jet_node_cover #(.KEY_WIDTH(KEY_WIDTH)) u_cover (.*);
bind fu_jet_cluster_lane fu_jet_lane_cover #(
    .REGIONS(REGIONS),
    .KEPT   (KEPT)
) u_cover (.*);
bind fu_jet_cluster fu_jet_cluster_cover #(
    .REGIONS(REGIONS),
    .KEPT   (KEPT)
) u_cover (.*);
bind fu_jet_sums fu_jet_sums_cover u_cover (.*);
bind fu_jet_sums_cordic fu_jet_cordic_cover u_cover (.*);
bind fu_jet_csr fu_jet_csr_cover #(.FLIGHT_WIDTH(FLIGHT_WIDTH)) u_cover (.*);
bind fu_jet_out fu_jet_out_cover #(.REGIONS(REGIONS)) u_cover (.*);
