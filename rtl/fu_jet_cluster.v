// =============================================================================
// fu_jet_cluster.v
// Seeded-cone clustering, MET, MHT and scalar sum
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_cluster #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire clk,
    input wire rst_n,

    input wire                            seed_done,
    input wire [      JET_DESC_WIDTH-1:0] seed_descriptor,
    input wire [JET_SEED_INDEX_WIDTH-1:0] seed_count,
    input wire [      SEED_ETA_WIDTH-1:0] seed_eta,
    input wire [      SEED_PHI_WIDTH-1:0] seed_phi,

    input wire [STORE_BUS_WIDTH-1:0] store_cluster_data,
    input wire [COUNT_BUS_WIDTH-1:0] store_count,

    output wire [           REGIONS-1:0] cluster_read_enable,
    output wire [    JET_BANK_WIDTH-1:0] cluster_read_bank,
    output wire [POSITION_BUS_WIDTH-1:0] cluster_read_position,

    output reg                             cluster_done,
    output reg [       JET_DESC_WIDTH-1:0] cluster_descriptor,
    output reg [ JET_SEED_INDEX_WIDTH-1:0] cluster_jet_count,
    output reg [     JET_PT_BUS_WIDTH-1:0] cluster_jet_pt,
    output reg [       SEED_ETA_WIDTH-1:0] cluster_jet_eta,
    output reg [       SEED_PHI_WIDTH-1:0] cluster_jet_phi,
    output reg [CONSTITUENT_BUS_WIDTH-1:0] cluster_jet_constituents,
    output reg [     JET_VECTOR_WIDTH-1:0] cluster_met_x,
    output reg [     JET_VECTOR_WIDTH-1:0] cluster_met_y,
    output reg [         JET_PT_WIDTH-1:0] cluster_scalar_sum,
    output reg [     JET_VECTOR_WIDTH-1:0] cluster_mht_x,
    output reg [     JET_VECTOR_WIDTH-1:0] cluster_mht_y
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = JET_CLUSTER_LANES;
  localparam STORE_BUS_WIDTH = REGIONS * JET_STORE_WIDTH;
  localparam COUNT_BUS_WIDTH = REGIONS * JET_BANKS * JET_KEPT_COUNT_WIDTH;
  localparam POSITION_BUS_WIDTH = REGIONS * JET_POSITION_WIDTH;
  localparam SEED_ETA_WIDTH = JET_SEEDS * JET_ETA_WIDTH;
  localparam SEED_PHI_WIDTH = JET_SEEDS * JET_PHI_WIDTH;
  localparam JET_PT_BUS_WIDTH = JET_SEEDS * JET_PT_WIDTH;
  localparam CONSTITUENT_BUS_WIDTH = JET_SEEDS * JET_CONSTITUENT_WIDTH;
  localparam LANE_PT_WIDTH = LANES * JET_PT_WIDTH;
  localparam LANE_ETA_WIDTH = LANES * JET_ETA_WIDTH;
  localparam LANE_PHI_WIDTH = LANES * JET_PHI_WIDTH;
  localparam LANE_CHOICE_WIDTH = LANES * JET_SEEDS;
  localparam PRODUCT_WIDTH = JET_PT_WIDTH + JET_TRIG_WIDTH - 1;
  localparam LANE_PRODUCT_WIDTH = LANES * PRODUCT_WIDTH;
  localparam MET_SUM_WIDTH = PRODUCT_WIDTH + $clog2(JET_CANDIDATES + 1) + 1;
  localparam MHT_SUM_WIDTH = PRODUCT_WIDTH + $clog2(JET_SEEDS + 1) + 1;
  localparam CLAMP_WIDTH = (MET_SUM_WIDTH > MHT_SUM_WIDTH) ? MET_SUM_WIDTH : MHT_SUM_WIDTH;
  localparam PASS_CYCLES = (JET_CANDIDATES + LANES - 1) / LANES;

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  // Phases count cycles from seed_done. The read pass and the jet arithmetic
  // are placed for the longest pass, JET_CLUSTER_CYCLES_LIMIT cycles, at
  // every size.
  //
  //   request    READ_FIRST + c      cluster copy read of pass cycle c
  //   lane input READ_FIRST + c + 2  lane register, cone inputs
  //   jets       lane input + 2      jet and scalar sums take the edge
  //                                  ending this cycle
  //   vectors    lane input + 3      MET and MHT sums likewise
  localparam READ_FIRST = 3;
  localparam LANE_DELAY = 2;
  localparam JETS_DELAY = JET_CONE_LATENCY;
  localparam VECTOR_DELAY = JET_CONE_LATENCY + 1;
  localparam LAST_LANE_INPUT = READ_FIRST + JET_CLUSTER_CYCLES_LIMIT - 1 + LANE_DELAY;
  localparam SELECT_FIRST = LAST_LANE_INPUT + JETS_DELAY + 1;
  localparam LOAD_PHASE = JET_CLUSTER_DONE_OFFSET - JET_SEED_DONE_OFFSET - 1;
  localparam CAPTURE_PHASE = SELECT_FIRST - 1;
  localparam FINISH_LAST = LOAD_PHASE - SELECT_FIRST;
  localparam PASS_WIDTH = $clog2(CAPTURE_PHASE + 1);
  localparam FINISH_WIDTH = $clog2(FINISH_LAST + 1);

  function [PASS_WIDTH-1:0] pass_value;
    /* verilator lint_off UNUSEDSIGNAL */
    input integer value;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      pass_value = value[PASS_WIDTH-1:0];
    end
  endfunction

  function [FINISH_WIDTH-1:0] finish_value;
    /* verilator lint_off UNUSEDSIGNAL */
    input integer value;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      finish_value = value[FINISH_WIDTH-1:0];
    end
  endfunction

  localparam [PASS_WIDTH-1:0] PASS_READ_FIRST = pass_value(READ_FIRST);
  localparam [PASS_WIDTH-1:0] PASS_READ_END = pass_value(READ_FIRST + PASS_CYCLES);
  localparam [PASS_WIDTH-1:0] PASS_CAPTURE = pass_value(CAPTURE_PHASE);
  localparam [FINISH_WIDTH-1:0] FINISH_SELECT_END = finish_value(JET_SEEDS);
  localparam [FINISH_WIDTH-1:0] FINISH_LOAD = finish_value(FINISH_LAST);

  // The last jet of the MHT reaches its accumulator before the load, the
  // next event's first lane input follows the last jet's, the next event's
  // first jet and vector updates come after the load edge, and the copy is
  // taken while the seed ports still hold this event.
  generate
    if (SELECT_FIRST + JET_SEEDS + VECTOR_DELAY > LOAD_PHASE
        || SELECT_FIRST + JET_SEEDS >= JET_EVENT_INTERVAL + READ_FIRST + LANE_DELAY
        || JET_EVENT_INTERVAL + READ_FIRST + LANE_DELAY + JETS_DELAY <= LOAD_PHASE
        || CAPTURE_PHASE + JET_EVENT_INTERVAL <= LOAD_PHASE
        || CAPTURE_PHASE >= JET_EVENT_INTERVAL
        || PASS_CYCLES > JET_CLUSTER_CYCLES_LIMIT) begin : g_schedule_check
      fu_jet_cluster_schedule_does_not_fit u_schedule_check ();
    end
  endgenerate

  reg pass_busy;
  reg [PASS_WIDTH-1:0] pass_phase;
  reg finish_busy;
  reg [FINISH_WIDTH-1:0] finish_phase;

  wire pass_capture = pass_busy & (pass_phase == PASS_CAPTURE);
  wire read_active = pass_busy & (pass_phase >= PASS_READ_FIRST) & (pass_phase < PASS_READ_END);
  wire jets_select = finish_busy & (finish_phase < FINISH_SELECT_END);
  wire load = finish_busy & (finish_phase == FINISH_LOAD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_busy  <= 1'b0;
      pass_phase <= {PASS_WIDTH{1'b0}};
    end else if (seed_done) begin
      pass_busy  <= 1'b1;
      pass_phase <= {{(PASS_WIDTH - 1) {1'b0}}, 1'b1};
    end else if (pass_busy) begin
      pass_busy  <= ~pass_capture;
      pass_phase <= pass_phase + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_busy  <= 1'b0;
      finish_phase <= {FINISH_WIDTH{1'b0}};
    end else if (pass_capture) begin
      finish_busy  <= 1'b1;
      finish_phase <= {FINISH_WIDTH{1'b0}};
    end else if (finish_busy) begin
      finish_busy  <= ~load;
      finish_phase <= finish_phase + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Event capture
  // ---------------------------------------------------------------------------
  // The seed ports hold until the next seed_done, which can come before the
  // MHT and the load of this event, so both work from a copy taken late in
  // the pass. The pass itself reads the ports.
  reg [      JET_DESC_WIDTH-1:0] event_descriptor;
  reg [JET_SEED_INDEX_WIDTH-1:0] event_jet_count;
  reg [      SEED_ETA_WIDTH-1:0] event_jet_eta;
  reg [      SEED_PHI_WIDTH-1:0] event_jet_phi;

  always @(posedge clk) begin
    if (pass_capture) begin
      event_descriptor <= seed_descriptor;
      event_jet_count  <= seed_count;
      event_jet_eta    <= seed_eta;
      event_jet_phi    <= seed_phi;
    end
  end

  // ---------------------------------------------------------------------------
  // Cluster copy reads
  // ---------------------------------------------------------------------------
  wire [         LANES-1:0] read_lane_valid;
  wire [ LANE_PT_WIDTH-1:0] read_lane_pt;
  wire [LANE_ETA_WIDTH-1:0] read_lane_eta;
  wire [LANE_PHI_WIDTH-1:0] read_lane_phi;

  assign cluster_read_bank = seed_descriptor[JET_DESC_BANK_LSB+:JET_BANK_WIDTH];

  fu_jet_cluster_read #(
      .REGIONS(REGIONS),
      .KEPT   (KEPT)
  ) u_read (
      .clk                  (clk),
      .rst_n                (rst_n),
      .read_load            (seed_done),
      .read_active          (read_active),
      .read_bank            (cluster_read_bank),
      .read_region_enable   (seed_descriptor[JET_DESC_ENABLE_LSB+:REGIONS]),
      .store_cluster_data   (store_cluster_data),
      .store_count          (store_count),
      .cluster_read_enable  (cluster_read_enable),
      .cluster_read_position(cluster_read_position),
      .read_lane_valid      (read_lane_valid),
      .read_lane_pt         (read_lane_pt),
      .read_lane_eta        (read_lane_eta),
      .read_lane_phi        (read_lane_phi)
  );

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // The seed count is first used by the choice of the first candidate, well
  // after seed_done, so its decode is registered off the input path.
  reg [JET_SEEDS-1:0] seed_valid_next;
  reg [JET_SEEDS-1:0] seed_valid;
  integer seed_index;

  always @(*) begin
    for (seed_index = 0; seed_index < JET_SEEDS; seed_index = seed_index + 1) begin
      seed_valid_next[seed_index] = seed_index[JET_SEED_INDEX_WIDTH-1:0] < seed_count;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_valid <= {JET_SEEDS{1'b0}};
    end else begin
      seed_valid <= seed_valid_next;
    end
  end

  wire                          jets_mht_valid;
  wire [      JET_PT_WIDTH-1:0] jets_mht_pt;
  wire [     JET_PHI_WIDTH-1:0] jets_mht_phi;

  wire [             LANES-1:0] lane_candidate;
  wire [ LANE_CHOICE_WIDTH-1:0] lane_choice;
  wire [     LANE_PT_WIDTH-1:0] lane_pt;
  wire [             LANES-1:0] lane_product_candidate;
  // Only lane 0 carries MHT jets.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             LANES-1:0] lane_product_jet;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANE_PRODUCT_WIDTH-1:0] lane_x_product;
  wire [LANE_PRODUCT_WIDTH-1:0] lane_y_product;
  wire [             LANES-1:0] lane_x_subtract;
  wire [             LANES-1:0] lane_y_subtract;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      // Lane 0 takes the MHT jets between two passes.
      wire jet_valid = (lane == 0) ? jets_mht_valid : 1'b0;

      fu_jet_cluster_lane #(
          .REGIONS(REGIONS),
          .KEPT   (KEPT)
      ) u_lane (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .read_valid            (read_lane_valid[lane]),
          .read_pt               (read_lane_pt[lane*JET_PT_WIDTH+:JET_PT_WIDTH]),
          .read_eta              (read_lane_eta[lane*JET_ETA_WIDTH+:JET_ETA_WIDTH]),
          .read_phi              (read_lane_phi[lane*JET_PHI_WIDTH+:JET_PHI_WIDTH]),
          .jet_valid             (jet_valid),
          .jet_pt                (jets_mht_pt),
          .jet_phi               (jets_mht_phi),
          .seed_eta              (seed_eta),
          .seed_phi              (seed_phi),
          .seed_valid            (seed_valid),
          .cone_r2               (seed_descriptor[JET_DESC_CONE_R2_LSB+:JET_CONE_R2_WIDTH]),
          .lane_candidate        (lane_candidate[lane]),
          .lane_choice           (lane_choice[lane*JET_SEEDS+:JET_SEEDS]),
          .lane_pt               (lane_pt[lane*JET_PT_WIDTH+:JET_PT_WIDTH]),
          .lane_product_candidate(lane_product_candidate[lane]),
          .lane_product_jet      (lane_product_jet[lane]),
          .lane_x_product        (lane_x_product[lane*PRODUCT_WIDTH+:PRODUCT_WIDTH]),
          .lane_y_product        (lane_y_product[lane*PRODUCT_WIDTH+:PRODUCT_WIDTH]),
          .lane_x_subtract       (lane_x_subtract[lane]),
          .lane_y_subtract       (lane_y_subtract[lane])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Jets
  // ---------------------------------------------------------------------------
  wire [     JET_PT_BUS_WIDTH-1:0] jets_pt;
  wire [            JET_SEEDS-1:0] jets_saturated;
  wire [CONSTITUENT_BUS_WIDTH-1:0] jets_constituents;

  fu_jet_cluster_jets #(
      .REGIONS(REGIONS),
      .KEPT   (KEPT)
  ) u_jets (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_choice      (lane_choice),
      .lane_pt          (lane_pt),
      .jets_clear       (load),
      .jets_select      (jets_select),
      .jets_select_index(finish_phase[JET_SEED_INDEX_WIDTH-1:0]),
      .jets_count       (event_jet_count),
      .jets_eta         (event_jet_eta),
      .jets_phi         (event_jet_phi),
      .jets_ht_pt_min   (event_descriptor[JET_DESC_HT_PT_MIN_LSB+:JET_PT_WIDTH]),
      .jets_ht_eta_max  (event_descriptor[JET_DESC_HT_ETA_MAX_LSB+:JET_ETA_WIDTH]),
      .jets_pt          (jets_pt),
      .jets_saturated   (jets_saturated),
      .jets_constituents(jets_constituents),
      .jets_mht_valid   (jets_mht_valid),
      .jets_mht_pt      (jets_mht_pt),
      .jets_mht_phi     (jets_mht_phi)
  );

  // ---------------------------------------------------------------------------
  // Vector and scalar sums
  // ---------------------------------------------------------------------------
  wire [MET_SUM_WIDTH-1:0] vector_met_x;
  wire [MET_SUM_WIDTH-1:0] vector_met_y;
  wire [MHT_SUM_WIDTH-1:0] vector_mht_x;
  wire [MHT_SUM_WIDTH-1:0] vector_mht_y;
  wire [ JET_PT_WIDTH-1:0] vector_scalar;
  wire                     vector_scalar_saturated;

  fu_jet_cluster_vector #(
      .REGIONS(REGIONS),
      .KEPT   (KEPT)
  ) u_vector (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .vector_clear           (load),
      .lane_candidate         (lane_candidate),
      .lane_pt                (lane_pt),
      .lane_product_candidate (lane_product_candidate),
      .lane_product_jet       (lane_product_jet[0]),
      .lane_x_product         (lane_x_product),
      .lane_y_product         (lane_y_product),
      .lane_x_subtract        (lane_x_subtract),
      .lane_y_subtract        (lane_y_subtract),
      .vector_met_x           (vector_met_x),
      .vector_met_y           (vector_met_y),
      .vector_mht_x           (vector_mht_x),
      .vector_mht_y           (vector_mht_y),
      .vector_scalar          (vector_scalar),
      .vector_scalar_saturated(vector_scalar_saturated)
  );

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------
  localparam [JET_VECTOR_WIDTH-1:0] VECTOR_MAXIMUM = {1'b0, {(JET_VECTOR_WIDTH - 1) {1'b1}}};
  localparam [JET_VECTOR_WIDTH-1:0] VECTOR_MINIMUM = {1'b1, {(JET_VECTOR_WIDTH - 1) {1'b0}}};
  localparam CLAMP_LSB = JET_VECTOR_SHIFT + JET_VECTOR_WIDTH - 1;

  // floor(S / 2^11) of the collected -S is its arithmetic shift. The value
  // fits when every bit from CLAMP_LSB up equals the sign.
  function [JET_VECTOR_WIDTH:0] clamp;
    input [CLAMP_WIDTH-1:0] sum;
    reg fits;
    begin
      fits = (sum[CLAMP_WIDTH-1:CLAMP_LSB] == {(CLAMP_WIDTH - CLAMP_LSB) {1'b0}})
           || (sum[CLAMP_WIDTH-1:CLAMP_LSB] == {(CLAMP_WIDTH - CLAMP_LSB) {1'b1}});
      if (fits) begin
        clamp = {1'b0, sum[JET_VECTOR_SHIFT+:JET_VECTOR_WIDTH]};
      end else begin
        clamp = {1'b1, sum[CLAMP_WIDTH-1] ? VECTOR_MINIMUM : VECTOR_MAXIMUM};
      end
    end
  endfunction

  wire [JET_VECTOR_WIDTH:0] met_x_clamped = clamp(
      {{(CLAMP_WIDTH - MET_SUM_WIDTH) {vector_met_x[MET_SUM_WIDTH-1]}}, vector_met_x}
  );
  wire [JET_VECTOR_WIDTH:0] met_y_clamped = clamp(
      {{(CLAMP_WIDTH - MET_SUM_WIDTH) {vector_met_y[MET_SUM_WIDTH-1]}}, vector_met_y}
  );
  wire [JET_VECTOR_WIDTH:0] mht_x_clamped = clamp(
      {{(CLAMP_WIDTH - MHT_SUM_WIDTH) {vector_mht_x[MHT_SUM_WIDTH-1]}}, vector_mht_x}
  );
  wire [JET_VECTOR_WIDTH:0] mht_y_clamped = clamp(
      {{(CLAMP_WIDTH - MHT_SUM_WIDTH) {vector_mht_y[MHT_SUM_WIDTH-1]}}, vector_mht_y}
  );

  wire saturate = (|jets_saturated) | vector_scalar_saturated | met_x_clamped[JET_VECTOR_WIDTH]
                | met_y_clamped[JET_VECTOR_WIDTH] | mht_x_clamped[JET_VECTOR_WIDTH]
                | mht_y_clamped[JET_VECTOR_WIDTH];

  reg [JET_DESC_WIDTH-1:0] descriptor_next;

  always @(*) begin
    descriptor_next = event_descriptor;
    descriptor_next[JET_DESC_FLAGS_LSB+JET_FLAG_SATURATE] = event_descriptor[JET_DESC_FLAGS_LSB+JET_FLAG_SATURATE]
                                                          | saturate;
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_done <= 1'b0;
    end else begin
      cluster_done <= load;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      cluster_descriptor       <= descriptor_next;
      cluster_jet_count        <= event_jet_count;
      cluster_jet_pt           <= jets_pt;
      cluster_jet_eta          <= event_jet_eta;
      cluster_jet_phi          <= event_jet_phi;
      cluster_jet_constituents <= jets_constituents;
      cluster_met_x            <= met_x_clamped[JET_VECTOR_WIDTH-1:0];
      cluster_met_y            <= met_y_clamped[JET_VECTOR_WIDTH-1:0];
      cluster_scalar_sum       <= vector_scalar;
      cluster_mht_x            <= mht_x_clamped[JET_VECTOR_WIDTH-1:0];
      cluster_mht_y            <= mht_y_clamped[JET_VECTOR_WIDTH-1:0];
    end
  end

endmodule
