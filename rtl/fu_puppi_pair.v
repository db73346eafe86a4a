// =============================================================================
// fu_puppi_pair.v
// One PUPPI pair unit
// =============================================================================

module fu_puppi_pair (
    clk,
    rst_n,
    load_enable,
    load_eta,
    load_phi,
    load_position,
    load_parity,
    cone0,
    cone1,
    reference_eta_s0,
    reference_phi_s0,
    reference_position_s0,
    reference_pt2_s4,
    reference_first_s5,
    pair_sum_s6,
    pair_saturated_s6
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Saturation to the delta limit is an all-ones clamp, which holds because
  // the limit is one below a power of two.
  localparam MAGNITUDE_WIDTH = $clog2(DELTA_LIMIT + 1);
  localparam DIFFERENCE_WIDTH = COORD_WIDTH + 1;
  localparam SQUARE_WIDTH = 2 * MAGNITUDE_WIDTH;
  localparam MANTISSA_WIDTH = 5;
  localparam FIRST_EXPONENT = $clog2(DR2_MINIMUM);
  localparam LAST_EXPONENT = CUT_WIDTH - 1;
  localparam RECIPROCAL_INDEX_WIDTH = 9;
  localparam BUCKET_WIDTH = RECIPROCAL_INDEX_WIDTH - MANTISSA_WIDTH;
  localparam [RECIPROCAL_INDEX_WIDTH-1:0] NO_BUCKET = {RECIPROCAL_INDEX_WIDTH{1'b1}};
  localparam PRODUCT_WIDTH = PT2_WIDTH + RECIPROCAL_WIDTH;
  localparam TERM_WIDTH = PRODUCT_WIDTH - RECIPROCAL_SHIFT;

  input wire clk;
  input wire rst_n;
  input wire load_enable;
  input wire [COORD_WIDTH-1:0] load_eta;
  input wire [COORD_WIDTH-1:0] load_phi;
  input wire [CLUSTER_INDEX_WIDTH-1:0] load_position;
  input wire load_parity;
  input wire [CUT_WIDTH-1:0] cone0;
  input wire [CUT_WIDTH-1:0] cone1;
  input wire [COORD_WIDTH-1:0] reference_eta_s0;
  input wire [COORD_WIDTH-1:0] reference_phi_s0;
  input wire [CLUSTER_INDEX_WIDTH-1:0] reference_position_s0;
  input wire [PT2_WIDTH-1:0] reference_pt2_s4;
  input wire reference_first_s5;
  output reg [PUPPI_SUM_WIDTH-1:0] pair_sum_s6;
  output reg pair_saturated_s6;

  function automatic [MAGNITUDE_WIDTH-1:0] saturated_magnitude;
    input [COORD_WIDTH-1:0] minuend;
    input [COORD_WIDTH-1:0] subtrahend;
    reg [DIFFERENCE_WIDTH-1:0] forward;
    reg [DIFFERENCE_WIDTH-1:0] backward;
    reg [DIFFERENCE_WIDTH-1:0] magnitude;
    begin
      forward   = {minuend[COORD_WIDTH-1], minuend} - {subtrahend[COORD_WIDTH-1], subtrahend};
      backward  = {subtrahend[COORD_WIDTH-1], subtrahend} - {minuend[COORD_WIDTH-1], minuend};
      magnitude = forward[DIFFERENCE_WIDTH-1] ? backward : forward;
      if (|magnitude[DIFFERENCE_WIDTH-1:MAGNITUDE_WIDTH]) begin
        saturated_magnitude = {MAGNITUDE_WIDTH{1'b1}};
      end else begin
        saturated_magnitude = magnitude[MAGNITUDE_WIDTH-1:0];
      end
    end
  endfunction

  // Bucket of max(dR2, 32): exponent above the first one, then the five bits
  // below the leading one. A distance under 32 falls into bucket zero.
  function automatic [RECIPROCAL_INDEX_WIDTH-1:0] bucket;
    input [DR2_WIDTH-1:0] distance;
    integer exponent;
    begin
      bucket = {RECIPROCAL_INDEX_WIDTH{1'b0}};
      for (exponent = FIRST_EXPONENT; exponent <= LAST_EXPONENT; exponent = exponent + 1) begin
        if (distance[exponent]) begin
          bucket = {
            exponent[BUCKET_WIDTH-1:0] - FIRST_EXPONENT[BUCKET_WIDTH-1:0],
            distance[exponent-1-:MANTISSA_WIDTH]
          };
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Neutral registers
  // ---------------------------------------------------------------------------
  // A new neutral is loaded in the cycle before the first reference of its
  // pass reaches this unit. The cone is selected by the neutral's event, and
  // the pipeline reads it two cycles after the neutral, which is safe because
  // a pass pair ends at least three cycles before the next event's first load.
  reg [        COORD_WIDTH-1:0] neutral_eta;
  reg [        COORD_WIDTH-1:0] neutral_phi;
  reg [CLUSTER_INDEX_WIDTH-1:0] neutral_position;
  reg                           neutral_parity;

  always @(posedge clk) begin
    if (load_enable) begin
      neutral_eta      <= load_eta;
      neutral_phi      <= load_phi;
      neutral_position <= load_position;
      neutral_parity   <= load_parity;
    end
  end

  // ---------------------------------------------------------------------------
  // Saturated deltas
  // ---------------------------------------------------------------------------
  wire [MAGNITUDE_WIDTH-1:0] eta_magnitude_s0 = saturated_magnitude(neutral_eta, reference_eta_s0);
  wire [MAGNITUDE_WIDTH-1:0] phi_magnitude_s0 = saturated_magnitude(neutral_phi, reference_phi_s0);

  reg  [MAGNITUDE_WIDTH-1:0] eta_magnitude_s1;
  reg  [MAGNITUDE_WIDTH-1:0] phi_magnitude_s1;
  reg                        pair_valid_s1;

  always @(posedge clk) begin
    eta_magnitude_s1 <= eta_magnitude_s0;
    phi_magnitude_s1 <= phi_magnitude_s0;
    pair_valid_s1    <= (neutral_position != reference_position_s0);
  end

  // ---------------------------------------------------------------------------
  // Squared distance
  // ---------------------------------------------------------------------------
  wire [SQUARE_WIDTH-1:0] eta_square_s1 = eta_magnitude_s1 * eta_magnitude_s1;
  wire [SQUARE_WIDTH-1:0] phi_square_s1 = phi_magnitude_s1 * phi_magnitude_s1;

  reg  [   DR2_WIDTH-1:0] distance_s2;
  reg                     pair_valid_s2;

  always @(posedge clk) begin
    distance_s2   <= {1'b0, eta_square_s1} + {1'b0, phi_square_s1};
    pair_valid_s2 <= pair_valid_s1;
  end

  // ---------------------------------------------------------------------------
  // Cone test and bucket
  // ---------------------------------------------------------------------------
  wire [             CUT_WIDTH-1:0] cone_s2 = neutral_parity ? cone1 : cone0;

  wire [RECIPROCAL_INDEX_WIDTH-1:0] reciprocal_index_s2 = bucket(distance_s2);

  reg  [RECIPROCAL_INDEX_WIDTH-1:0] reciprocal_index_s3;
  reg                               pair_valid_s3;

  always @(posedge clk) begin
    reciprocal_index_s3 <= reciprocal_index_s2;
    pair_valid_s3       <= pair_valid_s2 & (distance_s2 <= {1'b0, cone_s2});
  end

  // ---------------------------------------------------------------------------
  // Reciprocal table
  // ---------------------------------------------------------------------------
  // A pair outside the cone reads an index past the table, which gives zero.
  // The select also keeps the index register out of the table, so synthesis
  // does not copy it into every constant array of the table.
  wire [RECIPROCAL_INDEX_WIDTH-1:0] table_index_s3 = pair_valid_s3 ? reciprocal_index_s3 : NO_BUCKET;
  wire [RECIPROCAL_WIDTH-1:0] table_value_s3;
  reg [RECIPROCAL_WIDTH-1:0] reciprocal_s4;

  fu_puppi_reciprocal u_reciprocal (
      .reciprocal_index(table_index_s3),
      .reciprocal_value(table_value_s3)
  );

  always @(posedge clk) begin
    reciprocal_s4 <= table_value_s3;
  end

  // ---------------------------------------------------------------------------
  // Term multiply
  // ---------------------------------------------------------------------------
  // The term keeps the product above the reciprocal's fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_WIDTH-1:0] product_s4 = reference_pt2_s4 * reciprocal_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   TERM_WIDTH-1:0] term_s5;

  always @(posedge clk) begin
    term_s5 <= product_s4[PRODUCT_WIDTH-1:RECIPROCAL_SHIFT];
  end

  // ---------------------------------------------------------------------------
  // Saturating sum
  // ---------------------------------------------------------------------------
  wire [PUPPI_SUM_WIDTH-1:0] base_s5 = reference_first_s5 ? {PUPPI_SUM_WIDTH{1'b0}} : pair_sum_s6;
  wire [  PUPPI_SUM_WIDTH:0] total_s5 = {1'b0, base_s5} + {{(PUPPI_SUM_WIDTH + 1 - TERM_WIDTH) {1'b0}}, term_s5};
  wire overflow_s5 = total_s5[PUPPI_SUM_WIDTH];

  always @(posedge clk) begin
    pair_sum_s6 <= overflow_s5 ? {PUPPI_SUM_WIDTH{1'b1}} : total_s5[PUPPI_SUM_WIDTH-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_saturated_s6 <= 1'b0;
    end else begin
      pair_saturated_s6 <= overflow_s5 | (pair_saturated_s6 & ~reference_first_s5);
    end
  end

endmodule
