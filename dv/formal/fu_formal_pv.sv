// =============================================================================
// fu_formal_pv.sv
// Formal harness for vertex choice and charged classification
// =============================================================================

module fu_formal_pv #(
    parameter TRACKS = 30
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
    input wire         link_result_em,
    input wire         link_result_muon
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AGE_WIDTH = 7;
  localparam [AGE_WIDTH-1:0] AGE_LIMIT = {AGE_WIDTH{1'b1}};
  localparam DONE_DELAY = PV_DONE_OFFSET - LINK_START_OFFSET;
  localparam DELTA_WIDTH = Z0_WIDTH + 1;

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
  // Events from the linker
  // ---------------------------------------------------------------------------
  // Configuration and results are free in every cycle. A reserved-mode event
  // carries no track, as fu_in masks the track link for it.
  reg [AGE_WIDTH-1:0] event_age;
  reg [MODE_WIDTH-1:0] event_mode;

  wire [MODE_WIDTH-1:0] start_mode = link_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
  wire in_window = link_start | (event_age < TRACKS);
  wire [MODE_WIDTH-1:0] window_mode = link_start ? start_mode : event_mode;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_age <= AGE_LIMIT;
    end else if (link_start) begin
      event_age <= 1;
    end else if (event_age != AGE_LIMIT) begin
      event_age <= event_age + 1'b1;
    end
  end

  always @(*) begin
    assume (!link_start || (rst_n && event_age >= EVENT_INTERVAL));
    assume (!(in_window && link_result_valid) || window_mode != MODE_RESERVED);
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire        pv_start;
  wire [70:0] pv_descriptor;
  wire        pv_key_valid;
  wire [15:0] pv_key_pt;
  wire [ 5:0] pv_key_index;
  wire        pv_done;
  wire [ 5:0] pv_reference_count;
  wire [35:0] pv_reference_read_data;
  wire [46:0] pv_charged_read_data;
  wire [10:0] pv_status_set;

  fu_pv #(
      .TRACKS(TRACKS)
  ) u_pv (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .csr_config_bank0            (csr_config_bank0),
      .csr_config_bank1            (csr_config_bank1),
      .link_start                  (link_start),
      .link_descriptor             (link_descriptor),
      .link_result_valid           (link_result_valid),
      .link_result_index           (link_result_index),
      .link_result_record          (link_result_record),
      .link_result_em              (link_result_em),
      .link_result_muon            (link_result_muon),
      .puppi_reference_read_enable (1'b0),
      .puppi_reference_read_address(5'd0),
      .puppi_reference_read_bank   (2'd0),
      .out_charged_read_enable     (1'b0),
      .out_charged_read_address    (5'd0),
      .out_charged_read_bank       (2'd0),
      .pv_start                    (pv_start),
      .pv_descriptor               (pv_descriptor),
      .pv_key_valid                (pv_key_valid),
      .pv_key_pt                   (pv_key_pt),
      .pv_key_index                (pv_key_index),
      .pv_done                     (pv_done),
      .pv_reference_count          (pv_reference_count),
      .pv_reference_read_data      (pv_reference_read_data),
      .pv_charged_read_data        (pv_charged_read_data),
      .pv_status_set               (pv_status_set)
  );

  // ---------------------------------------------------------------------------
  // Chosen vertex and cuts by the datasheet
  // ---------------------------------------------------------------------------
  // The vertex that VERTEX_SELECT of the event's mode names is taken when it
  // is valid, else the other one when it is valid.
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
  wire start_named_valid = start_fields[CFG_VERTEX_SELECT] ? start_valid1 : start_valid0;
  wire start_take1 = start_fields[CFG_VERTEX_SELECT] ? start_named_valid : !start_valid0;

  reg event_no_vertex;
  reg [Z0_WIDTH-1:0] event_vertex_z;
  reg [COORD_WIDTH-1:0] event_eta_edge0;
  reg [COORD_WIDTH-1:0] event_eta_edge1;
  reg [Z0_WIDTH-1:0] event_z0_cut0;
  reg [Z0_WIDTH-1:0] event_z0_cut1;
  reg [Z0_WIDTH-1:0] event_z0_cut2;
  reg [SLOT_WIDTH-1:0] event_slot3;

  always @(posedge clk) begin
    if (link_start) begin
      event_mode <= start_mode;
      event_no_vertex <= !start_valid0 && !start_valid1;
      event_vertex_z  <= start_take1 ? link_descriptor[DESC_VERTEX1_Z_LSB+:Z0_WIDTH]
                                     : link_descriptor[DESC_VERTEX0_Z_LSB+:Z0_WIDTH];
      event_eta_edge0 <= start_fields[CFG_ETA_EDGE0+:COORD_WIDTH];
      event_eta_edge1 <= start_fields[CFG_ETA_EDGE1+:COORD_WIDTH];
      event_z0_cut0 <= start_fields[CFG_Z0_CUT0+:Z0_WIDTH];
      event_z0_cut1 <= start_fields[CFG_Z0_CUT1+:Z0_WIDTH];
      event_z0_cut2 <= start_fields[CFG_Z0_CUT2+:Z0_WIDTH];
      event_slot3 <= link_descriptor[DESC_SLOT3_LSB+:SLOT_WIDTH];
    end
  end

  // ---------------------------------------------------------------------------
  // Primary tracks by the datasheet
  // ---------------------------------------------------------------------------
  wire window_no_vertex = link_start ? (!start_valid0 && !start_valid1) : event_no_vertex;
  wire [      Z0_WIDTH-1:0] window_vertex_z = link_start
      ? (start_take1 ? link_descriptor[DESC_VERTEX1_Z_LSB+:Z0_WIDTH]
                     : link_descriptor[DESC_VERTEX0_Z_LSB+:Z0_WIDTH])
      : event_vertex_z;
  wire [   COORD_WIDTH-1:0] window_edge0 = link_start ? start_fields[CFG_ETA_EDGE0+:COORD_WIDTH]
                                                      : event_eta_edge0;
  wire [   COORD_WIDTH-1:0] window_edge1 = link_start ? start_fields[CFG_ETA_EDGE1+:COORD_WIDTH]
                                                      : event_eta_edge1;
  wire [      Z0_WIDTH-1:0] window_cut0 = link_start ? start_fields[CFG_Z0_CUT0+:Z0_WIDTH]
                                                     : event_z0_cut0;
  wire [      Z0_WIDTH-1:0] window_cut1 = link_start ? start_fields[CFG_Z0_CUT1+:Z0_WIDTH]
                                                     : event_z0_cut1;
  wire [      Z0_WIDTH-1:0] window_cut2 = link_start ? start_fields[CFG_Z0_CUT2+:Z0_WIDTH]
                                                     : event_z0_cut2;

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
  wire primary = window_no_vertex || z0_distance <= band_cut;
  wire reference = in_window && link_result_valid && primary;
  wire key = reference && !link_result_record[TRACK_RECORD_OVERLAP_BIT];

  // ---------------------------------------------------------------------------
  // Expected outputs three cycles later
  // ---------------------------------------------------------------------------
  reg [2:0] key_q;
  reg [2:0] reference_q;
  reg [PT_WIDTH-1:0] pt_q[0:2];
  reg [TRACK_INDEX_WIDTH-1:0] index_q[0:2];
  reg [REFERENCE_RECORD_WIDTH-1:0] reference_record_q[0:2];
  reg [CLUSTER_INDEX_WIDTH-1:0] position_q[0:2];
  reg [CLUSTER_INDEX_WIDTH-1:0] references;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q       <= 3'd0;
      reference_q <= 3'd0;
      references  <= {CLUSTER_INDEX_WIDTH{1'b0}};
    end else begin
      key_q       <= {key_q[1:0], key};
      reference_q <= {reference_q[1:0], reference};
      if (link_start) begin
        references <= {{(CLUSTER_INDEX_WIDTH - 1) {1'b0}}, reference};
      end else if (reference) begin
        references <= references + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    pt_q[0] <= link_result_record[TRACK_RECORD_PT_LSB+:PT_WIDTH];
    pt_q[1] <= pt_q[0];
    pt_q[2] <= pt_q[1];
    index_q[0] <= link_result_index;
    index_q[1] <= index_q[0];
    index_q[2] <= index_q[1];
    reference_record_q[0] <= {
      link_result_record[TRACK_RECORD_PHI_LSB+:COORD_WIDTH],
      link_result_record[TRACK_RECORD_ETA_LSB+:COORD_WIDTH],
      link_result_record[TRACK_RECORD_PT_LSB+:PT_WIDTH]
    };
    reference_record_q[1] <= reference_record_q[0];
    reference_record_q[2] <= reference_record_q[1];
    position_q[0] <= link_start ? {CLUSTER_INDEX_WIDTH{1'b0}} : references;
    position_q[1] <= position_q[0];
    position_q[2] <= position_q[1];
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  wire reference_write = u_pv.reference_s3;
  wire [SLOT_WIDTH+TRACK_INDEX_WIDTH-1:0] reference_address = {
    u_pv.event_descriptor[DESC_SLOT3_LSB+:SLOT_WIDTH],
    u_pv.reference_position[TRACK_INDEX_WIDTH-1:0]
  };

  always @(*) begin
    if (!first_cycle && rst_n) begin
      a_key_exactly : assert (pv_key_valid == key_q[2]);
      a_key_fields :
      assert (!key_q[2] || (pv_key_pt == pt_q[2] && pv_key_index == {1'b0, index_q[2]}));
      a_reference_exactly : assert (reference_write == reference_q[2]);
      a_reference_fields :
      assert (!reference_q[2]
          || (reference_address == {event_slot3, position_q[2][TRACK_INDEX_WIDTH-1:0]}
              && position_q[2] < TRACKS
              && u_pv.reference_record == reference_record_q[2]));
      a_reference_count : assert (!pv_done || pv_reference_count == references);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  wire [CLUSTER_INDEX_WIDTH-1:0] references_in_flight = reference_q[0] + reference_q[1]
                                                      + reference_q[2];

  always @(*) begin
    if (!first_cycle && rst_n) begin
      i_active : assert (u_pv.event_active == (event_age <= DONE_DELAY - 1));
      i_count : assert (!u_pv.event_active || u_pv.event_count == event_age);
      i_event :
      assert (event_age == AGE_LIMIT || event_mode == MODE_RESERVED
          || (u_pv.event_no_vertex == event_no_vertex
              && (event_no_vertex || u_pv.event_vertex_z == event_vertex_z)
              && u_pv.event_eta_edge0 == event_eta_edge0
              && u_pv.event_eta_edge1 == event_eta_edge1
              && u_pv.event_z0_cut0 == event_z0_cut0
              && u_pv.event_z0_cut1 == event_z0_cut1
              && u_pv.event_z0_cut2 == event_z0_cut2
              && u_pv.event_descriptor[DESC_SLOT3_LSB+:SLOT_WIDTH] == event_slot3));
      i_references :
      assert (event_age == AGE_LIMIT || references == u_pv.reference_position + references_in_flight);
      i_references_bound : assert (references <= event_age && references <= TRACKS);
      i_quiet : assert (event_age <= TRACKS + 3 || (key_q == 0 && reference_q == 0));
    end
  end

  wire unused_bits = &{
    1'b0,
    pv_start,
    pv_descriptor,
    pv_reference_read_data,
    pv_charged_read_data,
    pv_status_set,
    link_result_em,
    link_result_muon
  };

endmodule
