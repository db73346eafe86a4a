// =============================================================================
// fu_link.v
// Track to cluster and muon linker
// =============================================================================
`include "fu_defaults.vh"

module fu_link #(
    parameter TRACKS     = `FU_TRACKS,
    parameter HADRONIC   = `FU_HADRONIC,
    parameter EM         = `FU_EM,
    parameter MUONS      = `FU_MUONS,
    parameter LINK_LANES = `FU_LINK_LANES
) (
    clk,
    rst_n,
    csr_config_bank0,
    csr_config_bank1,
    in_close,
    in_descriptor,
    in_lane_records,
    in_track_read_data,
    link_track_read_enable,
    link_track_read_address,
    link_track_read_bank,
    link_start,
    link_descriptor,
    link_result_valid,
    link_result_index,
    link_result_record,
    link_result_cluster_valid,
    link_result_cluster,
    link_result_em,
    link_result_muon
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = LINK_LANES;
  localparam RECORDS = HADRONIC + EM + MUONS;
  localparam LANE_BUS_WIDTH = RECORDS * LANE_RECORD_WIDTH;
  localparam LANE_INDEX_WIDTH = (LANES > 1) ? $clog2(LANES) : 1;
  localparam TREE_PAYLOAD_WIDTH = 1 + LANE_INDEX_WIDTH;
  localparam EM_PASSES = (EM + MUONS + LANES - 1) / LANES;
  localparam HADRONIC_PASSES = (HADRONIC + LANES - 1) / LANES;
  localparam PASSES = EM_PASSES + HADRONIC_PASSES;
  localparam PASS_WIDTH = (PASSES > 2) ? $clog2(PASSES) : 1;
  localparam PASS_CODES = 1 << PASS_WIDTH;
  // Track read to result output
  localparam RESULT_DELAY = 8;
  localparam LAST_PASS_START = LINK_START_OFFSET - RESULT_DELAY;
  localparam PASS_STRIDE = (PASSES > 1) ? LAST_PASS_START / (PASSES - 1) : LAST_PASS_START;
  localparam PASS_CYCLES = 30;
  localparam [CLUSTER_INDEX_WIDTH-1:0] EM_BASE = 20;
  localparam STRIDE_LAST_NUMBER = PASS_STRIDE - 1;
  localparam LONG_LAST_NUMBER = LAST_PASS_START - (PASSES - 2) * PASS_STRIDE - 1;
  localparam [TRACK_INDEX_WIDTH-1:0] STRIDE_LAST = STRIDE_LAST_NUMBER[TRACK_INDEX_WIDTH-1:0];
  localparam [TRACK_INDEX_WIDTH-1:0] LONG_LAST = LONG_LAST_NUMBER[TRACK_INDEX_WIDTH-1:0];
  localparam [TRACK_INDEX_WIDTH-1:0] PASS_LAST = PASS_CYCLES - 1;
  localparam FINAL_PASS_NUMBER = PASSES - 1;
  localparam LONG_PASS_NUMBER = PASSES - 2;
  localparam [PASS_WIDTH-1:0] FINAL_PASS = FINAL_PASS_NUMBER[PASS_WIDTH-1:0];
  localparam [PASS_WIDTH-1:0] LONG_PASS = LONG_PASS_NUMBER[PASS_WIDTH-1:0];
  localparam [PASS_WIDTH-1:0] FIRST_HADRONIC_PASS = EM_PASSES[PASS_WIDTH-1:0];
  localparam FINAL_BASE_NUMBER = (HADRONIC_PASSES - 1) * LANES;
  localparam [CLUSTER_INDEX_WIDTH-1:0] FINAL_BASE = FINAL_BASE_NUMBER[CLUSTER_INDEX_WIDTH-1:0];
  localparam TRACK_LAST_NUMBER = TRACKS - 1;
  localparam [TRACK_INDEX_WIDTH-1:0] TRACK_LAST = TRACK_LAST_NUMBER[TRACK_INDEX_WIDTH-1:0];
  localparam ITEMS = (EM > HADRONIC) ? EM : HADRONIC;
  localparam ITEM_WIDTH = (ITEMS > 1) ? $clog2(ITEMS) : 1;
  localparam HADRONIC_STORED = (HADRONIC_PASSES > 1) ? 1 : 0;
  localparam BUFFER_WIDTH = 1 + CUT_WIDTH + ITEM_WIDTH + 2 * HADRONIC_STORED;
  localparam BUFFER_ADDRESS_WIDTH = (TRACKS > 1) ? $clog2(TRACKS) : 1;

  // Record of a lane in a pass, -1 for an idle lane
  function integer lane_record;
    input integer pass_number;
    input integer lane_number;
    integer item;
    begin
      if (pass_number < EM_PASSES) begin
        item        = pass_number * LANES + lane_number;
        lane_record = (item < EM + MUONS) ? HADRONIC + item : -1;
      end else begin
        item        = (pass_number - EM_PASSES) * LANES + lane_number;
        lane_record = (item < HADRONIC) ? item : -1;
      end
    end
  endfunction

  // Number of the first item of a pass within its cluster list
  function integer pass_base;
    input integer pass_number;
    begin
      if (pass_number < EM_PASSES) pass_base = pass_number * LANES;
      else pass_base = (pass_number - EM_PASSES) * LANES;
    end
  endfunction

  input wire clk;
  input wire rst_n;
  input wire [CFG_WIDTH-1:0] csr_config_bank0;
  input wire [CFG_WIDTH-1:0] csr_config_bank1;
  input wire in_close;
  input wire [DESC_WIDTH-1:0] in_descriptor;
  // EM and muon lane records carry an em bit that is never read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LANE_BUS_WIDTH-1:0] in_lane_records;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TRACK_RECORD_WIDTH-1:0] in_track_read_data;
  output wire link_track_read_enable;
  output wire [TRACK_INDEX_WIDTH-1:0] link_track_read_address;
  output wire link_track_read_bank;
  output reg link_start;
  output wire [DESC_WIDTH-1:0] link_descriptor;
  output reg link_result_valid;
  output reg [TRACK_INDEX_WIDTH-1:0] link_result_index;
  output reg [TRACK_RECORD_WIDTH-1:0] link_result_record;
  output reg link_result_cluster_valid;
  output reg [CLUSTER_INDEX_WIDTH-1:0] link_result_cluster;
  output reg link_result_em;
  output reg link_result_muon;

  // ---------------------------------------------------------------------------
  // Event configuration
  // ---------------------------------------------------------------------------
  wire [MODE_WIDTH-1:0] close_mode = in_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
  wire close_barrel = (close_mode == MODE_BARREL);
  wire close_endcap = (close_mode == MODE_ENDCAP);
  wire close_tracked = close_barrel | close_endcap;

  // Only the link cuts and the quality minimum are read from the bank
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_WIDTH-1:0] close_config = in_descriptor[DESC_BANK_BIT] ? csr_config_bank1 : csr_config_bank0;
  reg [CFG_MODE_WIDTH-1:0] close_mode_config;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    case (close_mode)
      MODE_BARREL: close_mode_config = close_config[CFG_MODE_LSB+:CFG_MODE_WIDTH];
      MODE_ENDCAP: close_mode_config = close_config[CFG_MODE_LSB+CFG_MODE_WIDTH+:CFG_MODE_WIDTH];
      MODE_FORWARD: close_mode_config = close_config[CFG_MODE_LSB+2*CFG_MODE_WIDTH+:CFG_MODE_WIDTH];
      default: close_mode_config = {CFG_MODE_WIDTH{1'b0}};
    endcase
  end

  wire [TRACK_COUNT_WIDTH-1:0] close_track_count =
      close_tracked ? in_descriptor[DESC_TRACK_COUNT_LSB+:TRACK_COUNT_WIDTH] : {TRACK_COUNT_WIDTH{1'b0}};
  wire [HADRONIC_COUNT_WIDTH-1:0] close_hadronic_count =
      in_descriptor[DESC_HADRONIC_COUNT_LSB+:HADRONIC_COUNT_WIDTH];
  wire [EM_COUNT_WIDTH-1:0] close_em_count = in_descriptor[DESC_EM_COUNT_LSB+:EM_COUNT_WIDTH];
  wire [MUON_COUNT_WIDTH-1:0] close_muon_count = in_descriptor[DESC_MUON_COUNT_LSB+:MUON_COUNT_WIDTH];

  // Per-event registers
  reg [DESC_WIDTH-1:0] event_descriptor;
  reg event_read_bank;
  reg [TRACK_COUNT_WIDTH-1:0] event_track_count;
  reg [QUALITY_WIDTH-1:0] event_quality_min;
  reg [CUT_WIDTH-1:0] event_cluster_cut;
  reg [CUT_WIDTH-1:0] event_muon_cut;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_read_bank   <= 1'b0;
      event_track_count <= {TRACK_COUNT_WIDTH{1'b0}};
    end else if (in_close) begin
      event_read_bank   <= in_descriptor[DESC_SLOT4_LSB];
      event_track_count <= close_track_count;
    end
  end

  always @(posedge clk) begin
    if (in_close) begin
      event_descriptor  <= in_descriptor;
      event_quality_min <= close_mode_config[CFG_QUALITY_MIN+:QUALITY_WIDTH];
      event_cluster_cut <= close_mode_config[CFG_CLUSTER_CUT+:CUT_WIDTH];
      event_muon_cut    <= close_mode_config[CFG_MUON_CUT+:CUT_WIDTH];
    end
  end

  assign link_descriptor = event_descriptor;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  generate
    // The tree and the lane index hold at most 32 lanes
    if (LANES < 1 || LANES > 32) begin : g_lanes_check
      fu_link_error_lanes_out_of_range u_error ();
    end
    // The datasheet range of TRACKS starts at two
    if (TRACKS < 2) begin : g_tracks_check
      fu_link_error_tracks_below_two u_error ();
    end
    // Every pass but the last reads TRACKS slots before the next one starts
    if (PASS_STRIDE < TRACKS || PASS_STRIDE < 2) begin : g_passes_check
      fu_link_error_passes_exceed_schedule u_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Lane registers
  // ---------------------------------------------------------------------------
  // The EM clusters and then the muons take the first passes, the hadronic
  // clusters the rest. A lane of the event is last read at T0 + 60, before
  // the next close at T0 + 63 at the earliest, so one copy is enough.
  wire [  RECORDS*COORD_WIDTH-1:0] record_eta;
  wire [  RECORDS*COORD_WIDTH-1:0] record_phi;
  wire [         PASSES*LANES-1:0] close_lane_valid;
  wire [HADRONIC_PASSES*LANES-1:0] close_lane_em;
  wire [                MUONS-1:0] close_muon_valid;
  reg  [         PASSES*LANES-1:0] lane_cluster_valid;
  reg  [HADRONIC_PASSES*LANES-1:0] lane_em;
  reg  [                MUONS-1:0] muon_valid;

  genvar record;
  genvar pass;
  genvar lane;
  generate
    for (record = 0; record < RECORDS; record = record + 1) begin : g_record
      localparam RECORD_LSB = record * LANE_RECORD_WIDTH;
      reg [COORD_WIDTH-1:0] eta_q;
      reg [COORD_WIDTH-1:0] phi_q;

      always @(posedge clk) begin
        if (in_close) begin
          eta_q <= in_lane_records[RECORD_LSB+LANE_RECORD_ETA_LSB+:COORD_WIDTH];
          phi_q <= in_lane_records[RECORD_LSB+LANE_RECORD_PHI_LSB+:COORD_WIDTH];
        end
      end

      assign record_eta[record*COORD_WIDTH+:COORD_WIDTH] = eta_q;
      assign record_phi[record*COORD_WIDTH+:COORD_WIDTH] = phi_q;
    end

    for (pass = 0; pass < PASSES; pass = pass + 1) begin : g_pass_load
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_load
        localparam SLOT = pass * LANES + lane;
        localparam RECORD = lane_record(pass, lane);

        if (pass < EM_PASSES && RECORD >= 0 && RECORD < HADRONIC + EM) begin : g_em
          localparam EM_NUMBER = RECORD - HADRONIC;
          localparam [EM_COUNT_WIDTH-1:0] EM_INDEX = EM_NUMBER[EM_COUNT_WIDTH-1:0];
          assign close_lane_valid[SLOT] = close_barrel & (close_em_count > EM_INDEX);
        end else if (pass >= EM_PASSES && RECORD >= 0) begin : g_hadronic
          localparam [HADRONIC_COUNT_WIDTH-1:0] HADRONIC_INDEX = RECORD[HADRONIC_COUNT_WIDTH-1:0];
          assign close_lane_valid[SLOT] = close_tracked & (close_hadronic_count > HADRONIC_INDEX);
        end else begin : g_idle
          assign close_lane_valid[SLOT] = 1'b0;
        end

        if (pass >= EM_PASSES && RECORD >= 0) begin : g_hadronic_em
          assign close_lane_em[SLOT-EM_PASSES*LANES] = close_endcap
              & in_lane_records[RECORD*LANE_RECORD_WIDTH+LANE_RECORD_EM_BIT];
        end else if (pass >= EM_PASSES) begin : g_idle_em
          assign close_lane_em[SLOT-EM_PASSES*LANES] = 1'b0;
        end
      end
    end
  endgenerate

  // Muon lane masks
  genvar muon;
  generate
    for (muon = 0; muon < MUONS; muon = muon + 1) begin : g_muon_load
      localparam [MUON_COUNT_WIDTH-1:0] MUON_INDEX = muon;
      assign close_muon_valid[muon] = close_barrel & (close_muon_count > MUON_INDEX);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_cluster_valid <= {(PASSES * LANES) {1'b0}};
      muon_valid         <= {MUONS{1'b0}};
    end else if (in_close) begin
      lane_cluster_valid <= close_lane_valid;
      muon_valid         <= close_muon_valid;
    end
  end

  always @(posedge clk) begin
    if (in_close) begin
      lane_em <= close_lane_em;
    end
  end

  // ---------------------------------------------------------------------------
  // Track read sequencer
  // ---------------------------------------------------------------------------
  // Slot 0 of the first pass is read in the close cycle itself, so the first
  // read is driven straight from the close strobe and the incoming descriptor.
  // Passes start PASS_STRIDE apart, the one before the last runs up to
  // LAST_PASS_START, and the last runs PASS_CYCLES.
  reg                          sequence_active;
  reg  [       PASS_WIDTH-1:0] sequence_pass;
  reg  [TRACK_INDEX_WIDTH-1:0] sequence_slot;
  wire                         sequence_pass_end;

  generate
    if (PASSES > 2) begin : g_stride_passes
      assign sequence_pass_end = (sequence_pass < LONG_PASS) ? (sequence_slot == STRIDE_LAST)
                               : (sequence_pass == LONG_PASS) ? (sequence_slot == LONG_LAST)
                               : (sequence_slot == PASS_LAST);
    end else begin : g_two_passes
      assign sequence_pass_end = (sequence_slot == PASS_LAST);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_active <= 1'b0;
      sequence_pass   <= {PASS_WIDTH{1'b0}};
      sequence_slot   <= {TRACK_INDEX_WIDTH{1'b0}};
    end else if (in_close) begin
      sequence_active <= 1'b1;
      sequence_pass   <= {PASS_WIDTH{1'b0}};
      sequence_slot   <= {{(TRACK_INDEX_WIDTH - 1) {1'b0}}, 1'b1};
    end else if (sequence_active) begin
      if (sequence_pass_end) begin
        sequence_slot   <= {TRACK_INDEX_WIDTH{1'b0}};
        sequence_active <= (sequence_pass != FINAL_PASS);
        if (sequence_pass != FINAL_PASS) begin
          sequence_pass <= sequence_pass + 1'b1;
        end
      end else begin
        sequence_slot <= sequence_slot + 1'b1;
      end
    end
  end

  wire issue_s0 = in_close | (sequence_active & (sequence_slot <= TRACK_LAST));
  wire [PASS_WIDTH-1:0] issue_pass_s0 = in_close ? {PASS_WIDTH{1'b0}} : sequence_pass;
  wire [TRACK_INDEX_WIDTH-1:0] issue_slot_s0 = in_close ? {TRACK_INDEX_WIDTH{1'b0}} : sequence_slot;

  assign link_track_read_enable  = issue_s0;
  assign link_track_read_address = issue_slot_s0;
  assign link_track_read_bank    = in_close ? in_descriptor[DESC_SLOT4_LSB] : event_read_bank;

  // ---------------------------------------------------------------------------
  // Slot pipeline tags
  // ---------------------------------------------------------------------------
  // Stage sN is N cycles after the read of the slot
  reg [7:1] slot_valid;
  reg [7*PASS_WIDTH-1:0] slot_pass;
  reg [TRACK_INDEX_WIDTH-1:0] slot_index[1:7];
  reg [7:2] track_valid;

  wire [    QUALITY_WIDTH-1:0] track_quality_s1 =
      in_track_read_data[TRACK_RECORD_QUALITY_LSB+:QUALITY_WIDTH];
  wire                         track_valid_s1 = slot_valid[1]
                                              & (slot_index[1] < event_track_count)
                                              & (track_quality_s1 >= event_quality_min);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid  <= 7'd0;
      slot_pass   <= {(7 * PASS_WIDTH) {1'b0}};
      track_valid <= 6'd0;
    end else begin
      slot_valid  <= {slot_valid[6:1], issue_s0};
      slot_pass   <= {slot_pass[6*PASS_WIDTH-1:0], issue_pass_s0};
      track_valid <= {track_valid[6:2], track_valid_s1};
    end
  end

  always @(posedge clk) begin
    slot_index[1] <= issue_slot_s0;
    slot_index[2] <= slot_index[1];
    slot_index[3] <= slot_index[2];
    slot_index[4] <= slot_index[3];
    slot_index[5] <= slot_index[4];
    slot_index[6] <= slot_index[5];
    slot_index[7] <= slot_index[6];
  end

  wire [PASS_WIDTH-1:0] pass_s1 = slot_pass[0+:PASS_WIDTH];
  wire [PASS_WIDTH-1:0] pass_s3 = slot_pass[2*PASS_WIDTH+:PASS_WIDTH];
  wire [PASS_WIDTH-1:0] pass_s5 = slot_pass[4*PASS_WIDTH+:PASS_WIDTH];
  wire [PASS_WIDTH-1:0] pass_s6 = slot_pass[5*PASS_WIDTH+:PASS_WIDTH];
  wire [PASS_WIDTH-1:0] pass_s7 = slot_pass[6*PASS_WIDTH+:PASS_WIDTH];
  wire [    PASSES-1:0] pass_select_s3;

  generate
    for (pass = 0; pass < PASSES; pass = pass + 1) begin : g_pass_select
      localparam [PASS_WIDTH-1:0] PASS_NUMBER = pass;
      assign pass_select_s3[pass] = slot_valid[3] & (pass_s3 == PASS_NUMBER);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Distance lanes
  // ---------------------------------------------------------------------------
  wire [COORD_WIDTH-1:0] track_eta_s1 = in_track_read_data[TRACK_RECORD_ETA_LSB+:COORD_WIDTH];
  wire [COORD_WIDTH-1:0] track_phi_s1 = in_track_read_data[TRACK_RECORD_PHI_LSB+:COORD_WIDTH];
  wire [LANES*DR2_WIDTH-1:0] lane_distance_s3;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [PASS_CODES*COORD_WIDTH-1:0] pass_eta;
      wire [PASS_CODES*COORD_WIDTH-1:0] pass_phi;

      for (pass = 0; pass < PASS_CODES; pass = pass + 1) begin : g_pass
        localparam RECORD = (pass < PASSES) ? lane_record(pass, lane) : -1;
        if (RECORD >= 0) begin : g_record
          assign pass_eta[pass*COORD_WIDTH+:COORD_WIDTH] = record_eta[RECORD*COORD_WIDTH+:COORD_WIDTH];
          assign pass_phi[pass*COORD_WIDTH+:COORD_WIDTH] = record_phi[RECORD*COORD_WIDTH+:COORD_WIDTH];
        end else begin : g_idle
          assign pass_eta[pass*COORD_WIDTH+:COORD_WIDTH] = {COORD_WIDTH{1'b0}};
          assign pass_phi[pass*COORD_WIDTH+:COORD_WIDTH] = {COORD_WIDTH{1'b0}};
        end
      end

      fu_link_lane u_lane (
          .clk             (clk),
          .track_eta_s1    (track_eta_s1),
          .track_phi_s1    (track_phi_s1),
          .lane_eta_s1     (pass_eta[pass_s1*COORD_WIDTH+:COORD_WIDTH]),
          .lane_phi_s1     (pass_phi[pass_s1*COORD_WIDTH+:COORD_WIDTH]),
          .lane_distance_s3(lane_distance_s3[lane*DR2_WIDTH+:DR2_WIDTH])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Cluster minimum tree
  // ---------------------------------------------------------------------------
  wire [                   LANES-1:0] candidate_valid_s3;
  wire [         LANES*CUT_WIDTH-1:0] candidate_key_s3;
  wire [LANES*TREE_PAYLOAD_WIDTH-1:0] candidate_payload_s3;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_candidate
      localparam [LANE_INDEX_WIDTH-1:0] LANE_INDEX = lane;
      wire [PASSES-1:0] pass_valid;
      wire hadronic_em;
      wire [DR2_WIDTH-1:0] distance_s3 = lane_distance_s3[lane*DR2_WIDTH+:DR2_WIDTH];

      for (pass = 0; pass < PASSES; pass = pass + 1) begin : g_pass
        assign pass_valid[pass] = pass_select_s3[pass] & lane_cluster_valid[pass*LANES+lane];
      end

      // EM list lanes are always em
      if (HADRONIC_PASSES > 1) begin : g_hadronic_passes
        wire [HADRONIC_PASSES-1:0] em_column;
        for (pass = 0; pass < HADRONIC_PASSES; pass = pass + 1) begin : g_pass
          assign em_column[pass] = pass_select_s3[EM_PASSES+pass] & lane_em[pass*LANES+lane];
        end
        assign hadronic_em = |em_column;
      end else begin : g_hadronic_pass
        assign hadronic_em = lane_em[lane];
      end

      assign candidate_valid_s3[lane] = (|pass_valid) & track_valid[3]
                                      & (distance_s3 <= {1'b0, event_cluster_cut});

      // A distance within the cut fits the cut width, so keys drop the top bit
      assign candidate_key_s3[lane*CUT_WIDTH+:CUT_WIDTH] = distance_s3[CUT_WIDTH-1:0];
      assign candidate_payload_s3[lane*TREE_PAYLOAD_WIDTH+:TREE_PAYLOAD_WIDTH] = {
        (pass_s3 < FIRST_HADRONIC_PASS) | hadronic_em, LANE_INDEX
      };
    end
  endgenerate

  wire                          best_valid_s6;
  wire [         CUT_WIDTH-1:0] best_distance_s6;
  wire [TREE_PAYLOAD_WIDTH-1:0] best_payload_s6;

  fu_link_min_tree #(
      .INPUTS       (LANES),
      .KEY_WIDTH    (CUT_WIDTH),
      .PAYLOAD_WIDTH(TREE_PAYLOAD_WIDTH)
  ) u_min_tree (
      .clk              (clk),
      .rst_n            (rst_n),
      .candidate_valid  (candidate_valid_s3),
      .candidate_key    (candidate_key_s3),
      .candidate_payload(candidate_payload_s3),
      .best_valid       (best_valid_s6),
      .best_key         (best_distance_s6),
      .best_payload     (best_payload_s6)
  );

  wire best_em_s6 = best_payload_s6[LANE_INDEX_WIDTH];
  wire [CLUSTER_INDEX_WIDTH-1:0] best_lane_s6 = {
    {(CLUSTER_INDEX_WIDTH - LANE_INDEX_WIDTH) {1'b0}}, best_payload_s6[LANE_INDEX_WIDTH-1:0]
  };

  // ---------------------------------------------------------------------------
  // Best cluster per track
  // ---------------------------------------------------------------------------
  // Every pass but the last writes slot t at its start + t + 6, and every
  // pass but the first reads it at its start + t + 5, so a pass PASS_STRIDE
  // after the writer reads it. The next event's writes from T0 + 69 never
  // meet this event's reads. A record holds the valid bit, the distance, the
  // number within its list and, where hadronic passes write, the list and
  // the em bit.
  wire buffer_write_enable = slot_valid[6] & (pass_s6 != FINAL_PASS);
  wire [BUFFER_ADDRESS_WIDTH-1:0] buffer_write_address = slot_index[6][BUFFER_ADDRESS_WIDTH-1:0];
  wire [BUFFER_WIDTH-1:0] buffer_write_data;
  wire buffer_read_enable = slot_valid[5] & (pass_s5 != {PASS_WIDTH{1'b0}});
  wire [BUFFER_ADDRESS_WIDTH-1:0] buffer_read_address = slot_index[5][BUFFER_ADDRESS_WIDTH-1:0];
  wire [BUFFER_WIDTH-1:0] buffer_read_data;

  fu_ram_1r1w #(
      .DEPTH        (TRACKS),
      .WIDTH        (BUFFER_WIDTH),
      .ADDRESS_WIDTH(BUFFER_ADDRESS_WIDTH)
  ) u_best_buffer (
      .clk          (clk),
      .write_enable (buffer_write_enable),
      .write_address(buffer_write_address),
      .write_data   (buffer_write_data),
      .read_enable  (buffer_read_enable),
      .read_address (buffer_read_address),
      .read_data    (buffer_read_data)
  );

  wire stored_valid_s6 = buffer_read_data[BUFFER_WIDTH-1];
  wire [CUT_WIDTH-1:0] stored_distance_s6 = buffer_read_data[BUFFER_WIDTH-2-:CUT_WIDTH];
  wire [ITEM_WIDTH-1:0] stored_item_s6 = buffer_read_data[ITEM_WIDTH-1+2*HADRONIC_STORED:2*HADRONIC_STORED];
  wire stored_list_em_s6;
  wire stored_em_s6;

  generate
    if (HADRONIC_STORED) begin : g_stored_list
      assign stored_list_em_s6 = buffer_read_data[1];
      assign stored_em_s6      = buffer_read_data[0];
    end else begin : g_stored_em
      assign stored_list_em_s6 = 1'b1;
      assign stored_em_s6      = 1'b1;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Pass combine
  // ---------------------------------------------------------------------------
  // Ties go to the lower cluster index as in one comparison over all lanes.
  // Within a list an earlier pass holds the lower numbers, and every hadronic
  // index is below every EM index.
  generate
    if (PASSES > 2) begin : g_write_combine
      wire [PASS_CODES*CLUSTER_INDEX_WIDTH-1:0] pass_bases;

      for (pass = 0; pass < PASS_CODES; pass = pass + 1) begin : g_base
        localparam BASE_NUMBER = (pass < PASSES) ? pass_base(pass) : 0;
        localparam [CLUSTER_INDEX_WIDTH-1:0] BASE = BASE_NUMBER[CLUSTER_INDEX_WIDTH-1:0];
        assign pass_bases[pass*CLUSTER_INDEX_WIDTH+:CLUSTER_INDEX_WIDTH] = BASE;
      end

      wire [CLUSTER_INDEX_WIDTH-1:0] tree_base_s6 = pass_bases[pass_s6*CLUSTER_INDEX_WIDTH+:CLUSTER_INDEX_WIDTH];
      wire tree_hadronic_s6 = (pass_s6 >= FIRST_HADRONIC_PASS);
      wire stored_live_s6 = stored_valid_s6 & (pass_s6 != {PASS_WIDTH{1'b0}});
      wire tree_wins_tie_s6 = tree_hadronic_s6 & stored_list_em_s6;
      wire choose_tree_s6 = best_valid_s6 & (~stored_live_s6
          | (tree_wins_tie_s6 ? (best_distance_s6 <= stored_distance_s6) : (best_distance_s6 < stored_distance_s6)));
      // Only the list number bits are stored
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CLUSTER_INDEX_WIDTH-1:0] tree_item_s6 = tree_base_s6 + best_lane_s6;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [BUFFER_WIDTH-2*HADRONIC_STORED-1:0] write_choice = choose_tree_s6
          ? {best_valid_s6, best_distance_s6, tree_item_s6[ITEM_WIDTH-1:0]}
          : {stored_live_s6, stored_distance_s6, stored_item_s6};

      if (HADRONIC_STORED) begin : g_write_list
        assign buffer_write_data = {
          write_choice,
          choose_tree_s6 ? {~tree_hadronic_s6, best_em_s6} : {stored_list_em_s6, stored_em_s6}
        };
      end else begin : g_write_em
        assign buffer_write_data = write_choice;
      end
    end else begin : g_write_tree
      assign buffer_write_data = {best_valid_s6, best_distance_s6, best_lane_s6[ITEM_WIDTH-1:0]};
    end
  endgenerate

  // The last pass is hadronic, so its cluster wins a tie against an EM one
  wire choose_final_s6 = best_valid_s6 & (~stored_valid_s6
      | (stored_list_em_s6 ? (best_distance_s6 <= stored_distance_s6) : (best_distance_s6 < stored_distance_s6)));
  wire [CLUSTER_INDEX_WIDTH-1:0] stored_number_s6 = {
    {(CLUSTER_INDEX_WIDTH - ITEM_WIDTH) {1'b0}}, stored_item_s6
  };

  reg combine_valid_s7;
  reg [CLUSTER_INDEX_WIDTH-1:0] combine_cluster_s7;
  reg combine_em_s7;

  always @(posedge clk) begin
    combine_valid_s7 <= best_valid_s6 | stored_valid_s6;
    if (choose_final_s6) begin
      combine_cluster_s7 <= FINAL_BASE + best_lane_s6;
      combine_em_s7      <= best_em_s6;
    end else begin
      combine_cluster_s7 <= stored_list_em_s6 ? EM_BASE + stored_number_s6 : stored_number_s6;
      combine_em_s7      <= stored_em_s6;
    end
  end

  // ---------------------------------------------------------------------------
  // Muon linking
  // ---------------------------------------------------------------------------
  // Muon m follows the EM clusters in the lanes of the first passes
  wire [                  MUONS-1:0] muon_update_s3;
  wire [        MUONS*DR2_WIDTH-1:0] muon_distance_s3;
  wire [                  MUONS-1:0] muon_linked_valid;
  wire [MUONS*TRACK_INDEX_WIDTH-1:0] muon_linked_track;
  wire [                  MUONS-1:0] muon_match_s7;

  generate
    for (muon = 0; muon < MUONS; muon = muon + 1) begin : g_muon_lane
      localparam MUON_PASS = (EM + muon) / LANES;
      localparam MUON_LANE = (EM + muon) % LANES;
      assign muon_update_s3[muon] = pass_select_s3[MUON_PASS];
      assign muon_distance_s3[muon*DR2_WIDTH+:DR2_WIDTH] = lane_distance_s3[MUON_LANE*DR2_WIDTH+:DR2_WIDTH];
    end
  endgenerate

  fu_link_muon #(
      .MUONS(MUONS)
  ) u_muon (
      .clk              (clk),
      .rst_n            (rst_n),
      .update_s3        (muon_update_s3),
      .track_valid_s3   (track_valid[3]),
      .first_s3         (slot_index[3] == {TRACK_INDEX_WIDTH{1'b0}}),
      .last_s3          (slot_index[3] == TRACK_LAST),
      .track_s3         (slot_index[3]),
      .muon_valid       (muon_valid),
      .muon_cut         (event_muon_cut),
      .muon_distance_s3 (muon_distance_s3),
      .muon_linked_valid(muon_linked_valid),
      .muon_linked_track(muon_linked_track)
  );

  // Track match per linked muon
  generate
    for (muon = 0; muon < MUONS; muon = muon + 1) begin : g_muon_match
      assign muon_match_s7[muon] = muon_linked_valid[muon]
          & (muon_linked_track[muon*TRACK_INDEX_WIDTH+:TRACK_INDEX_WIDTH] == slot_index[7]);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Track record delay
  // ---------------------------------------------------------------------------
  reg [TRACK_RECORD_WIDTH-1:0] record_delay[2:7];

  always @(posedge clk) begin
    record_delay[2] <= in_track_read_data;
    record_delay[3] <= record_delay[2];
    record_delay[4] <= record_delay[3];
    record_delay[5] <= record_delay[4];
    record_delay[6] <= record_delay[5];
    record_delay[7] <= record_delay[6];
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  wire result_slot_s7 = slot_valid[7] & (pass_s7 == FINAL_PASS);
  wire result_valid_s7 = result_slot_s7 & track_valid[7];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_start                <= 1'b0;
      link_result_valid         <= 1'b0;
      link_result_cluster_valid <= 1'b0;
      link_result_em            <= 1'b0;
      link_result_muon          <= 1'b0;
    end else begin
      link_start                <= result_slot_s7 & (slot_index[7] == {TRACK_INDEX_WIDTH{1'b0}});
      link_result_valid         <= result_valid_s7;
      link_result_cluster_valid <= result_valid_s7 & combine_valid_s7;
      link_result_em            <= result_valid_s7 & combine_valid_s7 & combine_em_s7;
      link_result_muon          <= result_valid_s7 & (|muon_match_s7);
    end
  end

  always @(posedge clk) begin
    link_result_index   <= slot_index[7];
    link_result_record  <= record_delay[7];
    link_result_cluster <= combine_cluster_s7;
  end

endmodule
