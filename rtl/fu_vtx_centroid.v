// =============================================================================
// fu_vtx_centroid.v
// Weighted z0 of both vertices by reciprocal and multiply
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_centroid #(
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    input wire clk,
    input wire rst_n,

    input wire                                           peak_done,
    input wire [                                    1:0] peak_valid,
    input wire [                 VTX_POSITION_WIDTH-1:0] peak_position0,
    input wire [                 VTX_POSITION_WIDTH-1:0] peak_position1,
    input wire [                      VTX_SUM_WIDTH-1:0] peak_sum0,
    input wire [                      VTX_SUM_WIDTH-1:0] peak_sum1,
    // The first bin of a window has weight zero in the moment, and the bins
    // arrive masked to the window width.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [VTX_WINDOW_MAXIMUM*VTX_GLOBAL_WIDTH-1:0] peak_bins0,
    input wire [VTX_WINDOW_MAXIMUM*VTX_GLOBAL_WIDTH-1:0] peak_bins1,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                 VTX_EVENT_ID_WIDTH-1:0] peak_event_id,
    input wire [                     VTX_FLAG_WIDTH-1:0] peak_flags,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                   VTX_WINDOW_WIDTH-1:0] peak_window,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [        OUTPUT_LINKS*VTX_MODE_WIDTH-1:0] peak_output_mode,

    output reg                                   centroid_done,
    output reg [                            1:0] centroid_valid,
    output reg [               VTX_Z0_WIDTH-1:0] centroid_z0_0,
    output reg [               VTX_Z0_WIDTH-1:0] centroid_z0_1,
    output reg [              VTX_SUM_WIDTH-1:0] centroid_sum0,
    output reg [              VTX_SUM_WIDTH-1:0] centroid_sum1,
    output reg [         VTX_EVENT_ID_WIDTH-1:0] centroid_event_id,
    output reg [             VTX_FLAG_WIDTH-1:0] centroid_flags,
    output reg [OUTPUT_LINKS*VTX_MODE_WIDTH-1:0] centroid_output_mode
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EXPONENT_WIDTH = 5;
  localparam WINDOW_BINS_WIDTH = VTX_WINDOW_MAXIMUM * VTX_GLOBAL_WIDTH;
  localparam MOMENT_BINS_WIDTH = WINDOW_BINS_WIDTH - VTX_GLOBAL_WIDTH;
  localparam NORMAL_WIDTH = VTX_SUM_WIDTH + VTX_RECIPROCAL_INDEX_WIDTH;
  localparam PRODUCT_WIDTH = VTX_MOMENT_WIDTH + VTX_RECIPROCAL_WIDTH;
  localparam DIGITS = VTX_RECIPROCAL_WIDTH / 2 + 1;
  localparam ROW_WIDTH = VTX_MOMENT_WIDTH + 2;
  localparam PHASE_WIDTH = 3;

  // The rounding keeps only F >> 3, because z8 + 4 = 8 * (4p - 510) + F
  // with the origin 4084 - 4 a multiple of 8. F >> 3 is at most 4(W - 1),
  // since M <= (W - 1) S.
  localparam STEP_WIDTH = 4;
  localparam STEP_SHIFT = VTX_RECIPROCAL_SHIFT + VTX_CENTROID_FRACTION;
  localparam KEPT_WIDTH = PRODUCT_WIDTH - STEP_SHIFT;
  localparam ROUNDING = 1 << (VTX_CENTROID_FRACTION - 1);
  localparam ORIGIN_UNITS = (VTX_CENTROID_ORIGIN - ROUNDING) >> VTX_CENTROID_FRACTION;
  localparam [VTX_Z0_WIDTH-1:0] UNITS_ORIGIN = ORIGIN_UNITS[VTX_Z0_WIDTH-1:0];

  `include "fu_vtx_phase.vh"

  // Vertex 1 runs one cycle behind vertex 0 and leaves the last of the five
  // stages in LOAD_PHASE, when every result is loaded at once. Vertex 0
  // leaves it in HOLD_PHASE.
  localparam STAGES = 5;
  localparam LOAD_DELAY = VTX_CENTROID_DONE_OFFSET - VTX_PEAK_DONE_OFFSET - 1;
  localparam [PHASE_WIDTH-1:0] LOAD_PHASE = phase_value(LOAD_DELAY);
  localparam [PHASE_WIDTH-1:0] HOLD_PHASE = phase_value(LOAD_DELAY - 1);
  localparam [PHASE_WIDTH-1:0] SECOND_NORMALISE = phase_value(LOAD_DELAY - STAGES + 1);
  localparam [PHASE_WIDTH-1:0] SECOND_MOMENT = phase_value(LOAD_DELAY - STAGES + 2);

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  reg                    phase_active;
  reg  [PHASE_WIDTH-1:0] phase_count;

  wire                   load = phase_active & (phase_count == LOAD_PHASE);
  wire                   hold = phase_active & (phase_count == HOLD_PHASE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_active <= 1'b0;
      phase_count  <= {PHASE_WIDTH{1'b0}};
    end else if (peak_done) begin
      phase_active <= 1'b1;
      phase_count  <= {{(PHASE_WIDTH - 1) {1'b0}}, 1'b1};
    end else if (phase_active) begin
      phase_active <= ~load;
      phase_count  <= phase_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Normalise
  // ---------------------------------------------------------------------------
  function [EXPONENT_WIDTH-1:0] leading_one;
    input [VTX_SUM_WIDTH-1:0] value;
    integer bit_index;
    begin
      leading_one = {EXPONENT_WIDTH{1'b0}};
      for (bit_index = 0; bit_index < VTX_SUM_WIDTH; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_one = bit_index[EXPONENT_WIDTH-1:0];
        end
      end
    end
  endfunction

  reg [VTX_RECIPROCAL_INDEX_WIDTH-1:0] index_s1;
  reg [EXPONENT_WIDTH-1:0] exponent_s1;

  wire [VTX_SUM_WIDTH-1:0] sum_s0 = (phase_count == SECOND_NORMALISE) ? peak_sum1 : peak_sum0;
  wire [EXPONENT_WIDTH-1:0] exponent_s0 = leading_one(sum_s0);

  // Shifting S with eight zeros below it right by e puts its leading one at
  // bit 8, which is n, and the bits below are the table index.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NORMAL_WIDTH-1:0] normal_s0 = {sum_s0, {VTX_RECIPROCAL_INDEX_WIDTH{1'b0}}} >> exponent_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    index_s1    <= normal_s0[VTX_RECIPROCAL_INDEX_WIDTH-1:0];
    exponent_s1 <= exponent_s0;
  end

  // ---------------------------------------------------------------------------
  // Reciprocal and moment
  // ---------------------------------------------------------------------------
  wire [VTX_RECIPROCAL_WIDTH-1:0] reciprocal_s1;

  fu_vtx_reciprocal u_reciprocal (
      .reciprocal_index(index_s1),
      .reciprocal_value(reciprocal_s1)
  );

  wire [MOMENT_BINS_WIDTH-1:0] bins_s1 = (phase_count == SECOND_MOMENT) ?
      peak_bins1[WINDOW_BINS_WIDTH-1:VTX_GLOBAL_WIDTH] : peak_bins0[WINDOW_BINS_WIDTH-1:VTX_GLOBAL_WIDTH];
  wire [VTX_GLOBAL_WIDTH-1:0] bin1_s1 = bins_s1[0*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH];
  wire [VTX_GLOBAL_WIDTH-1:0] bin2_s1 = bins_s1[1*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH];
  wire [VTX_GLOBAL_WIDTH-1:0] bin3_s1 = bins_s1[2*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH];
  wire [VTX_MOMENT_WIDTH-1:0] moment_s1 = {3'b000, bin1_s1} + {2'b00, bin2_s1, 1'b0}
                                        + {2'b00, bin3_s1, 1'b0} + {3'b000, bin3_s1};

  reg [VTX_RECIPROCAL_WIDTH-1:0] reciprocal_s2;
  reg [VTX_MOMENT_WIDTH-1:0] moment_s2;
  reg [EXPONENT_WIDTH-1:0] exponent_s2;

  always @(posedge clk) begin
    reciprocal_s2 <= reciprocal_s1;
    moment_s2     <= moment_s1;
    exponent_s2   <= exponent_s1;
  end

  // ---------------------------------------------------------------------------
  // Multiply
  // ---------------------------------------------------------------------------
  // Radix-4 Booth rows of M or 2M, one per digit of the reciprocal. A
  // negative row is inverted, with its one added at its lowest column, and
  // carries its sign as an inverted top bit, whose constant is taken off the
  // sum. Product bits below 13 reach F >> 3 only through their carries.
  function [PRODUCT_WIDTH-1:0] sign_constant;
    input integer sign_column;
    integer digit;
    begin
      sign_constant = {PRODUCT_WIDTH{1'b0}};
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin
        if (sign_column + 2 * digit < PRODUCT_WIDTH) begin
          sign_constant[sign_column+2*digit] = 1'b1;
        end
      end
    end
  endfunction

  localparam [PRODUCT_WIDTH-1:0] SIGN_CONSTANT = sign_constant(ROW_WIDTH - 1);

  wire [2*DIGITS:0] recoded_s2 = {
    {(2 * DIGITS - VTX_RECIPROCAL_WIDTH) {1'b0}}, reciprocal_s2, 1'b0
  };
  wire [PRODUCT_WIDTH-1:0] row_sum_s2[0:DIGITS];

  assign row_sum_s2[0] = {PRODUCT_WIDTH{1'b0}} - SIGN_CONSTANT;

  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_row
      wire [2:0] code = recoded_s2[2*digit+:3];
      wire negative = code[2] & ~(code[1] & code[0]);
      wire single = code[1] ^ code[0];
      wire double = (code[2] & ~code[1] & ~code[0]) | (~code[2] & code[1] & code[0]);
      wire [ROW_WIDTH-2:0] magnitude = ({1'b0, moment_s2} & {(ROW_WIDTH - 1) {single}})
                                     | ({moment_s2, 1'b0} & {(ROW_WIDTH - 1) {double}});
      wire [ROW_WIDTH-1:0] row = {~negative, magnitude ^ {(ROW_WIDTH - 1) {negative}}};
      wire [PRODUCT_WIDTH-1:0] placed = {{(PRODUCT_WIDTH - ROW_WIDTH) {1'b0}}, row} << (2 * digit);
      wire [PRODUCT_WIDTH-1:0] increment = {{(PRODUCT_WIDTH - 1) {1'b0}}, negative} << (2 * digit);

      assign row_sum_s2[digit+1] = row_sum_s2[digit] + placed + increment;
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_WIDTH-1:0] product_s2 = row_sum_s2[DIGITS];
  /* verilator lint_on UNUSEDSIGNAL */

  reg [KEPT_WIDTH-1:0] product_s3;
  reg [EXPONENT_WIDTH-1:0] exponent_s3;

  always @(posedge clk) begin
    product_s3  <= product_s2[PRODUCT_WIDTH-1:STEP_SHIFT];
    exponent_s3 <= exponent_s2;
  end

  // Only four bits of the quotient can be set.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KEPT_WIDTH-1:0] shifted_s3 = product_s3 >> exponent_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [STEP_WIDTH-1:0] step_s4;

  always @(posedge clk) begin
    step_s4 <= shifted_s3[STEP_WIDTH-1:0];
  end

  // ---------------------------------------------------------------------------
  // Position
  // ---------------------------------------------------------------------------
  // z = 4p - 510 + (F >> 3) lies in -510 to 510, because p <= 256 - W and
  // F >> 3 <= 4(W - 1), so the clamp to -511 to 511 of the rule never
  // applies and is not built. The sum is taken modulo 1,024.
  wire [VTX_POSITION_WIDTH-1:0] position_s4 = load ? peak_position1 : peak_position0;
  wire [VTX_Z0_WIDTH-1:0] units_s4 = {position_s4, 2'b00} + {{(VTX_Z0_WIDTH - STEP_WIDTH) {1'b0}}, step_s4};
  wire [VTX_Z0_WIDTH-1:0] z0_s4 = units_s4 - UNITS_ORIGIN;

  reg [VTX_Z0_WIDTH-1:0] z0_first;

  always @(posedge clk) begin
    if (hold) begin
      z0_first <= z0_s4;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centroid_done  <= 1'b0;
      centroid_valid <= 2'b00;
    end else begin
      centroid_done <= load;
      if (load) begin
        centroid_valid <= peak_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      centroid_z0_0        <= z0_first & {VTX_Z0_WIDTH{peak_valid[0]}};
      centroid_z0_1        <= z0_s4 & {VTX_Z0_WIDTH{peak_valid[1]}};
      centroid_sum0        <= peak_sum0;
      centroid_sum1        <= peak_sum1;
      centroid_event_id    <= peak_event_id;
      centroid_flags       <= peak_flags;
      centroid_output_mode <= peak_output_mode;
    end
  end

endmodule
