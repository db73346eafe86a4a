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
  localparam HALF_WIDTH = VTX_MOMENT_WIDTH / 2;
  localparam PARTIAL_WIDTH = HALF_WIDTH + VTX_RECIPROCAL_WIDTH;
  localparam PRODUCT_WIDTH = VTX_MOMENT_WIDTH + VTX_RECIPROCAL_WIDTH;
  localparam PHASE_WIDTH = 3;

  // The rounding keeps only F >> 3, because z8 + 4 = 8 * (4p - 510) + F
  // with the origin 4084 - 4 a multiple of 8. F >> 3 is at most 4(W - 1),
  // since M <= (W - 1) S.
  localparam STEP_WIDTH = 4;
  localparam STEP_SHIFT = VTX_RECIPROCAL_SHIFT + VTX_CENTROID_FRACTION;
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
  // The 20 x 15 product is split into two 10 x 15 halves, added one stage
  // later, to meet the clock at the slow corner.
  reg [ PARTIAL_WIDTH-1:0] product_low_s3;
  reg [ PARTIAL_WIDTH-1:0] product_high_s3;
  reg [EXPONENT_WIDTH-1:0] exponent_s3;

  always @(posedge clk) begin
    product_low_s3  <= moment_s2[HALF_WIDTH-1:0] * reciprocal_s2;
    product_high_s3 <= moment_s2[VTX_MOMENT_WIDTH-1:HALF_WIDTH] * reciprocal_s2;
    exponent_s3     <= exponent_s2;
  end

  wire [PRODUCT_WIDTH-1:0] product_s3 = {{HALF_WIDTH{1'b0}}, product_low_s3}
                                      + {product_high_s3, {HALF_WIDTH{1'b0}}};
  // Only four bits of the quotient can be set.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_WIDTH-1:0] shifted_s3 = product_s3 >> exponent_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [STEP_WIDTH-1:0] step_s4;

  always @(posedge clk) begin
    step_s4 <= shifted_s3[STEP_SHIFT+:STEP_WIDTH];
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
