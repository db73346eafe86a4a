// =============================================================================
// fu_jet_cluster_vector.v
// MET, MHT and scalar sum accumulators
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_cluster_vector #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire clk,
    input wire rst_n,

    input wire                          vector_clear,
    input wire [             LANES-1:0] lane_candidate,
    input wire [     LANE_PT_WIDTH-1:0] lane_pt,
    input wire [             LANES-1:0] lane_product_candidate,
    input wire                          lane_product_jet,
    input wire [LANE_PRODUCT_WIDTH-1:0] lane_x_product,
    input wire [LANE_PRODUCT_WIDTH-1:0] lane_y_product,
    input wire [             LANES-1:0] lane_x_subtract,
    input wire [             LANES-1:0] lane_y_subtract,

    output reg  [MET_SUM_WIDTH-1:0] vector_met_x,
    output reg  [MET_SUM_WIDTH-1:0] vector_met_y,
    output reg  [MHT_SUM_WIDTH-1:0] vector_mht_x,
    output reg  [MHT_SUM_WIDTH-1:0] vector_mht_y,
    output wire [ JET_PT_WIDTH-1:0] vector_scalar,
    output wire                     vector_scalar_saturated
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = JET_CLUSTER_LANES;
  localparam LANE_PT_WIDTH = LANES * JET_PT_WIDTH;
  localparam PRODUCT_WIDTH = JET_PT_WIDTH + JET_TRIG_WIDTH - 1;
  localparam LANE_PRODUCT_WIDTH = LANES * PRODUCT_WIDTH;
  // Signed sums of at most the given number of products below 2^31
  localparam MET_SUM_WIDTH = PRODUCT_WIDTH + $clog2(JET_CANDIDATES + 1) + 1;
  localparam MHT_SUM_WIDTH = PRODUCT_WIDTH + $clog2(JET_SEEDS + 1) + 1;
  localparam SUM_WIDTH = (MET_SUM_WIDTH > MHT_SUM_WIDTH) ? MET_SUM_WIDTH : MHT_SUM_WIDTH;
  localparam SCALAR_WIDTH = JET_PT_WIDTH + $clog2(LANES + 1);
  localparam COUNT_WIDTH = $clog2(LANES + 1);
  localparam [JET_PT_WIDTH-1:0] PT_MAXIMUM = JET_SUM_MAXIMUM;

  // ---------------------------------------------------------------------------
  // Terms
  // ---------------------------------------------------------------------------
  // A subtracted product enters as its ones' complement, and the count of
  // subtracted products is added once as the carry. Lane 0 carries either a
  // candidate or, between passes, an MHT jet. The scalar sum takes the pT
  // one stage before the products.
  reg     [       LANES-1:0] lane_taken;
  reg     [   SUM_WIDTH-1:0] x_terms;
  reg     [   SUM_WIDTH-1:0] y_terms;
  reg     [ COUNT_WIDTH-1:0] x_carries;
  reg     [ COUNT_WIDTH-1:0] y_carries;
  reg     [SCALAR_WIDTH-1:0] scalar_terms;
  integer                    lane_index;

  always @(*) begin
    lane_taken    = lane_product_candidate;
    lane_taken[0] = lane_product_candidate[0] | lane_product_jet;
    x_terms       = {SUM_WIDTH{1'b0}};
    y_terms       = {SUM_WIDTH{1'b0}};
    x_carries     = {COUNT_WIDTH{1'b0}};
    y_carries     = {COUNT_WIDTH{1'b0}};
    scalar_terms  = {SCALAR_WIDTH{1'b0}};
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      x_terms = x_terms + (({{(SUM_WIDTH - PRODUCT_WIDTH) {1'b0}},
                             lane_x_product[lane_index*PRODUCT_WIDTH+:PRODUCT_WIDTH]}
                            ^ {SUM_WIDTH{lane_x_subtract[lane_index]}})
                           & {SUM_WIDTH{lane_taken[lane_index]}});
      y_terms = y_terms + (({{(SUM_WIDTH - PRODUCT_WIDTH) {1'b0}},
                             lane_y_product[lane_index*PRODUCT_WIDTH+:PRODUCT_WIDTH]}
                            ^ {SUM_WIDTH{lane_y_subtract[lane_index]}})
                           & {SUM_WIDTH{lane_taken[lane_index]}});
      x_carries = x_carries
                + {{(COUNT_WIDTH - 1) {1'b0}}, lane_x_subtract[lane_index] & lane_taken[lane_index]};
      y_carries = y_carries
                + {{(COUNT_WIDTH - 1) {1'b0}}, lane_y_subtract[lane_index] & lane_taken[lane_index]};
      scalar_terms = scalar_terms
                   + ({{(SCALAR_WIDTH - JET_PT_WIDTH) {1'b0}}, lane_pt[lane_index*JET_PT_WIDTH+:JET_PT_WIDTH]}
                      & {SCALAR_WIDTH{lane_candidate[lane_index]}});
    end
  end

  // ---------------------------------------------------------------------------
  // MET and MHT
  // ---------------------------------------------------------------------------
  // The MHT jets pass lane 0 after the last candidate of the pass, so one
  // adder per component serves both sums.
  wire [SUM_WIDTH-1:0] x_base = lane_product_jet ? {{(SUM_WIDTH - MHT_SUM_WIDTH) {vector_mht_x[MHT_SUM_WIDTH-1]}}, vector_mht_x}
                                         : {{(SUM_WIDTH - MET_SUM_WIDTH) {vector_met_x[MET_SUM_WIDTH-1]}}, vector_met_x};
  wire [SUM_WIDTH-1:0] y_base = lane_product_jet ? {{(SUM_WIDTH - MHT_SUM_WIDTH) {vector_mht_y[MHT_SUM_WIDTH-1]}}, vector_mht_y}
                                         : {{(SUM_WIDTH - MET_SUM_WIDTH) {vector_met_y[MET_SUM_WIDTH-1]}}, vector_met_y};
  // Every sum fits the width of the register it returns to.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_WIDTH-1:0] x_sum = x_base + x_terms + {{(SUM_WIDTH - COUNT_WIDTH) {1'b0}}, x_carries};
  wire [SUM_WIDTH-1:0] y_sum = y_base + y_terms + {{(SUM_WIDTH - COUNT_WIDTH) {1'b0}}, y_carries};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_met_x <= {MET_SUM_WIDTH{1'b0}};
      vector_met_y <= {MET_SUM_WIDTH{1'b0}};
      vector_mht_x <= {MHT_SUM_WIDTH{1'b0}};
      vector_mht_y <= {MHT_SUM_WIDTH{1'b0}};
    end else if (vector_clear) begin
      vector_met_x <= {MET_SUM_WIDTH{1'b0}};
      vector_met_y <= {MET_SUM_WIDTH{1'b0}};
      vector_mht_x <= {MHT_SUM_WIDTH{1'b0}};
      vector_mht_y <= {MHT_SUM_WIDTH{1'b0}};
    end else if (lane_product_jet) begin
      vector_mht_x <= x_sum[MHT_SUM_WIDTH-1:0];
      vector_mht_y <= y_sum[MHT_SUM_WIDTH-1:0];
    end else begin
      vector_met_x <= x_sum[MET_SUM_WIDTH-1:0];
      vector_met_y <= y_sum[MET_SUM_WIDTH-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Scalar sum
  // ---------------------------------------------------------------------------
  // pT only grows, so a 16-bit sum with a sticky carry is enough.
  reg [JET_PT_WIDTH-1:0] scalar;
  reg scalar_overflow;
  wire [SCALAR_WIDTH-1:0] scalar_next = {{(SCALAR_WIDTH - JET_PT_WIDTH) {1'b0}}, scalar} + scalar_terms;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scalar          <= {JET_PT_WIDTH{1'b0}};
      scalar_overflow <= 1'b0;
    end else if (vector_clear) begin
      scalar          <= {JET_PT_WIDTH{1'b0}};
      scalar_overflow <= 1'b0;
    end else begin
      scalar          <= scalar_next[JET_PT_WIDTH-1:0];
      scalar_overflow <= scalar_overflow | (|scalar_next[SCALAR_WIDTH-1:JET_PT_WIDTH]);
    end
  end

  assign vector_scalar = scalar_overflow ? PT_MAXIMUM : scalar;
  assign vector_scalar_saturated = scalar_overflow;

endmodule
