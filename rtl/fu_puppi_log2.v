// =============================================================================
// fu_puppi_log2.v
// Fixed-point log2 of a PUPPI sum
// =============================================================================

module fu_puppi_log2 (
    clk,
    sum_w1,
    log2_w2,
    zero_w2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EXPONENT_WIDTH = LOG2_WIDTH - LOG2_FRACTION;
  localparam EXTENDED_WIDTH = PUPPI_SUM_WIDTH + LOG2_FRACTION;

  input wire clk;
  input wire [PUPPI_SUM_WIDTH-1:0] sum_w1;
  output wire [LOG2_WIDTH-1:0] log2_w2;
  output reg zero_w2;

  // ---------------------------------------------------------------------------
  // Leading one and mantissa
  // ---------------------------------------------------------------------------
  // Zeros below the sum give the mantissa of a sum under 64 without a
  // separate shift direction.
  wire    [EXTENDED_WIDTH-1:0] extended_w1 = {sum_w1, {LOG2_FRACTION{1'b0}}};

  reg     [EXPONENT_WIDTH-1:0] exponent_w1;
  reg     [ LOG2_FRACTION-1:0] mantissa_w1;
  integer                      bit_index;

  always @(*) begin
    exponent_w1 = {EXPONENT_WIDTH{1'b0}};
    mantissa_w1 = {LOG2_FRACTION{1'b0}};
    for (bit_index = 0; bit_index < PUPPI_SUM_WIDTH; bit_index = bit_index + 1) begin
      if (sum_w1[bit_index]) begin
        exponent_w1 = bit_index[EXPONENT_WIDTH-1:0];
        mantissa_w1 = extended_w1[bit_index+LOG2_FRACTION-1-:LOG2_FRACTION];
      end
    end
  end

  reg [EXPONENT_WIDTH-1:0] exponent_w2;
  reg [ LOG2_FRACTION-1:0] mantissa_w2;

  always @(posedge clk) begin
    exponent_w2 <= exponent_w1;
    mantissa_w2 <= mantissa_w1;
    zero_w2     <= ~|sum_w1;
  end

  // ---------------------------------------------------------------------------
  // Mantissa table
  // ---------------------------------------------------------------------------
  reg [LOG2_FRACTION-1:0] fraction;

  always @(*) begin
    case (mantissa_w2)
      6'd0: fraction = 6'd0;
      6'd1: fraction = 6'd1;
      6'd2: fraction = 6'd3;
      6'd3: fraction = 6'd4;
      6'd4: fraction = 6'd6;
      6'd5: fraction = 6'd7;
      6'd6: fraction = 6'd8;
      6'd7: fraction = 6'd10;
      6'd8: fraction = 6'd11;
      6'd9: fraction = 6'd12;
      6'd10: fraction = 6'd13;
      6'd11: fraction = 6'd15;
      6'd12: fraction = 6'd16;
      6'd13: fraction = 6'd17;
      6'd14: fraction = 6'd18;
      6'd15: fraction = 6'd19;
      6'd16: fraction = 6'd21;
      6'd17: fraction = 6'd22;
      6'd18: fraction = 6'd23;
      6'd19: fraction = 6'd24;
      6'd20: fraction = 6'd25;
      6'd21: fraction = 6'd26;
      6'd22: fraction = 6'd27;
      6'd23: fraction = 6'd28;
      6'd24: fraction = 6'd29;
      6'd25: fraction = 6'd30;
      6'd26: fraction = 6'd31;
      6'd27: fraction = 6'd32;
      6'd28: fraction = 6'd34;
      6'd29: fraction = 6'd35;
      6'd30: fraction = 6'd35;
      6'd31: fraction = 6'd36;
      6'd32: fraction = 6'd37;
      6'd33: fraction = 6'd38;
      6'd34: fraction = 6'd39;
      6'd35: fraction = 6'd40;
      6'd36: fraction = 6'd41;
      6'd37: fraction = 6'd42;
      6'd38: fraction = 6'd43;
      6'd39: fraction = 6'd44;
      6'd40: fraction = 6'd45;
      6'd41: fraction = 6'd46;
      6'd42: fraction = 6'd47;
      6'd43: fraction = 6'd47;
      6'd44: fraction = 6'd48;
      6'd45: fraction = 6'd49;
      6'd46: fraction = 6'd50;
      6'd47: fraction = 6'd51;
      6'd48: fraction = 6'd52;
      6'd49: fraction = 6'd52;
      6'd50: fraction = 6'd53;
      6'd51: fraction = 6'd54;
      6'd52: fraction = 6'd55;
      6'd53: fraction = 6'd56;
      6'd54: fraction = 6'd56;
      6'd55: fraction = 6'd57;
      6'd56: fraction = 6'd58;
      6'd57: fraction = 6'd59;
      6'd58: fraction = 6'd60;
      6'd59: fraction = 6'd60;
      6'd60: fraction = 6'd61;
      6'd61: fraction = 6'd62;
      6'd62: fraction = 6'd63;
      6'd63: fraction = 6'd63;
      default: fraction = 6'd0;
    endcase
  end

  assign log2_w2 = {exponent_w2, fraction};

endmodule
