// =============================================================================
// fu_puppi_weight.v
// PUPPI sum to weight, keys and neutral payloads
// =============================================================================
`include "fu_defaults.vh"

module fu_puppi_weight #(
    parameter PAIR_UNITS = `FU_PAIR_UNITS
) (
    clk,
    rst_n,
    csr_config_bank0,
    csr_config_bank1,
    csr_logistic_read_data,
    esum_descriptor,
    drain_load,
    weight_valid_w1,
    weight_number_w1,
    weight_sum_w1,
    weight_saturated_w1,
    record_read_data,
    out_neutral_read_enable,
    out_neutral_read_address,
    out_neutral_read_bank,
    record_read_enable,
    record_read_address,
    puppi_logistic_read_enable,
    puppi_logistic_read_bank,
    puppi_logistic_read_address,
    puppi_start,
    puppi_key_strobe,
    puppi_key_valid,
    puppi_key_pt,
    puppi_key_index,
    puppi_done,
    puppi_descriptor,
    puppi_neutral_payload_read_data,
    puppi_status_set
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUMBER_WIDTH = $clog2(2 * PAIR_UNITS);
  localparam NEUTRAL_FIELDS_WIDTH = NEUTRAL_RECORD_OVERLAP_BIT + 1;
  localparam RECORD_WIDTH = NEUTRAL_FIELDS_WIDTH + 1;
  localparam RECORD_PRESENT_BIT = NEUTRAL_FIELDS_WIDTH;
  localparam PAYLOAD_DEPTH = 2 << NUMBER_WIDTH;
  localparam PAYLOAD_ADDRESS_WIDTH = NUMBER_WIDTH + 1;
  localparam DIFFERENCE_WIDTH = LOG2_WIDTH + 1;
  localparam WEIGHTED_WIDTH = PT_WIDTH + WEIGHT_WIDTH;
  localparam [NUMBER_WIDTH-1:0] FIRST_NUMBER = 0;
  localparam LAST_SLOT = 2 * PAIR_UNITS - 1;
  localparam [NUMBER_WIDTH-1:0] LAST_NUMBER = LAST_SLOT[NUMBER_WIDTH-1:0];
  localparam [INDEX_WIDTH-1:0] NEUTRAL_INDEX_BASE = 32;
  localparam [STATUS_WIDTH-1:0] SATURATE_STATUS = 1 << FLAG_PUPPI_SATURATE;
  localparam [DESC_WIDTH-1:0] SATURATE_DESCRIPTOR = 1 << (DESC_FLAGS_LSB + FLAG_PUPPI_SATURATE);

  input wire clk;
  input wire rst_n;
  input wire [CFG_WIDTH-1:0] csr_config_bank0;
  input wire [CFG_WIDTH-1:0] csr_config_bank1;
  input wire [WEIGHT_WIDTH-1:0] csr_logistic_read_data;
  input wire [DESC_WIDTH-1:0] esum_descriptor;
  input wire drain_load;
  input wire weight_valid_w1;
  input wire [NUMBER_WIDTH-1:0] weight_number_w1;
  input wire [PUPPI_SUM_WIDTH-1:0] weight_sum_w1;
  input wire weight_saturated_w1;
  input wire [RECORD_WIDTH-1:0] record_read_data;
  input wire out_neutral_read_enable;
  input wire [NUMBER_WIDTH-1:0] out_neutral_read_address;
  input wire out_neutral_read_bank;
  output wire record_read_enable;
  output wire [NUMBER_WIDTH-1:0] record_read_address;
  output reg puppi_logistic_read_enable;
  output wire puppi_logistic_read_bank;
  output reg [LOGISTIC_ADDRESS_WIDTH-1:0] puppi_logistic_read_address;
  output reg puppi_start;
  output reg puppi_key_strobe;
  output reg puppi_key_valid;
  output reg [PT_WIDTH-1:0] puppi_key_pt;
  output reg [INDEX_WIDTH-1:0] puppi_key_index;
  output reg puppi_done;
  output reg [DESC_WIDTH-1:0] puppi_descriptor;
  output wire [PAYLOAD_WIDTH-1:0] puppi_neutral_payload_read_data;
  output reg [STATUS_WIDTH-1:0] puppi_status_set;

  // ---------------------------------------------------------------------------
  // Event configuration
  // ---------------------------------------------------------------------------
  // Latched in the cycle before the first sum capture, before the next
  // esum_done can change the descriptor, and held through the last key.
  wire [MODE_WIDTH-1:0] load_mode = esum_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
  // Only the logistic index fields and the weighted pT minimum are read here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_WIDTH-1:0] load_config = esum_descriptor[DESC_BANK_BIT] ? csr_config_bank1 : csr_config_bank0;
  reg [CFG_MODE_WIDTH-1:0] load_mode_config;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    case (load_mode)
      MODE_BARREL: load_mode_config = load_config[CFG_MODE_LSB+:CFG_MODE_WIDTH];
      MODE_ENDCAP: load_mode_config = load_config[CFG_MODE_LSB+CFG_MODE_WIDTH+:CFG_MODE_WIDTH];
      MODE_FORWARD: load_mode_config = load_config[CFG_MODE_LSB+2*CFG_MODE_WIDTH+:CFG_MODE_WIDTH];
      default: load_mode_config = {CFG_MODE_WIDTH{1'b0}};
    endcase
  end

  // The index rounds to nearest. Half a step is taken off the base when the
  // event is loaded, so the index stage keeps one subtract.
  wire [LOGISTIC_SHIFT_WIDTH-1:0] load_shift = load_mode_config[CFG_LOGISTIC_SHIFT+:LOGISTIC_SHIFT_WIDTH];
  wire [DIFFERENCE_WIDTH-1:0] load_half = (load_shift == {LOGISTIC_SHIFT_WIDTH{1'b0}})
                                        ? {DIFFERENCE_WIDTH{1'b0}}
                                        : ({{(DIFFERENCE_WIDTH - 1) {1'b0}}, 1'b1} << (load_shift - 1'b1));

  reg [DESC_WIDTH-1:0] drain_descriptor;
  reg [DIFFERENCE_WIDTH-1:0] drain_base;
  reg [LOGISTIC_SHIFT_WIDTH-1:0] drain_shift;
  reg [PT_WIDTH-1:0] drain_minimum;

  always @(posedge clk) begin
    if (drain_load) begin
      drain_descriptor <= esum_descriptor;
      drain_base <= {1'b0, load_mode_config[CFG_LOGISTIC_BASE+:LOGISTIC_BASE_WIDTH]} - load_half;
      drain_shift <= load_mode_config[CFG_LOGISTIC_SHIFT+:LOGISTIC_SHIFT_WIDTH];
      drain_minimum <= load_mode_config[CFG_WEIGHTED_PT_MIN+:PT_WIDTH];
    end
  end

  wire [MODE_WIDTH-1:0] drain_mode = drain_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
  wire                  drain_payload_bank = drain_descriptor[DESC_SLOT4_LSB];

  assign puppi_logistic_read_bank = drain_descriptor[DESC_BANK_BIT];

  // ---------------------------------------------------------------------------
  // Log2 of the sum
  // ---------------------------------------------------------------------------
  wire [  LOG2_WIDTH-1:0] log2_w2;
  wire                    zero_w2;
  reg                     valid_w2;
  reg  [NUMBER_WIDTH-1:0] number_w2;
  reg                     saturated_w2;

  fu_puppi_log2 u_log2 (
      .clk    (clk),
      .sum_w1 (weight_sum_w1),
      .log2_w2(log2_w2),
      .zero_w2(zero_w2)
  );

  // ---------------------------------------------------------------------------
  // Logistic index and table read
  // ---------------------------------------------------------------------------
  wire [    DIFFERENCE_WIDTH-1:0] difference_w2 = {1'b0, log2_w2} - drain_base;
  wire [          LOG2_WIDTH-1:0] shifted_w2 = difference_w2[LOG2_WIDTH-1:0] >> drain_shift;
  reg  [LOGISTIC_INDEX_WIDTH-1:0] index_w2;

  always @(*) begin
    if (zero_w2 | difference_w2[DIFFERENCE_WIDTH-1]) begin
      index_w2 = {LOGISTIC_INDEX_WIDTH{1'b0}};
    end else if (|shifted_w2[LOG2_WIDTH-1:LOGISTIC_INDEX_WIDTH]) begin
      index_w2 = {LOGISTIC_INDEX_WIDTH{1'b1}};
    end else begin
      index_w2 = shifted_w2[LOGISTIC_INDEX_WIDTH-1:0];
    end
  end

  reg                    valid_w3;
  reg [NUMBER_WIDTH-1:0] number_w3;
  reg                    saturated_w3;
  reg                    valid_w4;
  reg [NUMBER_WIDTH-1:0] number_w4;
  reg                    saturated_w4;
  reg                    valid_w5;
  reg [NUMBER_WIDTH-1:0] number_w5;
  reg                    saturated_w5;
  reg [WEIGHT_WIDTH-1:0] weight_w5;

  // Mode 3 entries of the logistic table are never read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w2                   <= 1'b0;
      valid_w3                   <= 1'b0;
      valid_w4                   <= 1'b0;
      valid_w5                   <= 1'b0;
      puppi_logistic_read_enable <= 1'b0;
    end else begin
      valid_w2                   <= weight_valid_w1;
      valid_w3                   <= valid_w2;
      valid_w4                   <= valid_w3;
      valid_w5                   <= valid_w4;
      puppi_logistic_read_enable <= valid_w2 & (drain_mode != MODE_RESERVED);
    end
  end

  always @(posedge clk) begin
    number_w2                   <= weight_number_w1;
    saturated_w2                <= weight_saturated_w1;
    puppi_logistic_read_address <= {drain_mode, index_w2};
    number_w3                   <= number_w2;
    saturated_w3                <= saturated_w2;
    number_w4                   <= number_w3;
    saturated_w4                <= saturated_w3;
    number_w5                   <= number_w4;
    saturated_w5                <= saturated_w4;
    weight_w5                   <= csr_logistic_read_data;
  end

  assign record_read_enable  = valid_w4;
  assign record_read_address = number_w4;

  // ---------------------------------------------------------------------------
  // Weighted pT
  // ---------------------------------------------------------------------------
  wire [      PT_WIDTH-1:0] record_pt_w5 = record_read_data[NEUTRAL_RECORD_PT_LSB+:PT_WIDTH];
  wire                      record_present_w5 = record_read_data[RECORD_PRESENT_BIT];
  // Weighted pT is the product over 256
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WEIGHTED_WIDTH-1:0] weighted_product_w5 = record_pt_w5 * weight_w5;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                       valid_w6;
  reg  [  NUMBER_WIDTH-1:0] number_w6;
  reg                       saturated_w6;
  reg                       owned_w6;
  reg  [      PT_WIDTH-1:0] weighted_pt_w6;
  reg  [  WEIGHT_WIDTH-1:0] weight_w6;
  reg  [   COORD_WIDTH-1:0] eta_w6;
  reg  [   COORD_WIDTH-1:0] phi_w6;
  reg                       photon_w6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w6 <= 1'b0;
    end else begin
      valid_w6 <= valid_w5;
    end
  end

  always @(posedge clk) begin
    number_w6      <= number_w5;
    saturated_w6   <= saturated_w5 & record_present_w5;
    owned_w6       <= record_present_w5 & ~record_read_data[NEUTRAL_RECORD_OVERLAP_BIT];
    weighted_pt_w6 <= weighted_product_w5[WEIGHTED_WIDTH-1:WEIGHT_WIDTH];
    weight_w6      <= weight_w5;
    eta_w6         <= record_read_data[NEUTRAL_RECORD_ETA_LSB+:COORD_WIDTH];
    phi_w6         <= record_read_data[NEUTRAL_RECORD_PHI_LSB+:COORD_WIDTH];
    photon_w6      <= record_read_data[NEUTRAL_RECORD_PHOTON_BIT];
  end

  // ---------------------------------------------------------------------------
  // Keys and event flags
  // ---------------------------------------------------------------------------
  wire first_w6 = (number_w6 == FIRST_NUMBER);
  wire last_w6 = (number_w6 == LAST_NUMBER);
  reg  event_saturated;
  wire event_saturated_w6 = (event_saturated & ~first_w6) | saturated_w6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      puppi_start      <= 1'b0;
      puppi_key_strobe <= 1'b0;
      puppi_key_valid  <= 1'b0;
      puppi_done       <= 1'b0;
      puppi_status_set <= {STATUS_WIDTH{1'b0}};
      event_saturated  <= 1'b0;
    end else begin
      puppi_start <= valid_w6 & first_w6;
      puppi_key_strobe <= valid_w6;
      puppi_key_valid <= valid_w6 & owned_w6 & (weighted_pt_w6 >= drain_minimum);
      puppi_done <= valid_w6 & last_w6;
      puppi_status_set <= (valid_w6 & last_w6 & event_saturated_w6) ? SATURATE_STATUS
                                                                      : {STATUS_WIDTH{1'b0}};
      if (valid_w6) begin
        event_saturated <= event_saturated_w6;
      end
    end
  end

  always @(posedge clk) begin
    if (valid_w6) begin
      puppi_key_pt    <= weighted_pt_w6;
      puppi_key_index <= NEUTRAL_INDEX_BASE | {{(INDEX_WIDTH - NUMBER_WIDTH) {1'b0}}, number_w6};
    end
    if (valid_w6 & last_w6) begin
      puppi_descriptor <= event_saturated_w6 ? (drain_descriptor | SATURATE_DESCRIPTOR)
                                             : drain_descriptor;
    end
  end

  // ---------------------------------------------------------------------------
  // Neutral payload store
  // ---------------------------------------------------------------------------
  wire [TYPE_WIDTH-1:0] type_w6 = photon_w6 ? TYPE_PHOTON : TYPE_NEUTRAL_HADRON;

  fu_ram_1r1w #(
      .DEPTH        (PAYLOAD_DEPTH),
      .WIDTH        (PAYLOAD_WIDTH),
      .ADDRESS_WIDTH(PAYLOAD_ADDRESS_WIDTH)
  ) u_payload_store (
      .clk          (clk),
      .write_enable (valid_w6),
      .write_address({drain_payload_bank, number_w6}),
      .write_data   ({type_w6, weight_w6, phi_w6, eta_w6, weighted_pt_w6}),
      .read_enable  (out_neutral_read_enable),
      .read_address ({out_neutral_read_bank, out_neutral_read_address}),
      .read_data    (puppi_neutral_payload_read_data)
  );

endmodule
