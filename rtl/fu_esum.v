// =============================================================================
// fu_esum.v
// Cluster energy sums, calibration and neutral list
// =============================================================================
`include "fu_defaults.vh"

module fu_esum #(
    parameter TRACKS     = `FU_TRACKS,
    parameter HADRONIC   = `FU_HADRONIC,
    parameter EM         = `FU_EM,
    parameter PAIR_UNITS = `FU_PAIR_UNITS
) (
    input wire clk,
    input wire rst_n,

    input wire [603:0] csr_config_bank0,
    input wire [603:0] csr_config_bank1,
    input wire [  9:0] csr_gain_read_data,

    input wire        link_start,
    input wire [70:0] link_descriptor,
    input wire        link_result_valid,
    input wire [ 4:0] link_result_index,
    input wire [50:0] link_result_record,
    input wire        link_result_cluster_valid,
    input wire [ 5:0] link_result_cluster,
    input wire        link_result_em,
    input wire        link_result_muon,

    input wire [37:0] in_hadronic_read_data,
    input wire [37:0] in_em_read_data,

    input wire       puppi_neutral_read_enable,
    input wire [5:0] puppi_neutral_read_address,
    input wire       puppi_neutral_read_bank,
    input wire       puppi_forward_read_enable,
    input wire [5:0] puppi_forward_read_address,
    input wire       puppi_forward_read_bank,

    output wire       esum_hadronic_read_enable,
    output wire [5:0] esum_hadronic_read_address,
    output wire [1:0] esum_hadronic_read_bank,
    output wire       esum_em_read_enable,
    output wire [5:0] esum_em_read_address,
    output wire [1:0] esum_em_read_bank,
    output wire       esum_gain_read_enable,
    output wire       esum_gain_read_bank,
    output wire [5:0] esum_gain_read_address,

    output reg                    esum_done,
    output reg  [           70:0] esum_descriptor,
    output reg  [            5:0] esum_neutral_count,
    output reg  [HADRONIC+EM-1:0] esum_neutral_keep,
    output reg  [HADRONIC+EM-1:0] esum_neutral_reference,
    output wire [           43:0] esum_neutral_read_data,
    output wire [           43:0] esum_forward_read_data,
    output reg  [           10:0] esum_status_set
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EM_BASE = 20;
  localparam NEUTRALS = HADRONIC + EM;
  localparam NEUTRAL_KEEP_LIMIT = 2 * PAIR_UNITS;
  localparam FORWARD_REFERENCE_LIMIT = 30;
  localparam [CLUSTER_INDEX_WIDTH:0] NEUTRAL_KEEP_COUNT = NEUTRAL_KEEP_LIMIT[CLUSTER_INDEX_WIDTH:0];
  localparam PHASE_WIDTH = 7;
  localparam LIST_ADDRESS_WIDTH = CLUSTER_INDEX_WIDTH + 1;
  localparam THRESHOLD_WIDTH = CALIBRATED_WIDTH + 1;
  localparam PRODUCT_WIDTH = PT_WIDTH + GAIN_WIDTH;
  localparam BIN_FIRST_MSB = 4;
  localparam BIN_LAST = 7;

  // The scan reads a cluster sum only after the last track of the event has
  // been written back, three cycles after the last result. At small track
  // counts it starts later, so that it ends before the next event's handover.
  localparam DONE_DELAY = ESUM_DONE_OFFSET - LINK_START_OFFSET;
  localparam WRITEBACK_DELAY = TRACKS + 3;
  localparam OVERLAP_DELAY = DONE_DELAY - EVENT_INTERVAL + 2;
  localparam SCAN_DELAY = (WRITEBACK_DELAY > OVERLAP_DELAY) ? WRITEBACK_DELAY : OVERLAP_DELAY;
  localparam SCAN_LAST = SCAN_DELAY + NEUTRALS - 1;

  // Sizes a schedule count; the counts are far below the phase range.
  function [PHASE_WIDTH-1:0] phase_count;
    /* verilator lint_off UNUSEDSIGNAL */
    input integer value;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      phase_count = value[PHASE_WIDTH-1:0];
    end
  endfunction

  localparam [PHASE_WIDTH-1:0] HANDOVER_COUNT = phase_count(SCAN_DELAY - 1);
  localparam [PHASE_WIDTH-1:0] SCAN_FIRST_COUNT = phase_count(SCAN_DELAY);
  localparam [PHASE_WIDTH-1:0] SCAN_LAST_COUNT = phase_count(SCAN_LAST);
  localparam [PHASE_WIDTH-1:0] FINISH_COUNT = phase_count(DONE_DELAY - 1);
  localparam [PHASE_WIDTH-1:0] DONE_COUNT = phase_count(DONE_DELAY);
  localparam [PHASE_WIDTH-1:0] TRACK_WINDOW = phase_count(TRACKS);
  localparam [PHASE_WIDTH-1:0] LAST_HADRONIC = phase_count(HADRONIC - 1);

  // ---------------------------------------------------------------------------
  // Accumulate phase
  // ---------------------------------------------------------------------------
  reg accumulate_active;
  reg [PHASE_WIDTH-1:0] accumulate_count;
  reg [DESC_WIDTH-1:0] accumulate_descriptor;

  wire [DESC_WIDTH-1:0] stream_descriptor = link_start ? link_descriptor : accumulate_descriptor;
  wire [MODE_WIDTH-1:0] stream_mode = stream_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
  wire stream_window = link_start | (accumulate_active & (accumulate_count < TRACK_WINDOW));
  wire stream_sums = (stream_mode == MODE_BARREL) | (stream_mode == MODE_ENDCAP);
  wire handover = accumulate_active & (accumulate_count == HANDOVER_COUNT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_active <= 1'b0;
      accumulate_count  <= {PHASE_WIDTH{1'b0}};
    end else if (link_start) begin
      accumulate_active <= 1'b1;
      accumulate_count  <= {{(PHASE_WIDTH - 1) {1'b0}}, 1'b1};
    end else if (accumulate_active) begin
      accumulate_active <= ~handover;
      accumulate_count  <= accumulate_count + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (link_start) begin
      accumulate_descriptor <= link_descriptor;
    end
  end

  // ---------------------------------------------------------------------------
  // Track sums
  // ---------------------------------------------------------------------------
  reg                           accumulate_valid_r;
  reg                           accumulate_bank_r;
  reg [CLUSTER_INDEX_WIDTH-1:0] accumulate_cluster_r;
  reg [           PT_WIDTH-1:0] accumulate_pt_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_valid_r <= 1'b0;
    end else begin
      accumulate_valid_r <= stream_window & stream_sums & link_result_valid
                          & link_result_cluster_valid & ~link_result_muon;
    end
  end

  always @(posedge clk) begin
    accumulate_bank_r    <= stream_descriptor[DESC_SLOT4_LSB];
    accumulate_cluster_r <= link_result_cluster;
    accumulate_pt_r      <= link_result_record[TRACK_RECORD_PT_LSB+:PT_WIDTH];
  end

  wire                           scan_read_x0;
  wire [CLUSTER_INDEX_WIDTH-1:0] scan_cluster_x0;
  wire [   CALIBRATED_WIDTH-1:0] sum_x1;
  reg  [         DESC_WIDTH-1:0] scan_descriptor;

  fu_esum_accumulate #(
      .EM(EM)
  ) u_accumulate (
      .clk                  (clk),
      .rst_n                (rst_n),
      .accumulate_clear     (link_start),
      .accumulate_clear_bank(link_descriptor[DESC_SLOT4_LSB]),
      .accumulate_valid_r   (accumulate_valid_r),
      .accumulate_bank_r    (accumulate_bank_r),
      .accumulate_cluster_r (accumulate_cluster_r),
      .accumulate_pt_r      (accumulate_pt_r),
      .scan_read_enable     (scan_read_x0),
      .scan_read_bank       (scan_descriptor[DESC_SLOT4_LSB]),
      .scan_read_address    (scan_cluster_x0),
      .scan_read_sum        (sum_x1)
  );

  // ---------------------------------------------------------------------------
  // Scan phase
  // ---------------------------------------------------------------------------
  reg scan_active;
  reg [PHASE_WIDTH-1:0] scan_count;
  reg [CLUSTER_INDEX_WIDTH-1:0] scan_local;
  reg scan_in_em;
  reg [CLUSTER_INDEX_WIDTH-1:0] scan_cluster;
  reg [RESOLUTION_WIDTH-1:0] resolution_hadronic;
  reg [RESOLUTION_WIDTH-1:0] resolution_em;

  wire [MODE_WIDTH-1:0] scan_mode = scan_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
  wire scan_endcap = (scan_mode == MODE_ENDCAP);
  wire scan_uses_hadronic = (scan_mode != MODE_RESERVED);
  wire scan_uses_em = (scan_mode == MODE_BARREL) | (scan_mode == MODE_FORWARD);
  wire [HADRONIC_COUNT_WIDTH-1:0] hadronic_count = scan_descriptor[DESC_HADRONIC_COUNT_LSB+:HADRONIC_COUNT_WIDTH];
  wire [EM_COUNT_WIDTH-1:0] em_count = scan_descriptor[DESC_EM_COUNT_LSB+:EM_COUNT_WIDTH];
  wire scan_finish = scan_active & (scan_count == FINISH_COUNT);
  wire last_hadronic = ({1'b0, scan_local} == LAST_HADRONIC);

  assign scan_read_x0    = scan_active & (scan_count >= SCAN_FIRST_COUNT) & (scan_count <= SCAN_LAST_COUNT);
  assign scan_cluster_x0 = scan_cluster;

  wire slot_valid_x0 = scan_read_x0
                     & (scan_in_em ? (scan_uses_em & (scan_local < {2'd0, em_count}))
                                   : (scan_uses_hadronic & (scan_local < {1'b0, hadronic_count})));

  // Configuration of the event, taken from its bank at the handover
  wire [CFG_WIDTH-1:0] handover_config = accumulate_descriptor[DESC_BANK_BIT] ? csr_config_bank1
                                                                             : csr_config_bank0;
  reg [RESOLUTION_WIDTH-1:0] handover_resolution_hadronic;
  reg [RESOLUTION_WIDTH-1:0] handover_resolution_em;

  always @(*) begin
    case (accumulate_descriptor[DESC_MODE_LSB+:MODE_WIDTH])
      MODE_BARREL: begin
        handover_resolution_hadronic = handover_config[CFG_MODE_LSB+CFG_RESOLUTION_HAD+:RESOLUTION_WIDTH];
        handover_resolution_em = handover_config[CFG_MODE_LSB+CFG_RESOLUTION_EM+:RESOLUTION_WIDTH];
      end
      MODE_ENDCAP: begin
        handover_resolution_hadronic =
            handover_config[CFG_MODE_LSB+CFG_MODE_WIDTH+CFG_RESOLUTION_HAD+:RESOLUTION_WIDTH];
        handover_resolution_em =
            handover_config[CFG_MODE_LSB+CFG_MODE_WIDTH+CFG_RESOLUTION_EM+:RESOLUTION_WIDTH];
      end
      MODE_FORWARD: begin
        handover_resolution_hadronic =
            handover_config[CFG_MODE_LSB+2*CFG_MODE_WIDTH+CFG_RESOLUTION_HAD+:RESOLUTION_WIDTH];
        handover_resolution_em =
            handover_config[CFG_MODE_LSB+2*CFG_MODE_WIDTH+CFG_RESOLUTION_EM+:RESOLUTION_WIDTH];
      end
      default: begin
        handover_resolution_hadronic = {RESOLUTION_WIDTH{1'b0}};
        handover_resolution_em       = {RESOLUTION_WIDTH{1'b0}};
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active  <= 1'b0;
      scan_count   <= {PHASE_WIDTH{1'b0}};
      scan_local   <= {CLUSTER_INDEX_WIDTH{1'b0}};
      scan_in_em   <= 1'b0;
      scan_cluster <= {CLUSTER_INDEX_WIDTH{1'b0}};
    end else if (handover) begin
      scan_active <= 1'b1;
      scan_count <= SCAN_FIRST_COUNT;
      scan_local <= {CLUSTER_INDEX_WIDTH{1'b0}};
      scan_in_em <= (HADRONIC == 0);
      scan_cluster <= (HADRONIC == 0) ? EM_BASE[CLUSTER_INDEX_WIDTH-1:0] : {CLUSTER_INDEX_WIDTH{1'b0}};
    end else if (scan_active) begin
      scan_active <= (scan_count != DONE_COUNT);
      scan_count  <= scan_count + 1'b1;
      if (scan_read_x0) begin
        if (!scan_in_em && last_hadronic) begin
          scan_local   <= {CLUSTER_INDEX_WIDTH{1'b0}};
          scan_in_em   <= 1'b1;
          scan_cluster <= EM_BASE[CLUSTER_INDEX_WIDTH-1:0];
        end else begin
          scan_local   <= scan_local + 1'b1;
          scan_cluster <= scan_cluster + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (handover) begin
      scan_descriptor     <= accumulate_descriptor;
      resolution_hadronic <= handover_resolution_hadronic;
      resolution_em       <= handover_resolution_em;
    end
  end

  assign esum_hadronic_read_enable  = slot_valid_x0 & ~scan_in_em;
  assign esum_hadronic_read_address = scan_local;
  assign esum_hadronic_read_bank    = scan_descriptor[DESC_SLOT3_LSB+:SLOT_WIDTH];
  assign esum_em_read_enable        = slot_valid_x0 & scan_in_em;
  assign esum_em_read_address       = scan_local;
  assign esum_em_read_bank          = scan_descriptor[DESC_SLOT3_LSB+:SLOT_WIDTH];

  // ---------------------------------------------------------------------------
  // Record and threshold
  // ---------------------------------------------------------------------------
  reg                           valid_x1;
  reg                           in_em_x1;
  reg [CLUSTER_INDEX_WIDTH-1:0] cluster_x1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_x1 <= 1'b0;
    end else begin
      valid_x1 <= slot_valid_x0;
    end
  end

  always @(posedge clk) begin
    in_em_x1   <= scan_in_em;
    cluster_x1 <= scan_cluster;
  end

  wire [CLUSTER_RECORD_WIDTH-1:0] record_x1 = in_em_x1 ? in_em_read_data : in_hadronic_read_data;
  wire [PT_WIDTH-1:0] raw_x1 = record_x1[CLUSTER_RECORD_PT_LSB+:PT_WIDTH];
  wire em_type_x1 = in_em_x1 | (scan_endcap & record_x1[CLUSTER_RECORD_EM_BIT]);
  wire [RESOLUTION_WIDTH-1:0] resolution_x1 = em_type_x1 ? resolution_em : resolution_hadronic;
  wire [     THRESHOLD_WIDTH-1:0] threshold_x1 = {1'b0, sum_x1}
                                             + {{(THRESHOLD_WIDTH - RESOLUTION_WIDTH) {1'b0}}, resolution_x1};

  // Coarse bin from the highest set bit
  reg [GAIN_BIN_WIDTH-1:0] bin_x1;
  integer bit_index;

  always @(*) begin
    bin_x1 = {GAIN_BIN_WIDTH{1'b0}};
    for (bit_index = BIN_FIRST_MSB; bit_index < PT_WIDTH; bit_index = bit_index + 1) begin
      if (raw_x1[bit_index]) begin
        bin_x1 = (bit_index - 3 > BIN_LAST) ? BIN_LAST[GAIN_BIN_WIDTH-1:0]
                                            : bit_index[GAIN_BIN_WIDTH-1:0] - 3'd3;
      end
    end
  end

  reg                            valid_x2;
  reg                            em_type_x2;
  reg [      GAIN_BIN_WIDTH-1:0] bin_x2;
  reg [CLUSTER_RECORD_WIDTH-1:0] record_x2;
  reg [ CLUSTER_INDEX_WIDTH-1:0] cluster_x2;
  reg [    CALIBRATED_WIDTH-1:0] sum_x2;
  reg [     THRESHOLD_WIDTH-1:0] threshold_x2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_x2 <= 1'b0;
    end else begin
      valid_x2 <= valid_x1;
    end
  end

  always @(posedge clk) begin
    em_type_x2   <= em_type_x1;
    bin_x2       <= bin_x1;
    record_x2    <= record_x1;
    cluster_x2   <= cluster_x1;
    sum_x2       <= sum_x1;
    threshold_x2 <= threshold_x1;
  end

  // ---------------------------------------------------------------------------
  // Gain lookup
  // ---------------------------------------------------------------------------
  assign esum_gain_read_enable  = valid_x2;
  assign esum_gain_read_bank    = scan_descriptor[DESC_BANK_BIT];
  assign esum_gain_read_address = {scan_mode, em_type_x2, bin_x2};

  reg                            valid_x3;
  reg                            em_type_x3;
  reg [CLUSTER_RECORD_WIDTH-1:0] record_x3;
  reg [ CLUSTER_INDEX_WIDTH-1:0] cluster_x3;
  reg [    CALIBRATED_WIDTH-1:0] sum_x3;
  reg [     THRESHOLD_WIDTH-1:0] threshold_x3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_x3 <= 1'b0;
    end else begin
      valid_x3 <= valid_x2;
    end
  end

  always @(posedge clk) begin
    em_type_x3   <= em_type_x2;
    record_x3    <= record_x2;
    cluster_x3   <= cluster_x2;
    sum_x3       <= sum_x2;
    threshold_x3 <= threshold_x2;
  end

  // ---------------------------------------------------------------------------
  // Calibration multiply
  // ---------------------------------------------------------------------------
  wire [PRODUCT_WIDTH-1:0] product_x3 = record_x3[CLUSTER_RECORD_PT_LSB+:PT_WIDTH] * csr_gain_read_data;

  reg valid_x4;
  reg em_type_x4;
  reg [CLUSTER_RECORD_WIDTH-1:0] record_x4;
  reg [CLUSTER_INDEX_WIDTH-1:0] cluster_x4;
  reg [CALIBRATED_WIDTH-1:0] sum_x4;
  reg [THRESHOLD_WIDTH-1:0] threshold_x4;
  reg [PRODUCT_WIDTH-1:0] product_x4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_x4 <= 1'b0;
    end else begin
      valid_x4 <= valid_x3;
    end
  end

  always @(posedge clk) begin
    em_type_x4   <= em_type_x3;
    record_x4    <= record_x3;
    cluster_x4   <= cluster_x3;
    sum_x4       <= sum_x3;
    threshold_x4 <= threshold_x3;
    product_x4   <= product_x3;
  end

  // ---------------------------------------------------------------------------
  // Neutral test
  // ---------------------------------------------------------------------------
  wire [    CALIBRATED_WIDTH-1:0] calibrated_x4 = product_x4[GAIN_FRACTION+:CALIBRATED_WIDTH];
  wire                            neutral_x4 = ({1'b0, calibrated_x4} > threshold_x4);
  wire [    CALIBRATED_WIDTH-1:0] difference_x4 = calibrated_x4 - sum_x4;

  reg                             neutral_x5;
  reg                             em_type_x5;
  reg  [CLUSTER_RECORD_WIDTH-1:0] record_x5;
  reg  [ CLUSTER_INDEX_WIDTH-1:0] cluster_x5;
  reg  [    CALIBRATED_WIDTH-1:0] difference_x5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neutral_x5 <= 1'b0;
    end else begin
      neutral_x5 <= valid_x4 & neutral_x4;
    end
  end

  always @(posedge clk) begin
    em_type_x5    <= em_type_x4;
    record_x5     <= record_x4;
    cluster_x5    <= cluster_x4;
    difference_x5 <= difference_x4;
  end

  // ---------------------------------------------------------------------------
  // Neutral pT clamp
  // ---------------------------------------------------------------------------
  wire [PT_WIDTH-1:0] raw_x5 = record_x5[CLUSTER_RECORD_PT_LSB+:PT_WIDTH];
  wire [PT_WIDTH-1:0] pt_x5 = (difference_x5 < {{(CALIBRATED_WIDTH - PT_WIDTH) {1'b0}}, raw_x5})
                            ? difference_x5[PT_WIDTH-1:0]
                            : raw_x5;

  reg neutral_x6;
  reg [NEUTRAL_RECORD_WIDTH-1:0] neutral_record_x6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neutral_x6 <= 1'b0;
    end else begin
      neutral_x6 <= neutral_x5;
    end
  end

  always @(posedge clk) begin
    neutral_record_x6[NEUTRAL_RECORD_PT_LSB+:PT_WIDTH] <= pt_x5;
    neutral_record_x6[NEUTRAL_RECORD_ETA_LSB+:COORD_WIDTH]            <=
        record_x5[CLUSTER_RECORD_ETA_LSB+:COORD_WIDTH];
    neutral_record_x6[NEUTRAL_RECORD_PHI_LSB+:COORD_WIDTH]            <=
        record_x5[CLUSTER_RECORD_PHI_LSB+:COORD_WIDTH];
    neutral_record_x6[NEUTRAL_RECORD_PHOTON_BIT] <= em_type_x5;
    neutral_record_x6[NEUTRAL_RECORD_OVERLAP_BIT] <= record_x5[CLUSTER_RECORD_OVERLAP_BIT];
    neutral_record_x6[NEUTRAL_RECORD_CLUSTER_LSB+:CLUSTER_INDEX_WIDTH] <= cluster_x5;
  end

  // ---------------------------------------------------------------------------
  // Neutral list
  // ---------------------------------------------------------------------------
  reg  [CLUSTER_INDEX_WIDTH-1:0] neutral_position;
  wire                           list_bank = scan_descriptor[DESC_SLOT4_LSB];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neutral_position <= {CLUSTER_INDEX_WIDTH{1'b0}};
    end else if (handover) begin
      neutral_position <= {CLUSTER_INDEX_WIDTH{1'b0}};
    end else if (neutral_x6) begin
      neutral_position <= neutral_position + 1'b1;
    end
  end

  // Two copies take the same writes and give fu_puppi two read ports
  fu_ram_1r1w #(
      .DEPTH        (2 * NEUTRALS),
      .WIDTH        (NEUTRAL_RECORD_WIDTH),
      .ADDRESS_WIDTH(LIST_ADDRESS_WIDTH)
  ) u_neutral_list (
      .clk          (clk),
      .write_enable (neutral_x6),
      .write_address({neutral_position, list_bank}),
      .write_data   (neutral_record_x6),
      .read_enable  (puppi_neutral_read_enable),
      .read_address ({puppi_neutral_read_address, puppi_neutral_read_bank}),
      .read_data    (esum_neutral_read_data)
  );

  fu_ram_1r1w #(
      .DEPTH        (2 * NEUTRALS),
      .WIDTH        (NEUTRAL_RECORD_WIDTH),
      .ADDRESS_WIDTH(LIST_ADDRESS_WIDTH)
  ) u_forward_list (
      .clk          (clk),
      .write_enable (neutral_x6),
      .write_address({neutral_position, list_bank}),
      .write_data   (neutral_record_x6),
      .read_enable  (puppi_forward_read_enable),
      .read_address ({puppi_forward_read_address, puppi_forward_read_bank}),
      .read_data    (esum_forward_read_data)
  );

  // ---------------------------------------------------------------------------
  // Truncation tracker
  // ---------------------------------------------------------------------------
  wire [NEUTRALS-1:0] tracker_keep;
  wire [NEUTRALS-1:0] tracker_reference;

  fu_esum_tracker #(
      .NEUTRALS       (NEUTRALS),
      .KEEP_LIMIT     (NEUTRAL_KEEP_LIMIT),
      .REFERENCE_LIMIT(FORWARD_REFERENCE_LIMIT)
  ) u_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .tracker_clear    (handover),
      .tracker_insert   (neutral_x6),
      .tracker_overlap  (neutral_record_x6[NEUTRAL_RECORD_OVERLAP_BIT]),
      .tracker_pt       (neutral_record_x6[NEUTRAL_RECORD_PT_LSB+:PT_WIDTH]),
      .tracker_position (neutral_position),
      .tracker_count    (neutral_position),
      .tracker_keep     (tracker_keep),
      .tracker_reference(tracker_reference)
  );

  // ---------------------------------------------------------------------------
  // Event results
  // ---------------------------------------------------------------------------
  wire truncated = ({1'b0, neutral_position} > NEUTRAL_KEEP_COUNT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      esum_done              <= 1'b0;
      esum_status_set        <= {STATUS_WIDTH{1'b0}};
      esum_neutral_count     <= {CLUSTER_INDEX_WIDTH{1'b0}};
      esum_neutral_keep      <= {NEUTRALS{1'b0}};
      esum_neutral_reference <= {NEUTRALS{1'b0}};
    end else begin
      esum_done                           <= scan_finish;
      esum_status_set                     <= {STATUS_WIDTH{1'b0}};
      esum_status_set[FLAG_NEUTRAL_TRUNC] <= scan_finish & truncated;
      if (scan_finish) begin
        esum_neutral_count     <= neutral_position;
        esum_neutral_keep      <= tracker_keep;
        esum_neutral_reference <= tracker_reference;
      end
    end
  end

  always @(posedge clk) begin
    if (scan_finish) begin
      esum_descriptor <= scan_descriptor;
      esum_descriptor[DESC_FLAGS_LSB+FLAG_NEUTRAL_TRUNC] <=
          scan_descriptor[DESC_FLAGS_LSB+FLAG_NEUTRAL_TRUNC] | truncated;
    end
  end

  wire unused_inputs = &{
    1'b0,
    link_result_index,
    link_result_record[TRACK_RECORD_WIDTH-1:PT_WIDTH],
    link_result_em,
    handover_config,
    product_x4[GAIN_FRACTION-1:0]
  };

endmodule
