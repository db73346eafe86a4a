// =============================================================================
// fu_jet_cluster_lane.v
// Cluster lane with cone tests, seed choice and products
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_cluster_lane #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire clk,
    input wire rst_n,

    input wire                     read_valid,
    input wire [ JET_PT_WIDTH-1:0] read_pt,
    input wire [JET_ETA_WIDTH-1:0] read_eta,
    input wire [JET_PHI_WIDTH-1:0] read_phi,

    input wire                     jet_valid,
    input wire [ JET_PT_WIDTH-1:0] jet_pt,
    input wire [JET_PHI_WIDTH-1:0] jet_phi,

    input wire [   SEED_ETA_WIDTH-1:0] seed_eta,
    input wire [   SEED_PHI_WIDTH-1:0] seed_phi,
    input wire [        JET_SEEDS-1:0] seed_valid,
    input wire [JET_CONE_R2_WIDTH-1:0] cone_r2,

    output wire                     lane_candidate,
    output wire [    JET_SEEDS-1:0] lane_choice,
    output wire [ JET_PT_WIDTH-1:0] lane_pt,
    output reg                      lane_product_candidate,
    output reg                      lane_product_jet,
    output reg  [PRODUCT_WIDTH-1:0] lane_x_product,
    output reg  [PRODUCT_WIDTH-1:0] lane_y_product,
    output reg                      lane_x_subtract,
    output reg                      lane_y_subtract
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SEED_ETA_WIDTH = JET_SEEDS * JET_ETA_WIDTH;
  localparam SEED_PHI_WIDTH = JET_SEEDS * JET_PHI_WIDTH;
  // TRIG never exceeds 32,768, so every product fits 31 bits.
  localparam PRODUCT_WIDTH = JET_PT_WIDTH + JET_TRIG_WIDTH - 1;
  localparam FULL_PRODUCT_WIDTH = JET_PT_WIDTH + JET_TRIG_WIDTH;
  localparam QUADRANT_WIDTH = 2;

  localparam [JET_PHI_WIDTH-1:0] QUADRANT_1 = JET_PHI_QUADRANT;
  localparam [JET_PHI_WIDTH-1:0] QUADRANT_2 = 2 * JET_PHI_QUADRANT;
  localparam [JET_PHI_WIDTH-1:0] QUADRANT_3 = 3 * JET_PHI_QUADRANT;
  localparam [JET_TRIG_INDEX_WIDTH-1:0] TRIG_LAST = JET_PHI_QUADRANT;
  localparam [JET_TRIG_INDEX_WIDTH-1:0] TRIG_MIDDLE = JET_PHI_QUADRANT / 2;
  localparam OCTANT_INDEX_WIDTH = JET_TRIG_INDEX_WIDTH - 1;

  // ---------------------------------------------------------------------------
  // Cone latency
  // ---------------------------------------------------------------------------
  // The seed choice stage is placed for a two-cycle cone test.
  generate
    if (JET_CONE_LATENCY != 2) begin : g_cone_latency_check
      fu_jet_cluster_lane_cone_latency_mismatch u_cone_latency_check ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Lane input
  // ---------------------------------------------------------------------------
  reg                     candidate_s0;
  reg                     jet_s0;
  reg [ JET_PT_WIDTH-1:0] pt_s0;
  reg [JET_ETA_WIDTH-1:0] eta_s0;
  reg [JET_PHI_WIDTH-1:0] phi_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_s0 <= 1'b0;
      jet_s0       <= 1'b0;
    end else begin
      candidate_s0 <= read_valid;
      jet_s0       <= jet_valid;
    end
  end

  always @(posedge clk) begin
    pt_s0  <= jet_valid ? jet_pt : read_pt;
    eta_s0 <= read_eta;
    phi_s0 <= jet_valid ? jet_phi : read_phi;
  end

  // ---------------------------------------------------------------------------
  // Cone tests
  // ---------------------------------------------------------------------------
  wire [JET_SEEDS-1:0] inside_s2;

  genvar seed;
  generate
    for (seed = 0; seed < JET_SEEDS; seed = seed + 1) begin : g_cone
      fu_jet_cone u_cone (
          .clk               (clk),
          .cone_candidate_eta(eta_s0),
          .cone_candidate_phi(phi_s0),
          .cone_seed_eta     (seed_eta[seed*JET_ETA_WIDTH+:JET_ETA_WIDTH]),
          .cone_seed_phi     (seed_phi[seed*JET_PHI_WIDTH+:JET_PHI_WIDTH]),
          .cone_r2           (cone_r2),
          .cone_inside       (inside_s2[seed])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Quadrant and table indices
  // ---------------------------------------------------------------------------
  reg                     candidate_s1;
  reg                     jet_s1;
  reg [ JET_PT_WIDTH-1:0] pt_s1;
  reg [JET_PHI_WIDTH-1:0] phi_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_s1 <= 1'b0;
      jet_s1       <= 1'b0;
    end else begin
      candidate_s1 <= candidate_s0;
      jet_s1       <= jet_s0;
    end
  end

  always @(posedge clk) begin
    pt_s1  <= pt_s0;
    phi_s1 <= phi_s0;
  end

  reg [QUADRANT_WIDTH-1:0] quadrant_s1;
  reg [ JET_PHI_WIDTH-1:0] base_s1;

  always @(*) begin
    if (phi_s1 < QUADRANT_1) begin
      quadrant_s1 = 2'd0;
      base_s1     = {JET_PHI_WIDTH{1'b0}};
    end else if (phi_s1 < QUADRANT_2) begin
      quadrant_s1 = 2'd1;
      base_s1     = QUADRANT_1;
    end else if (phi_s1 < QUADRANT_3) begin
      quadrant_s1 = 2'd2;
      base_s1     = QUADRANT_2;
    end else begin
      quadrant_s1 = 2'd3;
      base_s1     = QUADRANT_3;
    end
  end

  // phi lies below 1,440, so the offset into its quadrant fits the index.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       JET_PHI_WIDTH-1:0] offset_s1 = phi_s1 - base_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [JET_TRIG_INDEX_WIDTH-1:0] index_s1 = offset_s1[JET_TRIG_INDEX_WIDTH-1:0];
  wire [JET_TRIG_INDEX_WIDTH-1:0] mirror_s1 = TRIG_LAST - index_s1;

  // ---------------------------------------------------------------------------
  // Cosine and sine
  // ---------------------------------------------------------------------------
  // The table holds TRIG[k] and TRIG[360 - k] for k up to 180. Past the middle
  // of the quadrant it is read at 360 - k, which swaps the two values.
  wire                            upper_s1 = index_s1 > TRIG_MIDDLE;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [JET_TRIG_INDEX_WIDTH-1:0] octant_s1 = upper_s1 ? mirror_s1 : index_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      JET_TRIG_WIDTH-1:0] cosine_s1;
  wire [      JET_TRIG_WIDTH-1:0] sine_s1;
  wire [      JET_TRIG_WIDTH-1:0] direct_s1;
  wire [      JET_TRIG_WIDTH-1:0] mirrored_s1;

  fu_jet_trig_table u_table (
      .trig_index (octant_s1[OCTANT_INDEX_WIDTH-1:0]),
      .trig_cosine(cosine_s1),
      .trig_sine  (sine_s1)
  );

  assign direct_s1   = upper_s1 ? sine_s1 : cosine_s1;
  assign mirrored_s1 = upper_s1 ? cosine_s1 : sine_s1;

  // The vector sums collect -SX and -SY, so a positive cosine or sine is
  // subtracted. Quadrants 1 and 3 swap the two table values.
  reg                      candidate_s2;
  reg                      jet_s2;
  reg [  JET_PT_WIDTH-1:0] pt_s2;
  reg [JET_TRIG_WIDTH-1:0] x_magnitude_s2;
  reg [JET_TRIG_WIDTH-1:0] y_magnitude_s2;
  reg                      x_subtract_s2;
  reg                      y_subtract_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_s2 <= 1'b0;
      jet_s2       <= 1'b0;
    end else begin
      candidate_s2 <= candidate_s1;
      jet_s2       <= jet_s1;
    end
  end

  always @(posedge clk) begin
    pt_s2          <= pt_s1;
    x_magnitude_s2 <= quadrant_s1[0] ? mirrored_s1 : direct_s1;
    y_magnitude_s2 <= quadrant_s1[0] ? direct_s1 : mirrored_s1;
    x_subtract_s2  <= ~(quadrant_s1[1] ^ quadrant_s1[0]);
    y_subtract_s2  <= ~quadrant_s1[1];
  end

  // ---------------------------------------------------------------------------
  // Seed choice
  // ---------------------------------------------------------------------------
  // The lowest set bit is the first seed, in seed order, whose cone holds
  // the candidate. The jet sums take it in this cycle.
  wire [JET_SEEDS-1:0] hits_s2 = inside_s2 & seed_valid & {JET_SEEDS{candidate_s2}};

  assign lane_candidate = candidate_s2;
  assign lane_choice    = hits_s2 & (~hits_s2 + 1'b1);
  assign lane_pt        = pt_s2;

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FULL_PRODUCT_WIDTH-1:0] x_product_s2 = pt_s2 * x_magnitude_s2;
  wire [FULL_PRODUCT_WIDTH-1:0] y_product_s2 = pt_s2 * y_magnitude_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_product_candidate <= 1'b0;
      lane_product_jet       <= 1'b0;
    end else begin
      lane_product_candidate <= candidate_s2;
      lane_product_jet       <= jet_s2;
    end
  end

  always @(posedge clk) begin
    lane_x_product  <= x_product_s2[PRODUCT_WIDTH-1:0];
    lane_y_product  <= y_product_s2[PRODUCT_WIDTH-1:0];
    lane_x_subtract <= x_subtract_s2;
    lane_y_subtract <= y_subtract_s2;
  end

endmodule
