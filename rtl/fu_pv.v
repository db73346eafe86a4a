// =============================================================================
// fu_pv.v
// Vertex association, reference list and charged payloads
// =============================================================================
`include "fu_defaults.vh"

module fu_pv #(
    parameter TRACKS = `FU_TRACKS
) (
    input wire clk,
    input wire rst_n,

    input wire [603:0] csr_config_bank0,
    input wire [603:0] csr_config_bank1,

    input wire        link_start,
    input wire [70:0] link_descriptor,
    input wire        link_result_valid,
    input wire [ 4:0] link_result_index,
    input wire [50:0] link_result_record,
    input wire        link_result_em,
    input wire        link_result_muon,

    input wire       puppi_reference_read_enable,
    input wire [4:0] puppi_reference_read_address,
    input wire [1:0] puppi_reference_read_bank,
    input wire       out_charged_read_enable,
    input wire [4:0] out_charged_read_address,
    input wire [1:0] out_charged_read_bank,

    output reg         pv_start,
    output reg  [70:0] pv_descriptor,
    output reg         pv_key_valid,
    output reg  [15:0] pv_key_pt,
    output reg  [ 5:0] pv_key_index,
    output reg         pv_done,
    output reg  [ 5:0] pv_reference_count,
    output wire [35:0] pv_reference_read_data,
    output wire [46:0] pv_charged_read_data,
    output reg  [10:0] pv_status_set
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PHASE_WIDTH = 7;
  localparam KEY_DELAY = PV_START_OFFSET - LINK_START_OFFSET;
  localparam DONE_DELAY = PV_DONE_OFFSET - LINK_START_OFFSET;
  localparam DELTA_WIDTH = Z0_WIDTH + 1;
  localparam BANK_DEPTH = 1 << TRACK_INDEX_WIDTH;
  localparam STORE_ADDRESS_WIDTH = SLOT_WIDTH + TRACK_INDEX_WIDTH;
  localparam REFERENCE_BANKS = 3;
  localparam PAYLOAD_BANKS = 4;

  // Sizes a schedule count; the counts are far below the phase range.
  function [PHASE_WIDTH-1:0] phase_count;
    /* verilator lint_off UNUSEDSIGNAL */
    input integer value;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      phase_count = value[PHASE_WIDTH-1:0];
    end
  endfunction

  localparam [PHASE_WIDTH-1:0] TRACK_WINDOW = phase_count(TRACKS);
  localparam [PHASE_WIDTH-1:0] KEY_FIRST_COUNT = phase_count(KEY_DELAY - 1);
  localparam [PHASE_WIDTH-1:0] FINISH_COUNT = phase_count(DONE_DELAY - 1);

  // ---------------------------------------------------------------------------
  // Chosen vertex
  // ---------------------------------------------------------------------------
  wire [   CFG_WIDTH-1:0] start_config = link_descriptor[DESC_BANK_BIT] ? csr_config_bank1
                                                                        : csr_config_bank0;
  wire [MODE_WIDTH-1:0] start_mode = link_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
  reg [CFG_MODE_WIDTH-1:0] start_mode_config;

  always @(*) begin
    case (start_mode)
      MODE_BARREL: start_mode_config = start_config[CFG_MODE_LSB+:CFG_MODE_WIDTH];
      MODE_ENDCAP: start_mode_config = start_config[CFG_MODE_LSB+CFG_MODE_WIDTH+:CFG_MODE_WIDTH];
      MODE_FORWARD: start_mode_config = start_config[CFG_MODE_LSB+2*CFG_MODE_WIDTH+:CFG_MODE_WIDTH];
      default: start_mode_config = {CFG_MODE_WIDTH{1'b0}};
    endcase
  end

  wire                   start_vertex0_valid = link_descriptor[DESC_VERTEX0_VALID_BIT];
  wire                   start_vertex1_valid = link_descriptor[DESC_VERTEX1_VALID_BIT];
  wire [   Z0_WIDTH-1:0] start_vertex0_z = link_descriptor[DESC_VERTEX0_Z_LSB+:Z0_WIDTH];
  wire [   Z0_WIDTH-1:0] start_vertex1_z = link_descriptor[DESC_VERTEX1_Z_LSB+:Z0_WIDTH];
  wire                   start_select1 = start_mode_config[CFG_VERTEX_SELECT];
  wire                   start_use1 = start_select1 ? start_vertex1_valid : ~start_vertex0_valid;
  wire                   start_no_vertex = ~start_vertex0_valid & ~start_vertex1_valid;

  // ---------------------------------------------------------------------------
  // Event state
  // ---------------------------------------------------------------------------
  reg                    event_active;
  reg  [PHASE_WIDTH-1:0] event_count;
  reg  [ DESC_WIDTH-1:0] event_descriptor;
  reg                    event_no_vertex;
  reg  [   Z0_WIDTH-1:0] event_vertex_z;
  reg  [COORD_WIDTH-1:0] event_eta_edge0;
  reg  [COORD_WIDTH-1:0] event_eta_edge1;
  reg  [   Z0_WIDTH-1:0] event_z0_cut0;
  reg  [   Z0_WIDTH-1:0] event_z0_cut1;
  reg  [   Z0_WIDTH-1:0] event_z0_cut2;

  wire                   stream_window = link_start | (event_active & (event_count < TRACK_WINDOW));
  wire                   finish = event_active & (event_count == FINISH_COUNT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_active <= 1'b0;
      event_count  <= {PHASE_WIDTH{1'b0}};
    end else if (link_start) begin
      event_active <= 1'b1;
      event_count  <= {{(PHASE_WIDTH - 1) {1'b0}}, 1'b1};
    end else if (event_active) begin
      event_active <= ~finish;
      event_count  <= event_count + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (link_start) begin
      event_descriptor <= link_descriptor;
      event_descriptor[DESC_FLAGS_LSB+FLAG_NO_VERTEX] <=
          link_descriptor[DESC_FLAGS_LSB+FLAG_NO_VERTEX] | start_no_vertex;
      event_no_vertex <= start_no_vertex;
      event_vertex_z <= start_use1 ? start_vertex1_z : start_vertex0_z;
      event_eta_edge0 <= start_mode_config[CFG_ETA_EDGE0+:COORD_WIDTH];
      event_eta_edge1 <= start_mode_config[CFG_ETA_EDGE1+:COORD_WIDTH];
      event_z0_cut0 <= start_mode_config[CFG_Z0_CUT0+:Z0_WIDTH];
      event_z0_cut1 <= start_mode_config[CFG_Z0_CUT1+:Z0_WIDTH];
      event_z0_cut2 <= start_mode_config[CFG_Z0_CUT2+:Z0_WIDTH];
    end
  end

  // ---------------------------------------------------------------------------
  // Result register
  // ---------------------------------------------------------------------------
  reg                          valid_s1;
  reg [ TRACK_INDEX_WIDTH-1:0] index_s1;
  reg [TRACK_RECORD_WIDTH-1:0] record_s1;
  reg                          em_s1;
  reg                          muon_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= stream_window & link_result_valid;
    end
  end

  always @(posedge clk) begin
    index_s1  <= link_result_index;
    record_s1 <= link_result_record;
    em_s1     <= link_result_em;
    muon_s1   <= link_result_muon;
  end

  // ---------------------------------------------------------------------------
  // Distance and band
  // ---------------------------------------------------------------------------
  wire signed [COORD_WIDTH-1:0] eta_s1 = record_s1[TRACK_RECORD_ETA_LSB+:COORD_WIDTH];
  wire signed [DELTA_WIDTH-1:0] z0_s1 = {
    record_s1[TRACK_RECORD_Z0_LSB+Z0_WIDTH-1], record_s1[TRACK_RECORD_Z0_LSB+:Z0_WIDTH]
  };
  wire signed [DELTA_WIDTH-1:0] vertex_z_s1 = {event_vertex_z[Z0_WIDTH-1], event_vertex_z};
  wire signed [COORD_WIDTH-1:0] eta_edge0 = event_eta_edge0;
  wire signed [COORD_WIDTH-1:0] eta_edge1 = event_eta_edge1;

  reg valid_s2;
  reg [TRACK_INDEX_WIDTH-1:0] index_s2;
  reg [TRACK_RECORD_WIDTH-1:0] record_s2;
  reg em_s2;
  reg muon_s2;
  reg [DELTA_WIDTH-1:0] delta_s2;
  reg [DELTA_WIDTH-1:0] delta_negated_s2;
  reg band0_s2;
  reg band1_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    index_s2         <= index_s1;
    record_s2        <= record_s1;
    em_s2            <= em_s1;
    muon_s2          <= muon_s1;
    delta_s2         <= z0_s1 - vertex_z_s1;
    delta_negated_s2 <= vertex_z_s1 - z0_s1;
    band0_s2         <= (eta_s1 < eta_edge0);
    band1_s2         <= (eta_s1 < eta_edge1);
  end

  // ---------------------------------------------------------------------------
  // Primary test
  // ---------------------------------------------------------------------------
  wire [DELTA_WIDTH-1:0] distance_s2 = delta_s2[DELTA_WIDTH-1] ? delta_negated_s2 : delta_s2;
  wire [Z0_WIDTH-1:0] cut_s2 = band0_s2 ? event_z0_cut0 : band1_s2 ? event_z0_cut1 : event_z0_cut2;
  wire primary_s2 = event_no_vertex | (distance_s2 <= {1'b0, cut_s2});

  reg reference_s3;
  reg [TRACK_INDEX_WIDTH-1:0] index_s3;
  reg [TRACK_RECORD_WIDTH-1:0] record_s3;
  reg [TYPE_WIDTH-1:0] type_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_s3 <= 1'b0;
      pv_key_valid <= 1'b0;
    end else begin
      reference_s3 <= valid_s2 & primary_s2;
      pv_key_valid <= valid_s2 & primary_s2 & ~record_s2[TRACK_RECORD_OVERLAP_BIT];
    end
  end

  always @(posedge clk) begin
    index_s3     <= index_s2;
    record_s3    <= record_s2;
    type_s3      <= muon_s2 ? TYPE_MUON : em_s2 ? TYPE_ELECTRON : TYPE_CHARGED_HADRON;
    pv_key_pt    <= record_s2[TRACK_RECORD_PT_LSB+:PT_WIDTH];
    pv_key_index <= {{(INDEX_WIDTH - TRACK_INDEX_WIDTH) {1'b0}}, index_s2};
  end

  // ---------------------------------------------------------------------------
  // Reference list
  // ---------------------------------------------------------------------------
  reg [CLUSTER_INDEX_WIDTH-1:0] reference_position;
  wire [REFERENCE_RECORD_WIDTH-1:0] reference_record = {
    record_s3[TRACK_RECORD_PHI_LSB+:COORD_WIDTH],
    record_s3[TRACK_RECORD_ETA_LSB+:COORD_WIDTH],
    record_s3[TRACK_RECORD_PT_LSB+:PT_WIDTH]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_position <= {CLUSTER_INDEX_WIDTH{1'b0}};
    end else if (link_start) begin
      reference_position <= {CLUSTER_INDEX_WIDTH{1'b0}};
    end else if (reference_s3) begin
      reference_position <= reference_position + 1'b1;
    end
  end

  fu_ram_1r1w #(
      .DEPTH        (REFERENCE_BANKS * BANK_DEPTH),
      .WIDTH        (REFERENCE_RECORD_WIDTH),
      .ADDRESS_WIDTH(STORE_ADDRESS_WIDTH)
  ) u_reference_list (
      .clk(clk),
      .write_enable(reference_s3),
      .write_address({
        event_descriptor[DESC_SLOT3_LSB+:SLOT_WIDTH], reference_position[TRACK_INDEX_WIDTH-1:0]
      }),
      .write_data(reference_record),
      .read_enable(puppi_reference_read_enable),
      .read_address({puppi_reference_read_bank, puppi_reference_read_address}),
      .read_data(pv_reference_read_data)
  );

  // ---------------------------------------------------------------------------
  // Charged payloads
  // ---------------------------------------------------------------------------
  wire [PAYLOAD_WIDTH-1:0] payload = {
    type_s3,
    WEIGHT_ONE[WEIGHT_WIDTH-1:0],
    record_s3[TRACK_RECORD_PHI_LSB+:COORD_WIDTH],
    record_s3[TRACK_RECORD_ETA_LSB+:COORD_WIDTH],
    record_s3[TRACK_RECORD_PT_LSB+:PT_WIDTH]
  };

  fu_ram_1r1w #(
      .DEPTH        (PAYLOAD_BANKS * BANK_DEPTH),
      .WIDTH        (PAYLOAD_WIDTH),
      .ADDRESS_WIDTH(STORE_ADDRESS_WIDTH)
  ) u_charged_payload (
      .clk          (clk),
      .write_enable (pv_key_valid),
      .write_address({event_descriptor[DESC_SLOT4_LSB+:SLOT_WIDTH], index_s3}),
      .write_data   (payload),
      .read_enable  (out_charged_read_enable),
      .read_address ({out_charged_read_bank, out_charged_read_address}),
      .read_data    (pv_charged_read_data)
  );

  // ---------------------------------------------------------------------------
  // Event strobes
  // ---------------------------------------------------------------------------
  wire key_first = event_active & (event_count == KEY_FIRST_COUNT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pv_start           <= 1'b0;
      pv_done            <= 1'b0;
      pv_reference_count <= {CLUSTER_INDEX_WIDTH{1'b0}};
      pv_status_set      <= {STATUS_WIDTH{1'b0}};
    end else begin
      pv_start                      <= key_first;
      pv_done                       <= finish;
      pv_status_set                 <= {STATUS_WIDTH{1'b0}};
      pv_status_set[FLAG_NO_VERTEX] <= key_first & event_no_vertex;
      if (finish) begin
        pv_reference_count <= reference_position;
      end
    end
  end

  always @(posedge clk) begin
    if (key_first) begin
      pv_descriptor <= event_descriptor;
    end
  end

  wire unused_bits = &{
    1'b0,
    start_config,
    start_mode_config,
    record_s3[TRACK_RECORD_WIDTH-1:TRACK_RECORD_PHI_LSB+COORD_WIDTH]
  };

endmodule
