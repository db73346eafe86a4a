// =============================================================================
// fu_jet_cone.v
// Two-stage cone test of a candidate against a seed
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_cone (
    input wire clk,

    input wire [    JET_ETA_WIDTH-1:0] cone_candidate_eta,
    input wire [    JET_PHI_WIDTH-1:0] cone_candidate_phi,
    input wire [    JET_ETA_WIDTH-1:0] cone_seed_eta,
    input wire [    JET_PHI_WIDTH-1:0] cone_seed_phi,
    input wire [JET_CONE_R2_WIDTH-1:0] cone_r2,

    output reg cone_inside
);

  // The field file sizes its event tables by the block sizes, which the cone
  // test does not depend on.
  localparam REGIONS = `FU_JET_REGIONS;
  localparam KEPT = `FU_JET_KEPT;

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MAGNITUDE_WIDTH = $clog2(JET_DELTA_LIMIT);
  localparam ETA_DELTA_WIDTH = JET_ETA_WIDTH + 1;
  localparam PHI_DELTA_WIDTH = JET_PHI_WIDTH + 1;
  localparam SQUARE_WIDTH = 2 * MAGNITUDE_WIDTH;
  localparam MARGIN_WIDTH = SQUARE_WIDTH + 2;
  localparam ETA_HIGH_WIDTH = ETA_DELTA_WIDTH - MAGNITUDE_WIDTH;
  localparam PHI_HIGH_WIDTH = PHI_DELTA_WIDTH - MAGNITUDE_WIDTH;

  localparam signed [PHI_DELTA_WIDTH-1:0] PHI_WRAP_DOWN_FIRST = JET_PHI_STEPS - JET_DELTA_LIMIT + 1;
  localparam signed [PHI_DELTA_WIDTH-1:0] PHI_WRAP_UP_FIRST = -PHI_WRAP_DOWN_FIRST;
  localparam integer PHI_TURN_REMAINDER = JET_PHI_STEPS % JET_DELTA_LIMIT;
  localparam [MAGNITUDE_WIDTH-1:0] PHI_TURN_LOW = PHI_TURN_REMAINDER[MAGNITUDE_WIDTH-1:0];
  localparam [MAGNITUDE_WIDTH-1:0] MAGNITUDE_ZERO = 0;
  localparam [MAGNITUDE_WIDTH-2:0] MAGNITUDE_PAD = 0;
  localparam [MARGIN_WIDTH-1:0] MARGIN_ONE = 1;

  generate
    if (JET_CONE_LATENCY != 2 || JET_DELTA_LIMIT != (1 << MAGNITUDE_WIDTH)
        || JET_CONE_R2_WIDTH != SQUARE_WIDTH) begin : g_size_check
      fu_jet_cone_sizes_differ_from_its_two_stages u_size_check ();
    end
  endgenerate

  // Partial products of one square that carry the given low bit
  function [SQUARE_WIDTH-1:0] square_row;
    input [MAGNITUDE_WIDTH-1:0] magnitude;
    input integer row;
    integer column;
    begin
      square_row = {SQUARE_WIDTH{1'b0}};
      square_row[2*row] = magnitude[row];
      for (column = row + 1; column < MAGNITUDE_WIDTH; column = column + 1) begin
        square_row[row+column+1] = magnitude[row] & magnitude[column];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: differences and their magnitudes
  // ---------------------------------------------------------------------------
  // A difference of magnitude 128 or more lies in no cone, so only the low
  // seven bits of a near difference go on to the squares.
  wire [ETA_DELTA_WIDTH-1:0] eta_delta_c1 = {cone_candidate_eta[JET_ETA_WIDTH-1], cone_candidate_eta}
                                          - {cone_seed_eta[JET_ETA_WIDTH-1], cone_seed_eta};
  wire [ETA_HIGH_WIDTH-1:0] eta_high_c1 = eta_delta_c1[ETA_DELTA_WIDTH-1:MAGNITUDE_WIDTH];
  wire [MAGNITUDE_WIDTH-1:0] eta_low_c1 = eta_delta_c1[MAGNITUDE_WIDTH-1:0];
  wire eta_negative_c1 = eta_delta_c1[ETA_DELTA_WIDTH-1];
  wire eta_near_c1 = (eta_high_c1 == {ETA_HIGH_WIDTH{1'b0}})
                   | ((eta_high_c1 == {ETA_HIGH_WIDTH{1'b1}}) & (|eta_low_c1));
  wire [MAGNITUDE_WIDTH-1:0] eta_magnitude_c1 = eta_negative_c1 ? -eta_low_c1 : eta_low_c1;

  // Both phi lie in 0 to 1439, so the raw difference lies in -1439 to 1439.
  // It is near directly within -127 to 127, and near across the wrap from
  // 1313 up (wrapped down by 1440) or from -1313 down (wrapped up). Only the
  // low seven bits of the wrapped difference are formed, where 1440 is 32,
  // and the magnitude is the sign-corrected sum of them.
  wire [PHI_DELTA_WIDTH-1:0] phi_delta_c1 = {1'b0, cone_candidate_phi} - {1'b0, cone_seed_phi};
  wire signed [PHI_DELTA_WIDTH-1:0] phi_signed_c1 = phi_delta_c1;
  wire [PHI_HIGH_WIDTH-1:0] phi_high_c1 = phi_delta_c1[PHI_DELTA_WIDTH-1:MAGNITUDE_WIDTH];
  wire [MAGNITUDE_WIDTH-1:0] phi_low_c1 = phi_delta_c1[MAGNITUDE_WIDTH-1:0];
  wire phi_direct_up_c1 = phi_high_c1 == {PHI_HIGH_WIDTH{1'b0}};
  wire phi_direct_down_c1 = (phi_high_c1 == {PHI_HIGH_WIDTH{1'b1}}) & (|phi_low_c1);
  wire phi_wrap_down_c1 = phi_signed_c1 >= PHI_WRAP_DOWN_FIRST;
  wire phi_wrap_up_c1 = phi_signed_c1 <= PHI_WRAP_UP_FIRST;
  wire phi_wrap_c1 = phi_wrap_down_c1 | phi_wrap_up_c1;
  wire phi_near_c1 = phi_direct_up_c1 | phi_direct_down_c1 | phi_wrap_c1;
  wire phi_negative_c1 = phi_direct_down_c1 | phi_wrap_down_c1;
  wire [MAGNITUDE_WIDTH-1:0] phi_magnitude_c1 = (phi_low_c1 ^ {MAGNITUDE_WIDTH{phi_negative_c1}})
                                              + (phi_wrap_c1 ? PHI_TURN_LOW : MAGNITUDE_ZERO)
                                              + {MAGNITUDE_PAD, phi_negative_c1};

  reg [MAGNITUDE_WIDTH-1:0] eta_magnitude_c2;
  reg [MAGNITUDE_WIDTH-1:0] phi_magnitude_c2;
  reg near_c2;
  reg [JET_CONE_R2_WIDTH-1:0] r2_c2;

  always @(posedge clk) begin
    eta_magnitude_c2 <= eta_magnitude_c1;
    phi_magnitude_c2 <= phi_magnitude_c1;
    near_c2          <= eta_near_c1 & phi_near_c1;
    r2_c2            <= cone_r2;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: squares, sum and compare
  // ---------------------------------------------------------------------------
  // The squares and the complement of CONE_R2 go into one sum, so that
  // margin = d_eta^2 + d_phi^2 + 2^14 - CONE_R2 and the candidate is inside
  // exactly when the margin is below 2^14. Synthesis builds one carry-save
  // tree from it, with only the top carries of the final adder.
  reg     [MARGIN_WIDTH-1:0] margin_c2;
  integer                    row;

  always @(*) begin
    margin_c2 = {2'b00, ~r2_c2} + MARGIN_ONE;
    for (row = 0; row < MAGNITUDE_WIDTH; row = row + 1) begin
      margin_c2 = margin_c2 + {2'b00, square_row(eta_magnitude_c2, row)} +
          {2'b00, square_row(phi_magnitude_c2, row)};
    end
  end

  always @(posedge clk) begin
    cone_inside <= near_c2 & (margin_c2[MARGIN_WIDTH-1:SQUARE_WIDTH] == 2'b00);
  end

endmodule
