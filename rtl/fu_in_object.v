// =============================================================================
// fu_in_object.v
// Object conversion, span check and capacity for one link
// =============================================================================

module fu_in_object #(
    parameter CAPACITY    = 30,
    parameter COUNT_WIDTH = 5,
    parameter EXTRA_WIDTH = 30
) (
    clk,
    rst_n,
    object_start_s1,
    object_valid_s1,
    object_invalid_s1,
    object_eta_s1,
    object_phi_s1,
    object_payload_s1,
    eta_offset_s2,
    phi_offset_s2,
    eta_span_s3,
    eta_core_s3,
    phi_span_s3,
    phi_core_s3,
    object_write_s3,
    object_index_s3,
    object_eta_s3,
    object_phi_s3,
    object_overlap_s3,
    object_payload_s3,
    object_count_next,
    object_capacity_next,
    object_range_next,
    object_capacity_error_s3,
    object_range_error_s3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SUM_WIDTH = COORD_WIDTH + 2;
  localparam PHI_LOCAL_WIDTH = COORD_WIDTH + 1;
  localparam SPAN_WIDTH = GEOMETRY_WIDTH + 1;
  localparam CAPACITY_NUMBER = CAPACITY;
  localparam [COUNT_WIDTH-1:0] COUNT_LIMIT = CAPACITY_NUMBER[COUNT_WIDTH-1:0];
  localparam signed [SUM_WIDTH-1:0] PHI_HALF_TURN = 720;
  localparam signed [SUM_WIDTH-1:0] PHI_TURN = 1440;

  input wire clk;
  input wire rst_n;
  input wire object_start_s1;
  input wire object_valid_s1;
  input wire object_invalid_s1;
  input wire [COORD_WIDTH-1:0] object_eta_s1;
  input wire [COORD_WIDTH-1:0] object_phi_s1;
  input wire [EXTRA_WIDTH-1:0] object_payload_s1;
  input wire [OFFSET_WIDTH-1:0] eta_offset_s2;
  input wire [OFFSET_WIDTH-1:0] phi_offset_s2;
  input wire [SPAN_WIDTH-1:0] eta_span_s3;
  input wire [GEOMETRY_WIDTH-1:0] eta_core_s3;
  input wire [SPAN_WIDTH-1:0] phi_span_s3;
  input wire [GEOMETRY_WIDTH-1:0] phi_core_s3;
  output wire object_write_s3;
  output wire [COUNT_WIDTH-1:0] object_index_s3;
  output wire [COORD_WIDTH-1:0] object_eta_s3;
  output wire [COORD_WIDTH-1:0] object_phi_s3;
  output wire object_overlap_s3;
  output wire [EXTRA_WIDTH-1:0] object_payload_s3;
  output wire [COUNT_WIDTH-1:0] object_count_next;
  output wire object_capacity_next;
  output wire object_range_next;
  output wire object_capacity_error_s3;
  output wire object_range_error_s3;

  // ---------------------------------------------------------------------------
  // Framed word
  // ---------------------------------------------------------------------------
  reg                   start_s2;
  reg                   valid_s2;
  reg                   invalid_s2;
  reg [COORD_WIDTH-1:0] eta_s2;
  reg [COORD_WIDTH-1:0] phi_s2;
  reg [EXTRA_WIDTH-1:0] payload_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s2 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      start_s2 <= object_start_s1;
      valid_s2 <= object_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (object_valid_s1) begin
      invalid_s2 <= object_invalid_s1;
      eta_s2     <= object_eta_s1;
      phi_s2     <= object_phi_s1;
      payload_s2 <= object_payload_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Offsets and phi wrap
  // ---------------------------------------------------------------------------
  wire signed [SUM_WIDTH-1:0] eta_sum_s2 = $signed(
      {{2{eta_s2[COORD_WIDTH-1]}}, eta_s2}
  ) + $signed(
      {eta_offset_s2[OFFSET_WIDTH-1], eta_offset_s2}
  );
  wire signed [SUM_WIDTH-1:0] phi_sum_s2 = $signed(
      {{2{phi_s2[COORD_WIDTH-1]}}, phi_s2}
  ) + $signed(
      {phi_offset_s2[OFFSET_WIDTH-1], phi_offset_s2}
  );

  wire signed [SUM_WIDTH-1:0] phi_down_s2 = phi_sum_s2 - PHI_TURN;
  wire signed [SUM_WIDTH-1:0] phi_up_s2 = phi_sum_s2 + PHI_TURN;
  wire phi_high_s2 = (phi_sum_s2 >= PHI_HALF_TURN);
  wire phi_low_s2 = (phi_sum_s2 < -PHI_HALF_TURN);

  // The wrapped phi lies in -720 to 719, so its top sum bit is a sign copy
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [SUM_WIDTH-1:0] phi_wrap_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    if (phi_high_s2) begin
      phi_wrap_s2 = phi_down_s2;
    end else if (phi_low_s2) begin
      phi_wrap_s2 = phi_up_s2;
    end else begin
      phi_wrap_s2 = phi_sum_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Converted word
  // ---------------------------------------------------------------------------
  reg                              start_s3;
  reg                              valid_s3;
  reg                              invalid_s3;
  reg signed [      SUM_WIDTH-1:0] eta_s3;
  reg signed [PHI_LOCAL_WIDTH-1:0] phi_s3;
  reg        [    EXTRA_WIDTH-1:0] payload_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s3 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      start_s3 <= start_s2;
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      invalid_s3 <= invalid_s2;
      eta_s3     <= eta_sum_s2;
      phi_s3     <= phi_wrap_s2[PHI_LOCAL_WIDTH-1:0];
      payload_s3 <= payload_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Span and core
  // ---------------------------------------------------------------------------
  wire signed [SUM_WIDTH-1:0] eta_span_limit = $signed({2'b00, eta_span_s3});
  wire signed [SUM_WIDTH-1:0] eta_core_limit = $signed({3'b000, eta_core_s3});
  wire signed [SUM_WIDTH-1:0] phi_span_limit = $signed({2'b00, phi_span_s3});
  wire signed [SUM_WIDTH-1:0] phi_core_limit = $signed({3'b000, phi_core_s3});
  wire signed [SUM_WIDTH-1:0] phi_wide_s3 = $signed({phi_s3[PHI_LOCAL_WIDTH-1], phi_s3});

  wire eta_in_span = (eta_s3 >= -eta_span_limit) & (eta_s3 < eta_span_limit);
  wire phi_in_span = (phi_wide_s3 >= -phi_span_limit) & (phi_wide_s3 < phi_span_limit);
  wire eta_in_core = (eta_s3 >= -eta_core_limit) & (eta_s3 < eta_core_limit);
  wire phi_in_core = (phi_wide_s3 >= -phi_core_limit) & (phi_wide_s3 < phi_core_limit);

  wire accept_s3 = valid_s3 & ~invalid_s3 & eta_in_span & phi_in_span;

  // ---------------------------------------------------------------------------
  // Capacity and frame flags
  // ---------------------------------------------------------------------------
  reg [COUNT_WIDTH-1:0] count;
  reg capacity_seen;
  reg range_seen;

  wire room = (count < COUNT_LIMIT);

  assign object_write_s3 = accept_s3 & room;
  assign object_capacity_error_s3 = accept_s3 & ~room;
  assign object_range_error_s3 = valid_s3 & ~accept_s3;

  assign object_count_next        = start_s3 ? {COUNT_WIDTH{1'b0}}
                                             : count + {{COUNT_WIDTH - 1{1'b0}}, object_write_s3};
  assign object_capacity_next = ~start_s3 & (capacity_seen | object_capacity_error_s3);
  assign object_range_next = ~start_s3 & (range_seen | object_range_error_s3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count         <= {COUNT_WIDTH{1'b0}};
      capacity_seen <= 1'b0;
      range_seen    <= 1'b0;
    end else begin
      count         <= object_count_next;
      capacity_seen <= object_capacity_next;
      range_seen    <= object_range_next;
    end
  end

  assign object_index_s3   = count;
  assign object_eta_s3     = eta_s3[COORD_WIDTH-1:0];
  assign object_phi_s3     = phi_s3[COORD_WIDTH-1:0];
  assign object_overlap_s3 = ~(eta_in_core & phi_in_core);
  assign object_payload_s3 = payload_s3;

endmodule
