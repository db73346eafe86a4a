// =============================================================================
// fu_link_lane.v
// One dR2 lane of the linker
// =============================================================================

module fu_link_lane (
    clk,
    track_eta_s1,
    track_phi_s1,
    lane_eta_s1,
    lane_phi_s1,
    lane_distance_s3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Saturation to the delta limit is an all-ones clamp, which holds because
  // the limit is one below a power of two.
  localparam MAGNITUDE_WIDTH = $clog2(DELTA_LIMIT + 1);
  localparam DIFFERENCE_WIDTH = COORD_WIDTH + 1;
  localparam SQUARE_WIDTH = 2 * MAGNITUDE_WIDTH;

  input wire clk;
  input wire [COORD_WIDTH-1:0] track_eta_s1;
  input wire [COORD_WIDTH-1:0] track_phi_s1;
  input wire [COORD_WIDTH-1:0] lane_eta_s1;
  input wire [COORD_WIDTH-1:0] lane_phi_s1;
  output reg [DR2_WIDTH-1:0] lane_distance_s3;

  function [MAGNITUDE_WIDTH-1:0] saturated_magnitude;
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

  // Row r of a folded square holds x[r] at weight 2r and x[r] & x[c] at
  // weight r + c + 1 for every c above r, which halves the partial products.
  function [SQUARE_WIDTH-1:0] square_row;
    input [MAGNITUDE_WIDTH-1:0] value;
    input integer row;
    reg [SQUARE_WIDTH-1:0] pattern;
    integer column;
    begin
      pattern = {SQUARE_WIDTH{1'b0}};
      pattern[2*row] = 1'b1;
      for (column = row + 1; column < MAGNITUDE_WIDTH; column = column + 1) begin
        pattern[row+column+1] = value[column];
      end
      square_row = value[row] ? pattern : {SQUARE_WIDTH{1'b0}};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Saturated deltas
  // ---------------------------------------------------------------------------
  reg [MAGNITUDE_WIDTH-1:0] eta_magnitude_s2;
  reg [MAGNITUDE_WIDTH-1:0] phi_magnitude_s2;

  always @(posedge clk) begin
    eta_magnitude_s2 <= saturated_magnitude(track_eta_s1, lane_eta_s1);
    phi_magnitude_s2 <= saturated_magnitude(track_phi_s1, lane_phi_s1);
  end

  // ---------------------------------------------------------------------------
  // Squared distance
  // ---------------------------------------------------------------------------
  // Both squares go into one adder tree
  reg     [DR2_WIDTH-1:0] distance_s2;
  integer                 row;

  always @(*) begin
    distance_s2 = {DR2_WIDTH{1'b0}};
    for (row = 0; row < MAGNITUDE_WIDTH; row = row + 1) begin
      distance_s2 = distance_s2 + {1'b0, square_row(eta_magnitude_s2, row)} +
          {1'b0, square_row(phi_magnitude_s2, row)};
    end
  end

  always @(posedge clk) begin
    lane_distance_s3 <= distance_s2;
  end

endmodule
