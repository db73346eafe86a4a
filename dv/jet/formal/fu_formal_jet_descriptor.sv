// =============================================================================
// fu_formal_jet_descriptor.sv
// Formal harness for the event descriptor hold of fu_jet_in
// =============================================================================

module fu_formal_jet_descriptor #(
    parameter REGIONS = 18,
    parameter KEPT    = 8
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [REGIONS*64-1:0] region_tdata,
    input wire [   REGIONS-1:0] region_tvalid,
    input wire [   REGIONS-1:0] region_tlast,
    input wire                  csr_enable,
    input wire                  csr_enable_set,
    input wire [           4:0] csr_type_mask,
    input wire [          15:0] csr_candidate_pt_min,
    input wire [          15:0] csr_seed_pt_min,
    input wire [          13:0] csr_cone_r2,
    input wire [          15:0] csr_ht_jet_pt_min,
    input wire [          11:0] csr_ht_eta_max,
    input wire [   REGIONS-1:0] csr_region_enable,
    input wire [           8:0] csr_region_flag_mask,
    input wire [REGIONS*12-1:0] csr_eta_offset,
    input wire [REGIONS*11-1:0] csr_phi_offset
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire [                   REGIONS-1:0] in_store_write;
  wire [                   REGIONS-1:0] in_store_clear;
  wire [REGIONS*JET_POSITION_WIDTH-1:0] in_store_position;
  wire [   REGIONS*JET_STORE_WIDTH-1:0] in_store_data;
  wire [            JET_BANK_WIDTH-1:0] in_fill_bank;
  wire                                  in_accept;
  wire                                  in_event_start;
  wire [            JET_DESC_WIDTH-1:0] in_event_descriptor;
  wire                                  in_error_capacity;
  wire                                  in_error_range;
  wire                                  in_error_framing;
  wire                                  in_error_order;
  wire                                  in_error_region_flag;
  wire                                  in_discard;

  fu_jet_in #(
      .REGIONS(REGIONS),
      .KEPT   (KEPT)
  ) u_in (
      .clk                 (clk),
      .rst_n               (rst_n),
      .region_tdata        (region_tdata),
      .region_tvalid       (region_tvalid),
      .region_tlast        (region_tlast),
      .csr_enable          (csr_enable),
      .csr_enable_set      (csr_enable_set),
      .csr_type_mask       (csr_type_mask),
      .csr_candidate_pt_min(csr_candidate_pt_min),
      .csr_seed_pt_min     (csr_seed_pt_min),
      .csr_cone_r2         (csr_cone_r2),
      .csr_ht_jet_pt_min   (csr_ht_jet_pt_min),
      .csr_ht_eta_max      (csr_ht_eta_max),
      .csr_region_enable   (csr_region_enable),
      .csr_region_flag_mask(csr_region_flag_mask),
      .csr_eta_offset      (csr_eta_offset),
      .csr_phi_offset      (csr_phi_offset),
      .in_store_write      (in_store_write),
      .in_store_clear      (in_store_clear),
      .in_store_position   (in_store_position),
      .in_store_data       (in_store_data),
      .in_fill_bank        (in_fill_bank),
      .in_accept           (in_accept),
      .in_event_start      (in_event_start),
      .in_event_descriptor (in_event_descriptor),
      .in_error_capacity   (in_error_capacity),
      .in_error_range      (in_error_range),
      .in_error_framing    (in_error_framing),
      .in_error_order      (in_error_order),
      .in_error_region_flag(in_error_region_flag),
      .in_discard          (in_discard)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor hold
  // ---------------------------------------------------------------------------
  // Every input is free, the register file outputs included, so the hold
  // does not rest on the commit rule or on the spacing of accepts.
  wire [JET_BANK_WIDTH-1:0] event_bank = in_event_descriptor[JET_DESC_BANK_LSB+:JET_BANK_WIDTH];
  wire [REGIONS-1:0] event_enable = in_event_descriptor[JET_DESC_ENABLE_LSB+:REGIONS];

  reg live_q;
  reg [JET_BANK_WIDTH-1:0] event_bank_q;
  reg [REGIONS-1:0] event_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    event_bank_q   <= event_bank;
    event_enable_q <= event_enable;
  end

  always @(*) begin
    if (!first_cycle && rst_n && live_q && !in_event_start) begin
      a_descriptor_hold : assert (event_bank == event_bank_q && event_enable == event_enable_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!first_cycle && rst_n && live_q) begin
      c_descriptor_change :
      cover (in_event_start && (event_bank != event_bank_q || event_enable != event_enable_q));
    end
  end

endmodule
