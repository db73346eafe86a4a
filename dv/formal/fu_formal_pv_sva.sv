// =============================================================================
// fu_formal_pv_sva.sv
// Vertex choice and primary track properties as concurrent assertions
// =============================================================================
`include "fu_defaults.vh"

module fu_formal_pv_sva #(
    parameter TRACKS = `FU_TRACKS
) (
    input wire         clk,
    input wire         rst_n,
    input wire [603:0] csr_config_bank0,
    input wire [603:0] csr_config_bank1,
    input wire         link_start,
    input wire [ 70:0] link_descriptor,
    input wire         link_result_valid,
    input wire [  4:0] link_result_index,
    input wire [ 50:0] link_result_record,
    input wire         pv_key_valid,
    input wire [ 15:0] pv_key_pt,
    input wire [  5:0] pv_key_index,
    input wire         pv_done,
    input wire [  5:0] pv_reference_count,
    input wire         reference_s3,
    input wire [  5:0] reference_position,
    input wire [ 35:0] reference_record
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AGE_WIDTH = 7;
  localparam [AGE_WIDTH-1:0] AGE_LIMIT = {AGE_WIDTH{1'b1}};
  localparam DELTA_WIDTH = Z0_WIDTH + 1;
  localparam DELAY = 3;

  // ---------------------------------------------------------------------------
  // Chosen vertex and cuts by the datasheet
  // ---------------------------------------------------------------------------
  wire [MODE_WIDTH-1:0] start_mode = link_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
  wire [CFG_WIDTH-1:0] start_config = link_descriptor[DESC_BANK_BIT] ? csr_config_bank1
                                                                     : csr_config_bank0;
  reg [CFG_MODE_WIDTH-1:0] start_fields;

  always @(*) begin
    case (start_mode)
      MODE_BARREL:  start_fields = start_config[CFG_MODE_LSB+:CFG_MODE_WIDTH];
      MODE_ENDCAP:  start_fields = start_config[CFG_MODE_LSB+CFG_MODE_WIDTH+:CFG_MODE_WIDTH];
      MODE_FORWARD: start_fields = start_config[CFG_MODE_LSB+2*CFG_MODE_WIDTH+:CFG_MODE_WIDTH];
      default:      start_fields = {CFG_MODE_WIDTH{1'b0}};
    endcase
  end

  wire start_valid0 = link_descriptor[DESC_VERTEX0_VALID_BIT];
  wire start_valid1 = link_descriptor[DESC_VERTEX1_VALID_BIT];
  wire start_take1 = start_fields[CFG_VERTEX_SELECT] ? start_valid1 : !start_valid0;

  reg [AGE_WIDTH-1:0] event_age;
  reg event_no_vertex;
  reg [Z0_WIDTH-1:0] event_vertex_z;
  reg [COORD_WIDTH-1:0] event_eta_edge0;
  reg [COORD_WIDTH-1:0] event_eta_edge1;
  reg [Z0_WIDTH-1:0] event_z0_cut0;
  reg [Z0_WIDTH-1:0] event_z0_cut1;
  reg [Z0_WIDTH-1:0] event_z0_cut2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_age <= AGE_LIMIT;
    end else if (link_start) begin
      event_age <= 1;
    end else if (event_age != AGE_LIMIT) begin
      event_age <= event_age + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (link_start) begin
      event_no_vertex <= !start_valid0 && !start_valid1;
      event_vertex_z  <= start_take1 ? link_descriptor[DESC_VERTEX1_Z_LSB+:Z0_WIDTH]
                                     : link_descriptor[DESC_VERTEX0_Z_LSB+:Z0_WIDTH];
      event_eta_edge0 <= start_fields[CFG_ETA_EDGE0+:COORD_WIDTH];
      event_eta_edge1 <= start_fields[CFG_ETA_EDGE1+:COORD_WIDTH];
      event_z0_cut0 <= start_fields[CFG_Z0_CUT0+:Z0_WIDTH];
      event_z0_cut1 <= start_fields[CFG_Z0_CUT1+:Z0_WIDTH];
      event_z0_cut2 <= start_fields[CFG_Z0_CUT2+:Z0_WIDTH];
    end
  end

  // ---------------------------------------------------------------------------
  // Primary tracks by the datasheet
  // ---------------------------------------------------------------------------
  wire in_window = link_start || event_age < TRACKS;
  wire window_no_vertex = link_start ? (!start_valid0 && !start_valid1) : event_no_vertex;
  wire [Z0_WIDTH-1:0] window_vertex_z = link_start
      ? (start_take1 ? link_descriptor[DESC_VERTEX1_Z_LSB+:Z0_WIDTH]
                     : link_descriptor[DESC_VERTEX0_Z_LSB+:Z0_WIDTH])
      : event_vertex_z;
  wire [COORD_WIDTH-1:0] window_edge0 = link_start ? start_fields[CFG_ETA_EDGE0+:COORD_WIDTH]
                                                   : event_eta_edge0;
  wire [COORD_WIDTH-1:0] window_edge1 = link_start ? start_fields[CFG_ETA_EDGE1+:COORD_WIDTH]
                                                   : event_eta_edge1;
  wire [Z0_WIDTH-1:0] window_cut0 = link_start ? start_fields[CFG_Z0_CUT0+:Z0_WIDTH] : event_z0_cut0;
  wire [Z0_WIDTH-1:0] window_cut1 = link_start ? start_fields[CFG_Z0_CUT1+:Z0_WIDTH] : event_z0_cut1;
  wire [Z0_WIDTH-1:0] window_cut2 = link_start ? start_fields[CFG_Z0_CUT2+:Z0_WIDTH] : event_z0_cut2;

  wire signed [COORD_WIDTH-1:0] track_eta = link_result_record[TRACK_RECORD_ETA_LSB+:COORD_WIDTH];
  wire signed [Z0_WIDTH-1:0] track_z0 = link_result_record[TRACK_RECORD_Z0_LSB+:Z0_WIDTH];
  wire signed [Z0_WIDTH-1:0] vertex_z = window_vertex_z;
  wire signed [DELTA_WIDTH-1:0] z0_difference = track_z0 - vertex_z;
  wire [DELTA_WIDTH-1:0] z0_distance = z0_difference < 0 ? -z0_difference : z0_difference;
  wire [Z0_WIDTH-1:0] band_cut = (track_eta < $signed(
      window_edge0
  )) ? window_cut0 : (track_eta < $signed(
      window_edge1
  )) ? window_cut1 : window_cut2;
  wire primary = window_no_vertex || z0_distance <= {1'b0, band_cut};
  wire reference = in_window && link_result_valid && primary;
  wire key = reference && !link_result_record[TRACK_RECORD_OVERLAP_BIT];

  reg [CLUSTER_INDEX_WIDTH-1:0] references;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      references <= {CLUSTER_INDEX_WIDTH{1'b0}};
    end else if (link_start) begin
      references <= {{(CLUSTER_INDEX_WIDTH - 1) {1'b0}}, reference};
    end else if (reference) begin
      references <= references + 1'b1;
    end
  end

  wire [CLUSTER_INDEX_WIDTH-1:0] position = link_start ? {CLUSTER_INDEX_WIDTH{1'b0}} : references;
  wire [REFERENCE_RECORD_WIDTH-1:0] expected_record = {
    link_result_record[TRACK_RECORD_PHI_LSB+:COORD_WIDTH],
    link_result_record[TRACK_RECORD_ETA_LSB+:COORD_WIDTH],
    link_result_record[TRACK_RECORD_PT_LSB+:PT_WIDTH]
  };

  // ---------------------------------------------------------------------------
  // Keys and references three cycles after their results
  // ---------------------------------------------------------------------------
  a_key_when_primary :
  assert property (@(posedge clk) disable iff (!rst_n)
      key |-> ##DELAY pv_key_valid
              && pv_key_pt == $past(
      link_result_record[TRACK_RECORD_PT_LSB+:PT_WIDTH], DELAY
  ) && pv_key_index == {1'b0, $past(
      link_result_index, DELAY
  )});

  a_no_other_key :
  assert property (@(posedge clk) disable iff (!rst_n) !key |-> ##DELAY !pv_key_valid);

  a_reference_when_primary :
  assert property (@(posedge clk) disable iff (!rst_n)
      reference |-> ##DELAY reference_s3
                    && reference_position == $past(
      position, DELAY
  ) && reference_record == $past(
      expected_record, DELAY
  ));

  a_no_other_reference :
  assert property (@(posedge clk) disable iff (!rst_n) !reference |-> ##DELAY !reference_s3);

  a_reference_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_done |-> pv_reference_count == references);

  wire unused_bits = &{
      1'b0, start_config, link_result_record[TRACK_RECORD_OVERLAP_BIT-1:TRACK_RECORD_QUALITY_LSB]
  };

endmodule

bind fu_pv fu_formal_pv_sva #(.TRACKS(TRACKS)) u_formal_sva (.*);
