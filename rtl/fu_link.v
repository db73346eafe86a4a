// =============================================================================
// fu_link.v
// Track to cluster and muon linker
// =============================================================================
`include "fu_defaults.vh"

module fu_link #(
    parameter TRACKS   = `FU_TRACKS,
    parameter HADRONIC = `FU_HADRONIC,
    parameter EM       = `FU_EM,
    parameter MUONS    = `FU_MUONS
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

  localparam LANES = (HADRONIC > EM + MUONS) ? HADRONIC : EM + MUONS;
  localparam LANE_BUS_WIDTH = (HADRONIC + EM + MUONS) * LANE_RECORD_WIDTH;
  localparam LANE_INDEX_WIDTH = 5;
  localparam TREE_PAYLOAD_WIDTH = 1 + LANE_INDEX_WIDTH;
  localparam PASS_CYCLES = 30;
  localparam [CLUSTER_INDEX_WIDTH-1:0] EM_BASE = 20;
  localparam [TRACK_INDEX_WIDTH-1:0] PASS_LAST = PASS_CYCLES - 1;
  localparam TRACK_LAST_NUMBER = TRACKS - 1;
  localparam [TRACK_INDEX_WIDTH-1:0] TRACK_LAST = TRACK_LAST_NUMBER[TRACK_INDEX_WIDTH-1:0];
  localparam BUFFER_WIDTH = 1 + CUT_WIDTH + LANE_INDEX_WIDTH;
  localparam BUFFER_ADDRESS_WIDTH = $clog2(TRACKS);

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
  // Lane registers
  // ---------------------------------------------------------------------------
  // Pass one holds the EM clusters and then the muons, pass two the hadronic
  // clusters. A lane of the event is last read at T0 + 60, before the next
  // close at T0 + 63 at the earliest, so one copy is enough.
  wire [LANES*COORD_WIDTH-1:0] pass_one_eta;
  wire [LANES*COORD_WIDTH-1:0] pass_one_phi;
  wire [LANES*COORD_WIDTH-1:0] pass_two_eta;
  wire [LANES*COORD_WIDTH-1:0] pass_two_phi;
  wire [            LANES-1:0] close_pass_one_valid;
  wire [            LANES-1:0] close_pass_two_valid;
  wire [            LANES-1:0] close_pass_two_em;
  wire [            MUONS-1:0] close_muon_valid;
  reg  [            LANES-1:0] pass_one_cluster_valid;
  reg  [            LANES-1:0] pass_two_cluster_valid;
  reg  [            LANES-1:0] pass_two_em;
  reg  [            MUONS-1:0] muon_valid;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_load
      if (lane < EM + MUONS) begin : g_pass_one
        localparam RECORD = (HADRONIC + lane) * LANE_RECORD_WIDTH;
        reg [COORD_WIDTH-1:0] eta_q;
        reg [COORD_WIDTH-1:0] phi_q;

        always @(posedge clk) begin
          if (in_close) begin
            eta_q <= in_lane_records[RECORD+LANE_RECORD_ETA_LSB+:COORD_WIDTH];
            phi_q <= in_lane_records[RECORD+LANE_RECORD_PHI_LSB+:COORD_WIDTH];
          end
        end

        assign pass_one_eta[lane*COORD_WIDTH+:COORD_WIDTH] = eta_q;
        assign pass_one_phi[lane*COORD_WIDTH+:COORD_WIDTH] = phi_q;
      end else begin : g_pass_one_idle
        assign pass_one_eta[lane*COORD_WIDTH+:COORD_WIDTH] = {COORD_WIDTH{1'b0}};
        assign pass_one_phi[lane*COORD_WIDTH+:COORD_WIDTH] = {COORD_WIDTH{1'b0}};
      end

      if (lane < EM) begin : g_em_valid
        localparam [EM_COUNT_WIDTH-1:0] EM_INDEX = lane;
        assign close_pass_one_valid[lane] = close_barrel & (close_em_count > EM_INDEX);
      end else begin : g_em_idle
        assign close_pass_one_valid[lane] = 1'b0;
      end

      if (lane < HADRONIC) begin : g_pass_two
        localparam RECORD = lane * LANE_RECORD_WIDTH;
        localparam [HADRONIC_COUNT_WIDTH-1:0] HADRONIC_INDEX = lane;
        reg [COORD_WIDTH-1:0] eta_q;
        reg [COORD_WIDTH-1:0] phi_q;

        always @(posedge clk) begin
          if (in_close) begin
            eta_q <= in_lane_records[RECORD+LANE_RECORD_ETA_LSB+:COORD_WIDTH];
            phi_q <= in_lane_records[RECORD+LANE_RECORD_PHI_LSB+:COORD_WIDTH];
          end
        end

        assign pass_two_eta[lane*COORD_WIDTH+:COORD_WIDTH] = eta_q;
        assign pass_two_phi[lane*COORD_WIDTH+:COORD_WIDTH] = phi_q;
        assign close_pass_two_valid[lane] = close_tracked & (close_hadronic_count > HADRONIC_INDEX);
        assign close_pass_two_em[lane] = close_endcap & in_lane_records[RECORD+LANE_RECORD_EM_BIT];
      end else begin : g_pass_two_idle
        assign pass_two_eta[lane*COORD_WIDTH+:COORD_WIDTH] = {COORD_WIDTH{1'b0}};
        assign pass_two_phi[lane*COORD_WIDTH+:COORD_WIDTH] = {COORD_WIDTH{1'b0}};
        assign close_pass_two_valid[lane] = 1'b0;
        assign close_pass_two_em[lane] = 1'b0;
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
      pass_one_cluster_valid <= {LANES{1'b0}};
      pass_two_cluster_valid <= {LANES{1'b0}};
      muon_valid             <= {MUONS{1'b0}};
    end else if (in_close) begin
      pass_one_cluster_valid <= close_pass_one_valid;
      pass_two_cluster_valid <= close_pass_two_valid;
      muon_valid             <= close_muon_valid;
    end
  end

  always @(posedge clk) begin
    if (in_close) begin
      pass_two_em <= close_pass_two_em;
    end
  end

  // ---------------------------------------------------------------------------
  // Track read sequencer
  // ---------------------------------------------------------------------------
  // Slot 0 of pass one is read in the close cycle itself, so the first read
  // is driven straight from the close strobe and the incoming descriptor.
  reg                         sequence_active;
  reg                         sequence_pass;
  reg [TRACK_INDEX_WIDTH-1:0] sequence_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_active <= 1'b0;
      sequence_pass   <= 1'b0;
      sequence_slot   <= {TRACK_INDEX_WIDTH{1'b0}};
    end else if (in_close) begin
      sequence_active <= 1'b1;
      sequence_pass   <= 1'b0;
      sequence_slot   <= {{(TRACK_INDEX_WIDTH - 1) {1'b0}}, 1'b1};
    end else if (sequence_active) begin
      if (sequence_slot == PASS_LAST) begin
        sequence_slot   <= {TRACK_INDEX_WIDTH{1'b0}};
        sequence_pass   <= 1'b1;
        sequence_active <= ~sequence_pass;
      end else begin
        sequence_slot <= sequence_slot + 1'b1;
      end
    end
  end

  wire issue_s0 = in_close | (sequence_active & (sequence_slot <= TRACK_LAST));
  wire issue_pass_s0 = ~in_close & sequence_pass;
  wire [TRACK_INDEX_WIDTH-1:0] issue_slot_s0 = in_close ? {TRACK_INDEX_WIDTH{1'b0}} : sequence_slot;

  assign link_track_read_enable  = issue_s0;
  assign link_track_read_address = issue_slot_s0;
  assign link_track_read_bank    = in_close ? in_descriptor[DESC_SLOT4_LSB] : event_read_bank;

  // ---------------------------------------------------------------------------
  // Slot pipeline tags
  // ---------------------------------------------------------------------------
  // Stage sN is N cycles after the read of the slot
  reg [7:1] slot_valid;
  reg [7:1] slot_pass;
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
      slot_pass   <= 7'd0;
      track_valid <= 6'd0;
    end else begin
      slot_valid  <= {slot_valid[6:1], issue_s0};
      slot_pass   <= {slot_pass[6:1], issue_pass_s0};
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

  // ---------------------------------------------------------------------------
  // Distance lanes
  // ---------------------------------------------------------------------------
  wire [COORD_WIDTH-1:0] track_eta_s1 = in_track_read_data[TRACK_RECORD_ETA_LSB+:COORD_WIDTH];
  wire [COORD_WIDTH-1:0] track_phi_s1 = in_track_read_data[TRACK_RECORD_PHI_LSB+:COORD_WIDTH];
  wire [LANES*DR2_WIDTH-1:0] lane_distance_s3;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      fu_link_lane u_lane (
          .clk             (clk),
          .pass_two_s1     (slot_pass[1]),
          .track_eta_s1    (track_eta_s1),
          .track_phi_s1    (track_phi_s1),
          .pass_one_eta    (pass_one_eta[lane*COORD_WIDTH+:COORD_WIDTH]),
          .pass_one_phi    (pass_one_phi[lane*COORD_WIDTH+:COORD_WIDTH]),
          .pass_two_eta    (pass_two_eta[lane*COORD_WIDTH+:COORD_WIDTH]),
          .pass_two_phi    (pass_two_phi[lane*COORD_WIDTH+:COORD_WIDTH]),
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
  wire                                pass_one_s3 = slot_valid[3] & ~slot_pass[3];
  wire                                pass_two_s3 = slot_valid[3] & slot_pass[3];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_candidate
      localparam [LANE_INDEX_WIDTH-1:0] LANE_INDEX = lane;
      wire [DR2_WIDTH-1:0] distance_s3 = lane_distance_s3[lane*DR2_WIDTH+:DR2_WIDTH];
      wire lane_valid_s3 = (pass_one_s3 & pass_one_cluster_valid[lane])
                         | (pass_two_s3 & pass_two_cluster_valid[lane]);

      assign candidate_valid_s3[lane] = lane_valid_s3 & track_valid[3]
                                      & (distance_s3 <= {1'b0, event_cluster_cut});

      // A distance within the cut fits the cut width, so keys drop the top bit
      assign candidate_key_s3[lane*CUT_WIDTH+:CUT_WIDTH] = distance_s3[CUT_WIDTH-1:0];
      assign candidate_payload_s3[lane*TREE_PAYLOAD_WIDTH+:TREE_PAYLOAD_WIDTH] = {
        ~slot_pass[3] | pass_two_em[lane], LANE_INDEX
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

  // ---------------------------------------------------------------------------
  // Pass one best per track
  // ---------------------------------------------------------------------------
  // Pass one writes slot t at T0 + t + 6 and pass two reads it at T0 + t + 35,
  // so the next event's writes from T0 + 69 never meet this event's reads.
  wire buffer_write_enable = slot_valid[6] & ~slot_pass[6];
  wire [BUFFER_ADDRESS_WIDTH-1:0] buffer_write_address = slot_index[6][BUFFER_ADDRESS_WIDTH-1:0];
  wire [BUFFER_WIDTH-1:0] buffer_write_data = {
    best_valid_s6, best_distance_s6, best_payload_s6[LANE_INDEX_WIDTH-1:0]
  };
  wire buffer_read_enable = slot_valid[5] & slot_pass[5];
  wire [BUFFER_ADDRESS_WIDTH-1:0] buffer_read_address = slot_index[5][BUFFER_ADDRESS_WIDTH-1:0];
  wire [BUFFER_WIDTH-1:0] buffer_read_data;

  fu_ram_1r1w #(
      .DEPTH        (TRACKS),
      .WIDTH        (BUFFER_WIDTH),
      .ADDRESS_WIDTH(BUFFER_ADDRESS_WIDTH)
  ) u_pass_one_buffer (
      .clk          (clk),
      .write_enable (buffer_write_enable),
      .write_address(buffer_write_address),
      .write_data   (buffer_write_data),
      .read_enable  (buffer_read_enable),
      .read_address (buffer_read_address),
      .read_data    (buffer_read_data)
  );

  // ---------------------------------------------------------------------------
  // Pass combine
  // ---------------------------------------------------------------------------
  // Hadronic indices are below every EM index, so the pass-two cluster wins
  // a tie.
  wire pass_one_valid_s6 = buffer_read_data[BUFFER_WIDTH-1];
  wire [CUT_WIDTH-1:0] pass_one_distance_s6 = buffer_read_data[LANE_INDEX_WIDTH+:CUT_WIDTH];
  wire [LANE_INDEX_WIDTH-1:0] pass_one_lane_s6 = buffer_read_data[LANE_INDEX_WIDTH-1:0];
  wire                        choose_pass_two_s6 = best_valid_s6
                                                 & (~pass_one_valid_s6 | (best_distance_s6 <= pass_one_distance_s6));

  reg combine_valid_s7;
  reg [CLUSTER_INDEX_WIDTH-1:0] combine_cluster_s7;
  reg combine_em_s7;

  always @(posedge clk) begin
    combine_valid_s7 <= best_valid_s6 | pass_one_valid_s6;
    if (choose_pass_two_s6) begin
      combine_cluster_s7 <= {1'b0, best_payload_s6[LANE_INDEX_WIDTH-1:0]};
      combine_em_s7      <= best_payload_s6[LANE_INDEX_WIDTH];
    end else begin
      combine_cluster_s7 <= EM_BASE + {1'b0, pass_one_lane_s6};
      combine_em_s7      <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Muon linking
  // ---------------------------------------------------------------------------
  wire [                  MUONS-1:0] muon_linked_valid;
  wire [MUONS*TRACK_INDEX_WIDTH-1:0] muon_linked_track;
  wire [                  MUONS-1:0] muon_match_s7;

  fu_link_muon #(
      .MUONS(MUONS)
  ) u_muon (
      .clk              (clk),
      .rst_n            (rst_n),
      .update_s3        (pass_one_s3),
      .track_valid_s3   (track_valid[3]),
      .first_s3         (slot_index[3] == {TRACK_INDEX_WIDTH{1'b0}}),
      .last_s3          (slot_index[3] == TRACK_LAST),
      .track_s3         (slot_index[3]),
      .muon_valid       (muon_valid),
      .muon_cut         (event_muon_cut),
      .muon_distance_s3 (lane_distance_s3[EM*DR2_WIDTH+:MUONS*DR2_WIDTH]),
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
  wire result_slot_s7 = slot_valid[7] & slot_pass[7];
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
