// =============================================================================
// fu_jet_sums_cordic.v
// Vectoring CORDIC with gain removal and angle mapping
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_sums_cordic (
    input wire clk,
    input wire rst_n,

    input wire                        cordic_start,
    input wire [JET_VECTOR_WIDTH-1:0] cordic_x,
    input wire [JET_VECTOR_WIDTH-1:0] cordic_y,

    output reg                      cordic_busy,
    output wire                     cordic_done,
    output wire [ JET_PT_WIDTH-1:0] cordic_magnitude,
    output reg  [JET_PHI_WIDTH-1:0] cordic_angle,
    output wire                     cordic_saturate
);

  // The field file is sized by the block parameters, which the engine does
  // not depend on.
  localparam REGIONS = `FU_JET_REGIONS;
  localparam KEPT = `FU_JET_KEPT;

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam INDEX_WIDTH = 4;
  localparam ANGLE_WIDTH = JET_CORDIC_ANGLE_WIDTH;
  localparam TURN_WIDTH = ANGLE_WIDTH - JET_CORDIC_ANGLE_FRACTION;
  localparam QUADRANT_WIDTH = 9;
  localparam ANGLE_ROUNDING = 1 << (JET_CORDIC_ANGLE_FRACTION - 1);
  localparam [INDEX_WIDTH-1:0] LAST_ITERATION = JET_CORDIC_ITERATIONS - 1;
  localparam [TURN_WIDTH-1:0] QUADRANT_LIMIT = JET_PHI_QUADRANT;
  localparam [JET_PHI_WIDTH-1:0] HALF_TURN = JET_PHI_HALF_TURN;
  localparam [JET_PHI_WIDTH-1:0] FULL_TURN = JET_PHI_STEPS;

  // Gain removal by the set bits of 39,797, least significant first: 0, 2,
  // 4, 5, 6, 8, 9, 11, 12 and 15. Each step adds x and shifts right to the
  // next bit's weight, and the last shift reaches 2^20. The sum starts at
  // 2^19, the rounding term, so it ends at (x * 39,797 + 2^19) >> 20 exactly,
  // because every bit of the product is added at or above the weight of the
  // bits already dropped. Sums stay below 2^22.
  localparam PRODUCT_X_WIDTH = 21;
  localparam PRODUCT_WIDTH = 22;
  localparam MAGNITUDE_WIDTH = JET_PT_WIDTH + 1;
  localparam STEP_WIDTH = 4;
  localparam [STEP_WIDTH-1:0] FIRST_STEP = 1;
  localparam [STEP_WIDTH-1:0] LAST_STEP = 9;
  localparam FIRST_SHIFT = 2;
  localparam [PRODUCT_WIDTH-1:0] PRODUCT_ROUNDING = 1 << (JET_CORDIC_GAIN_SHIFT - 1);

  // ---------------------------------------------------------------------------
  // Load
  // ---------------------------------------------------------------------------
  wire                        x_negative = cordic_x[JET_VECTOR_WIDTH-1];
  wire                        y_negative = cordic_y[JET_VECTOR_WIDTH-1];
  wire [JET_VECTOR_WIDTH-1:0] x_absolute = x_negative ? -cordic_x : cordic_x;
  wire [JET_VECTOR_WIDTH-1:0] y_absolute = y_negative ? -cordic_y : cordic_y;

  reg  [JET_CORDIC_WIDTH-1:0] iterate_x;
  reg  [JET_CORDIC_WIDTH-1:0] iterate_y;
  reg  [     ANGLE_WIDTH-1:0] iterate_z;
  reg  [     INDEX_WIDTH-1:0] iterate_index;
  reg                         iterate_finish;
  reg                         vector_x_negative;
  reg                         vector_y_negative;
  reg                         vector_zero;

  // ---------------------------------------------------------------------------
  // Iteration
  // ---------------------------------------------------------------------------
  // Table A_i
  function [ANGLE_WIDTH-2:0] angle_step;
    input [INDEX_WIDTH-1:0] index;
    begin
      case (index)
        4'd0:    angle_step = 15'd11520;
        4'd1:    angle_step = 15'd6801;
        4'd2:    angle_step = 15'd3593;
        4'd3:    angle_step = 15'd1824;
        4'd4:    angle_step = 15'd916;
        4'd5:    angle_step = 15'd458;
        4'd6:    angle_step = 15'd229;
        4'd7:    angle_step = 15'd115;
        4'd8:    angle_step = 15'd57;
        4'd9:    angle_step = 15'd29;
        4'd10:   angle_step = 15'd14;
        default: angle_step = 15'd7;
      endcase
    end
  endfunction

  function integer angle_total;
    input integer iterations;
    integer index;
    begin
      angle_total = 0;
      for (index = 0; index < iterations; index = index + 1) begin
        angle_total = angle_total +
            {{(32 - ANGLE_WIDTH + 1) {1'b0}}, angle_step(index[INDEX_WIDTH-1:0])};
      end
    end
  endfunction

  localparam ANGLE_OFFSET = ANGLE_ROUNDING - angle_total(JET_CORDIC_ITERATIONS);
  localparam [ANGLE_WIDTH-1:0] ANGLE_START = ANGLE_OFFSET[ANGLE_WIDTH-1:0];

  wire [ANGLE_WIDTH-2:0] step_angle = angle_step(iterate_index);

  // With sigma_i = 2b_i - 1, z_12 + 32 = 32 - sum(A_i) + sum(b_i * 2A_i), so
  // the angle register starts at 32 - 25,563 and only adds 2A_i when y_i >= 0.
  wire clockwise = ~iterate_y[JET_CORDIC_WIDTH-1];
  // The shifted operands are zero while idle, so the registers hold.
  wire [JET_CORDIC_WIDTH-1:0] busy_mask = {JET_CORDIC_WIDTH{cordic_busy}};
  wire [JET_CORDIC_WIDTH-1:0] y_floor = $signed(iterate_y) >>> iterate_index;
  wire [JET_CORDIC_WIDTH-1:0] x_shifted = (iterate_x >> iterate_index) & busy_mask;
  wire [JET_CORDIC_WIDTH-1:0] y_shifted = y_floor & busy_mask;

  wire [JET_CORDIC_WIDTH-1:0] x_step = clockwise ? iterate_x + y_shifted : iterate_x - y_shifted;
  wire [JET_CORDIC_WIDTH-1:0] y_step = clockwise ? iterate_y - x_shifted : iterate_y + x_shifted;
  wire [ANGLE_WIDTH-1:0] z_addend = {step_angle, 1'b0} & {ANGLE_WIDTH{clockwise && cordic_busy}};
  wire [ANGLE_WIDTH-1:0] z_step = iterate_z + z_addend;
  wire                        vector_is_zero = (cordic_x == {JET_VECTOR_WIDTH{1'b0}})
                                             && (cordic_y == {JET_VECTOR_WIDTH{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iterate_index     <= {INDEX_WIDTH{1'b0}};
      cordic_busy       <= 1'b0;
      iterate_finish    <= 1'b0;
      vector_x_negative <= 1'b0;
      vector_y_negative <= 1'b0;
      vector_zero       <= 1'b0;
    end else if (cordic_start) begin
      iterate_index     <= {INDEX_WIDTH{1'b0}};
      cordic_busy       <= 1'b1;
      iterate_finish    <= 1'b0;
      vector_x_negative <= x_negative;
      vector_y_negative <= y_negative;
      vector_zero       <= vector_is_zero;
    end else begin
      iterate_finish <= cordic_busy && (iterate_index == LAST_ITERATION);
      if (cordic_busy) begin
        iterate_index <= iterate_index + 1'b1;
        cordic_busy   <= (iterate_index != LAST_ITERATION);
      end
    end
  end

  always @(posedge clk) begin
    if (cordic_start) begin
      iterate_x <= {{(JET_CORDIC_WIDTH - JET_VECTOR_WIDTH) {1'b0}}, x_absolute};
      iterate_y <= {{(JET_CORDIC_WIDTH - JET_VECTOR_WIDTH) {1'b0}}, y_absolute};
      iterate_z <= ANGLE_START;
    end else begin
      iterate_x <= x_step;
      iterate_y <= y_step;
      iterate_z <= z_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Angle
  // ---------------------------------------------------------------------------
  wire [TURN_WIDTH-1:0] turn = iterate_z[ANGLE_WIDTH-1:JET_CORDIC_ANGLE_FRACTION];
  wire turn_negative = turn[TURN_WIDTH-1];
  wire turn_above = ~turn_negative && (turn > QUADRANT_LIMIT);

  reg [QUADRANT_WIDTH-1:0] quadrant_angle;

  always @(*) begin
    if (turn_negative) begin
      quadrant_angle = {QUADRANT_WIDTH{1'b0}};
    end else if (turn_above) begin
      quadrant_angle = QUADRANT_LIMIT[QUADRANT_WIDTH-1:0];
    end else begin
      quadrant_angle = turn[QUADRANT_WIDTH-1:0];
    end
  end

  // Base 0, 720 or 1,440, less t where exactly one component is negative.
  // 1,440 - 0 is the only result that reaches 1,440.
  wire [JET_PHI_WIDTH-1:0] angle_base = vector_x_negative ? HALF_TURN
                                      : (vector_y_negative ? FULL_TURN : {JET_PHI_WIDTH{1'b0}});
  wire [JET_PHI_WIDTH-1:0] angle_offset = {
    {(JET_PHI_WIDTH - QUADRANT_WIDTH) {1'b0}}, quadrant_angle
  };
  wire [JET_PHI_WIDTH-1:0] angle_mapped = (vector_x_negative ^ vector_y_negative) ?
      angle_base - angle_offset : angle_base + angle_offset;
  wire angle_wrap = ~vector_x_negative && vector_y_negative
                  && (quadrant_angle == {QUADRANT_WIDTH{1'b0}});
  wire [JET_PHI_WIDTH-1:0] angle_final = (vector_zero || angle_wrap) ? {JET_PHI_WIDTH{1'b0}}
                                                                     : angle_mapped;

  // ---------------------------------------------------------------------------
  // Magnitude
  // ---------------------------------------------------------------------------
  // x_12 at or above 2^21 gives more than 65,535 for certain, so the
  // multiply takes 21 bits and the rest only saturates.
  wire x_large = |iterate_x[JET_CORDIC_WIDTH-1:PRODUCT_X_WIDTH];
  wire [PRODUCT_WIDTH-1:0] x_final = {
    {(PRODUCT_WIDTH - PRODUCT_X_WIDTH) {1'b0}}, iterate_x[PRODUCT_X_WIDTH-1:0]
  };
  wire [PRODUCT_WIDTH-1:0] first_sum = PRODUCT_ROUNDING + x_final;

  reg [PRODUCT_X_WIDTH-1:0] product_x;
  reg product_large;
  reg [PRODUCT_WIDTH-1:0] product_sum;
  reg [STEP_WIDTH-1:0] product_step;
  reg product_busy;

  wire [PRODUCT_WIDTH-1:0] product_addend = {{(PRODUCT_WIDTH - PRODUCT_X_WIDTH) {1'b0}}, product_x};
  wire [PRODUCT_WIDTH-1:0] product_total = product_sum + product_addend;
  reg [PRODUCT_WIDTH-1:0] product_next;

  // Shift to the next set bit after steps 1 to 9
  always @(*) begin
    case (product_step)
      4'd1, 4'd4, 4'd6: product_next = product_total >> 2;
      4'd2, 4'd3, 4'd5, 4'd7: product_next = product_total >> 1;
      4'd8: product_next = product_total >> 3;
      default: product_next = product_total >> 5;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_step <= {STEP_WIDTH{1'b0}};
      product_busy <= 1'b0;
    end else if (iterate_finish) begin
      product_step <= FIRST_STEP;
      product_busy <= 1'b1;
    end else if (product_busy) begin
      product_step <= product_step + 1'b1;
      product_busy <= ~cordic_done;
    end
  end

  // The sum runs on after the last step and settles. Only the done cycle is
  // read.
  always @(posedge clk) begin
    if (iterate_finish) begin
      product_x     <= iterate_x[PRODUCT_X_WIDTH-1:0];
      product_large <= x_large;
      product_sum   <= first_sum >> FIRST_SHIFT;
      cordic_angle  <= angle_final;
    end else begin
      product_sum <= product_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // The results are valid in the cycle of cordic_done only, except the angle,
  // which holds until the next vector finishes its iterations.
  wire [MAGNITUDE_WIDTH-1:0] magnitude = product_next[MAGNITUDE_WIDTH-1:0];

  assign cordic_done = product_busy && (product_step == LAST_STEP);
  assign cordic_saturate = product_large || magnitude[JET_PT_WIDTH];
  assign cordic_magnitude = cordic_saturate ? JET_SUM_MAXIMUM[JET_PT_WIDTH-1:0]
                                            : magnitude[JET_PT_WIDTH-1:0];

endmodule
