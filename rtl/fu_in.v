// =============================================================================
// fu_in.v
// Input framing, conversion, object storage and event close
// =============================================================================
`include "fu_defaults.vh"

module fu_in #(
    parameter TRACKS   = `FU_TRACKS,
    parameter HADRONIC = `FU_HADRONIC,
    parameter EM       = `FU_EM,
    parameter MUONS    = `FU_MUONS
) (
    clk,
    rst_n,
    track_tdata,
    track_tvalid,
    track_tlast,
    hadronic_tdata,
    hadronic_tvalid,
    hadronic_tlast,
    em_tdata,
    em_tvalid,
    em_tlast,
    muon_tdata,
    muon_tvalid,
    muon_tlast,
    vertex_tdata,
    vertex_tvalid,
    vertex_tlast,
    csr_enable,
    csr_active_bank,
    csr_config_bank0,
    csr_config_bank1,
    link_track_read_enable,
    link_track_read_address,
    link_track_read_bank,
    esum_hadronic_read_enable,
    esum_hadronic_read_address,
    esum_hadronic_read_bank,
    esum_em_read_enable,
    esum_em_read_address,
    esum_em_read_bank,
    in_bank_latch,
    in_closing,
    in_close,
    in_discard,
    in_descriptor,
    in_lane_records,
    in_track_read_data,
    in_hadronic_read_data,
    in_em_read_data,
    in_status_set
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_BUS_WIDTH = (HADRONIC + EM + MUONS) * LANE_RECORD_WIDTH;
  localparam LINKS = 5;
  localparam LINK_VERTEX = 4;

  localparam TRACK_DATA_WIDTH = TRACK_RESERVED_LSB;
  localparam HADRONIC_DATA_WIDTH = CLUSTER_RESERVED_LSB;
  localparam EM_DATA_WIDTH = CLUSTER_EM_BIT;
  localparam MUON_DATA_WIDTH = MUON_CHARGE_BIT;
  localparam VERTEX_DATA_WIDTH = VERTEX_RESERVED_LSB;

  localparam TRACK_PAYLOAD_WIDTH = PT_WIDTH + Z0_WIDTH + QUALITY_WIDTH;
  localparam HADRONIC_PAYLOAD_WIDTH = PT_WIDTH + 1;
  localparam EM_PAYLOAD_WIDTH = PT_WIDTH;
  localparam MUON_PAYLOAD_WIDTH = 1;

  localparam TRACK_INDEX_BITS = (TRACKS > 2) ? $clog2(TRACKS) : 1;
  localparam HADRONIC_INDEX_BITS = (HADRONIC > 2) ? $clog2(HADRONIC) : 1;
  localparam EM_INDEX_BITS = (EM > 2) ? $clog2(EM) : 1;
  localparam TRACK_STORE_ADDRESS_WIDTH = 1 + TRACK_INDEX_BITS;
  localparam HADRONIC_STORE_ADDRESS_WIDTH = SLOT_WIDTH + HADRONIC_INDEX_BITS;
  localparam EM_STORE_ADDRESS_WIDTH = SLOT_WIDTH + EM_INDEX_BITS;
  localparam TRACK_STORE_DEPTH = 2 << TRACK_INDEX_BITS;
  localparam CLUSTER_BANKS = 3;
  localparam HADRONIC_STORE_DEPTH = CLUSTER_BANKS << HADRONIC_INDEX_BITS;
  localparam EM_STORE_DEPTH = CLUSTER_BANKS << EM_INDEX_BITS;

  localparam CONVERSION_CONFIG_WIDTH = CFG_SLACK_LSB;
  localparam SINCE_WIDTH = 6;
  localparam [SINCE_WIDTH-1:0] SINCE_LIMIT = EVENT_INTERVAL;
  localparam [SLOT_WIDTH-1:0] SLOT3_LAST = 2'd2;
  localparam [GEOMETRY_WIDTH:0] SPAN_LIMIT = 10'd512;

  input wire clk;
  input wire rst_n;
  input wire [WORD_WIDTH-1:0] track_tdata;
  input wire track_tvalid;
  input wire track_tlast;
  input wire [WORD_WIDTH-1:0] hadronic_tdata;
  input wire hadronic_tvalid;
  input wire hadronic_tlast;
  input wire [WORD_WIDTH-1:0] em_tdata;
  input wire em_tvalid;
  input wire em_tlast;
  // Muon pT and charge are not used by the datapath
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WORD_WIDTH-1:0] muon_tdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire muon_tvalid;
  input wire muon_tlast;
  input wire [WORD_WIDTH-1:0] vertex_tdata;
  input wire vertex_tvalid;
  input wire vertex_tlast;
  input wire csr_enable;
  input wire csr_active_bank;
  // Only the link offsets and the region geometry are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CFG_WIDTH-1:0] csr_config_bank0;
  input wire [CFG_WIDTH-1:0] csr_config_bank1;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire link_track_read_enable;
  // Store addresses use only the index bits that the capacities need
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TRACK_INDEX_WIDTH-1:0] link_track_read_address;
  input wire link_track_read_bank;
  input wire esum_hadronic_read_enable;
  input wire [CLUSTER_INDEX_WIDTH-1:0] esum_hadronic_read_address;
  input wire [SLOT_WIDTH-1:0] esum_hadronic_read_bank;
  input wire esum_em_read_enable;
  input wire [CLUSTER_INDEX_WIDTH-1:0] esum_em_read_address;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLOT_WIDTH-1:0] esum_em_read_bank;
  output reg in_bank_latch;
  output wire in_closing;
  output reg in_close;
  output reg in_discard;
  output reg [DESC_WIDTH-1:0] in_descriptor;
  output wire [LANE_BUS_WIDTH-1:0] in_lane_records;
  output wire [TRACK_RECORD_WIDTH-1:0] in_track_read_data;
  output wire [CLUSTER_RECORD_WIDTH-1:0] in_hadronic_read_data;
  output wire [CLUSTER_RECORD_WIDTH-1:0] in_em_read_data;
  output reg [STATUS_WIDTH-1:0] in_status_set;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  reg [LINKS-1:0] word_valid_s1;
  reg [LINKS-1:0] word_last_s1;
  reg [LINKS-1:0] word_header_s1;
  reg [LINKS-1:0] word_reserved_s1;
  reg [TRACK_DATA_WIDTH-1:0] track_data_s1;
  reg [HADRONIC_DATA_WIDTH-1:0] hadronic_data_s1;
  reg [EM_DATA_WIDTH-1:0] em_data_s1;
  reg [MUON_DATA_WIDTH-1:0] muon_data_s1;
  reg [VERTEX_DATA_WIDTH-1:0] vertex_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s1 <= {LINKS{1'b0}};
    end else begin
      word_valid_s1 <= {vertex_tvalid, muon_tvalid, em_tvalid, hadronic_tvalid, track_tvalid};
    end
  end

  // Reserved bits are reduced before the register to save flops.
  always @(posedge clk) begin
    word_last_s1 <= {vertex_tlast, muon_tlast, em_tlast, hadronic_tlast, track_tlast};
    word_header_s1 <= {
      vertex_tdata[HEADER_BIT],
      muon_tdata[HEADER_BIT],
      em_tdata[HEADER_BIT],
      hadronic_tdata[HEADER_BIT],
      track_tdata[HEADER_BIT]
    };
    word_reserved_s1 <= {
      |vertex_tdata[HEADER_BIT-1:VERTEX_RESERVED_LSB],
      |muon_tdata[HEADER_BIT-1:MUON_RESERVED_LSB],
      |em_tdata[HEADER_BIT-1:CLUSTER_EM_BIT],
      |hadronic_tdata[HEADER_BIT-1:CLUSTER_RESERVED_LSB],
      |track_tdata[HEADER_BIT-1:TRACK_RESERVED_LSB]
    };
    track_data_s1 <= track_tdata[TRACK_DATA_WIDTH-1:0];
    hadronic_data_s1 <= hadronic_tdata[HADRONIC_DATA_WIDTH-1:0];
    em_data_s1 <= em_tdata[EM_DATA_WIDTH-1:0];
    muon_data_s1 <= muon_tdata[MUON_DATA_WIDTH-1:0];
    vertex_data_s1 <= vertex_tdata[VERTEX_DATA_WIDTH-1:0];
  end

  wire [LINKS*EVENT_ID_WIDTH-1:0] word_id_s1 = {
    vertex_data_s1[HEADER_ID_LSB+:EVENT_ID_WIDTH],
    muon_data_s1[HEADER_ID_LSB+:EVENT_ID_WIDTH],
    em_data_s1[HEADER_ID_LSB+:EVENT_ID_WIDTH],
    hadronic_data_s1[HEADER_ID_LSB+:EVENT_ID_WIDTH],
    track_data_s1[HEADER_ID_LSB+:EVENT_ID_WIDTH]
  };

  // ---------------------------------------------------------------------------
  // Enable alignment
  // ---------------------------------------------------------------------------
  reg enable_s1;
  reg enable_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_s1 <= 1'b0;
      enable_s2 <= 1'b0;
    end else begin
      enable_s1 <= csr_enable;
      enable_s2 <= enable_s1;
    end
  end

  // Words on the ports from the first enabled cycle on start afresh.
  wire enable_rise_s1 = enable_s1 & ~enable_s2;

  // ---------------------------------------------------------------------------
  // Frame trackers
  // ---------------------------------------------------------------------------
  wire [LINKS-1:0] frame_pending;
  wire [LINKS*EVENT_ID_WIDTH-1:0] frame_id;
  wire [LINKS-1:0] frame_start_s1;
  wire [LINKS-1:0] frame_object_s1;
  wire [LINKS-1:0] frame_error_s1;
  wire [LINKS-1:0] frame_drop_s2;
  wire close_now_s2;

  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_frame
      fu_in_frame u_frame (
          .clk          (clk),
          .rst_n        (rst_n),
          .frame_flush  (enable_rise_s1),
          .frame_close  (close_now_s2),
          .frame_drop   (frame_drop_s2[link]),
          .word_valid   (word_valid_s1[link]),
          .word_header  (word_header_s1[link]),
          .word_last    (word_last_s1[link]),
          .word_id      (word_id_s1[link*EVENT_ID_WIDTH+:EVENT_ID_WIDTH]),
          .frame_pending(frame_pending[link]),
          .frame_id     (frame_id[link*EVENT_ID_WIDTH+:EVENT_ID_WIDTH]),
          .frame_start  (frame_start_s1[link]),
          .frame_object (frame_object_s1[link]),
          .frame_error  (frame_error_s1[link])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Older pending frames
  // ---------------------------------------------------------------------------
  // older[i*LINKS+j] is set when the pending ID of link i is older than that
  // of link j, that is when (id_j - id_i) mod 2^16 lies in 1 to 32767.
  wire [LINKS*LINKS-1:0] older_s2;

  genvar first;
  genvar second;
  generate
    for (first = 0; first < LINKS; first = first + 1) begin : g_older_row
      assign older_s2[first*LINKS+first] = 1'b0;
      for (second = first + 1; second < LINKS; second = second + 1) begin : g_older_pair
        wire [EVENT_ID_WIDTH-1:0] difference =
            frame_id[second*EVENT_ID_WIDTH+:EVENT_ID_WIDTH]
            - frame_id[first*EVENT_ID_WIDTH+:EVENT_ID_WIDTH];
        wire both_pending = frame_pending[first] & frame_pending[second];
        wire distance_nonzero = |difference[EVENT_ID_WIDTH-2:0];

        assign older_s2[first*LINKS+second] = both_pending & ~difference[EVENT_ID_WIDTH-1]
                                           & distance_nonzero;
        assign older_s2[second*LINKS+first] = both_pending & difference[EVENT_ID_WIDTH-1]
                                           & distance_nonzero;
      end
    end

    for (link = 0; link < LINKS; link = link + 1) begin : g_drop
      assign frame_drop_s2[link] = |older_s2[link*LINKS+:LINKS];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Close decision
  // ---------------------------------------------------------------------------
  reg [SINCE_WIDTH-1:0] since_count;

  wire [EVENT_ID_WIDTH-1:0] close_id_s2 = frame_id[0+:EVENT_ID_WIDTH];
  wire ids_equal_s2 = (frame_id[1*EVENT_ID_WIDTH+:EVENT_ID_WIDTH] == close_id_s2)
                    & (frame_id[2*EVENT_ID_WIDTH+:EVENT_ID_WIDTH] == close_id_s2)
                    & (frame_id[3*EVENT_ID_WIDTH+:EVENT_ID_WIDTH] == close_id_s2)
                    & (frame_id[4*EVENT_ID_WIDTH+:EVENT_ID_WIDTH] == close_id_s2);

  // The enable bit is sampled with the last word, so an enable edge never
  // closes a set that the enable flush discards.
  assign close_now_s2 = (&frame_pending) & ids_equal_s2 & enable_s2;

  // The spacing counts from the last accepted close even across an enable
  // edge, because the units downstream serve one event per 63 cycles.
  wire close_early_s2 = (since_count < SINCE_LIMIT);
  wire close_accept_s2 = close_now_s2 & ~close_early_s2;
  wire close_discard_s2 = close_now_s2 & close_early_s2;

  // The enable bit may be cleared after C, so fu_csr must not see the block
  // idle from the close decision to the latch. A write cannot complete in
  // C + 1 after the one that cleared enable in C, because APB has a setup cycle.
  assign in_closing = close_accept_s2 | in_bank_latch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_count <= SINCE_LIMIT;
    end else if (close_accept_s2) begin
      since_count <= {{SINCE_WIDTH - 1{1'b0}}, 1'b1};
    end else if (since_count != SINCE_LIMIT) begin
      since_count <= since_count + {{SINCE_WIDTH - 1{1'b0}}, 1'b1};
    end
  end

  // ---------------------------------------------------------------------------
  // Framing and discard flags
  // ---------------------------------------------------------------------------
  reg framing_pending;
  reg discard_pending;
  reg event_framing_s3;
  reg event_discard_s3;
  reg [EVENT_ID_WIDTH-1:0] close_id_s3;
  reg header_error_s2;

  // A header error is registered once, so that it meets the older-ID check
  // in the same stage and a word of cycle C flags the next event.
  wire framing_error_s2 = header_error_s2 | (|frame_drop_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_error_s2 <= 1'b0;
    end else begin
      header_error_s2 <= |frame_error_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_pending  <= 1'b0;
      discard_pending  <= 1'b0;
      event_framing_s3 <= 1'b0;
      event_discard_s3 <= 1'b0;
      in_bank_latch    <= 1'b0;
      in_discard       <= 1'b0;
    end else begin
      in_bank_latch <= close_accept_s2;
      in_discard    <= close_discard_s2;
      if (close_accept_s2) begin
        event_framing_s3 <= framing_pending;
        event_discard_s3 <= discard_pending;
        framing_pending  <= framing_error_s2;
        discard_pending  <= 1'b0;
      end else begin
        framing_pending <= framing_pending | framing_error_s2;
        discard_pending <= discard_pending | close_discard_s2;
      end
    end
  end

  always @(posedge clk) begin
    if (close_accept_s2) begin
      close_id_s3 <= close_id_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration of the arriving event
  // ---------------------------------------------------------------------------
  // The bank is read one cycle before the span check. It changes only at the
  // end of an in_bank_latch cycle, and the word framed in that cycle was on the
  // ports in C + 1, when every link is idle after the close, so it is never a
  // stored object.
  wire [CONVERSION_CONFIG_WIDTH-1:0] config_s2 =
      csr_active_bank ? csr_config_bank1[CONVERSION_CONFIG_WIDTH-1:0]
                      : csr_config_bank0[CONVERSION_CONFIG_WIDTH-1:0];

  wire [GEOMETRY_WIDTH-1:0] eta_core_s2 = config_s2[CFG_ETA_CORE_LSB+:GEOMETRY_WIDTH];
  wire [GEOMETRY_WIDTH-1:0] eta_margin_s2 = config_s2[CFG_ETA_MARGIN_LSB+:GEOMETRY_WIDTH];
  wire [GEOMETRY_WIDTH-1:0] phi_core_s2 = config_s2[CFG_PHI_CORE_LSB+:GEOMETRY_WIDTH];
  wire [GEOMETRY_WIDTH-1:0] phi_margin_s2 = config_s2[CFG_PHI_MARGIN_LSB+:GEOMETRY_WIDTH];
  wire [GEOMETRY_WIDTH:0] eta_extent_s2 = {1'b0, eta_core_s2} + {1'b0, eta_margin_s2};
  wire [GEOMETRY_WIDTH:0] phi_extent_s2 = {1'b0, phi_core_s2} + {1'b0, phi_margin_s2};

  reg [GEOMETRY_WIDTH:0] eta_span_s3;
  reg [GEOMETRY_WIDTH-1:0] eta_core_s3;
  reg [GEOMETRY_WIDTH:0] phi_span_s3;
  reg [GEOMETRY_WIDTH-1:0] phi_core_s3;

  always @(posedge clk) begin
    eta_span_s3 <= eta_extent_s2[GEOMETRY_WIDTH] ? SPAN_LIMIT : eta_extent_s2;
    eta_core_s3 <= eta_core_s2;
    phi_span_s3 <= phi_extent_s2[GEOMETRY_WIDTH] ? SPAN_LIMIT : phi_extent_s2;
    phi_core_s3 <= phi_core_s2;
  end

  wire [LINK_VERTEX*OFFSET_WIDTH-1:0] eta_offset_s2;
  wire [LINK_VERTEX*OFFSET_WIDTH-1:0] phi_offset_s2;

  generate
    for (link = 0; link < LINK_VERTEX; link = link + 1) begin : g_offset
      localparam OFFSET_BASE = CFG_OFFSET_LSB + link * CFG_OFFSET_STRIDE;

      assign eta_offset_s2[link*OFFSET_WIDTH+:OFFSET_WIDTH] =
          config_s2[OFFSET_BASE+CFG_OFFSET_ETA+:OFFSET_WIDTH];
      assign phi_offset_s2[link*OFFSET_WIDTH+:OFFSET_WIDTH] =
          config_s2[OFFSET_BASE+CFG_OFFSET_PHI+:OFFSET_WIDTH];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Basic range checks
  // ---------------------------------------------------------------------------
  wire [LINKS-1:0] eta_reserved_s1;
  wire [LINKS-1:0] phi_reserved_s1;

  assign eta_reserved_s1 = {
    1'b0,
    muon_data_s1[OBJECT_ETA_LSB+:COORD_WIDTH] == COORD_RESERVED,
    em_data_s1[OBJECT_ETA_LSB+:COORD_WIDTH] == COORD_RESERVED,
    hadronic_data_s1[OBJECT_ETA_LSB+:COORD_WIDTH] == COORD_RESERVED,
    track_data_s1[OBJECT_ETA_LSB+:COORD_WIDTH] == COORD_RESERVED
  };
  assign phi_reserved_s1 = {
    1'b0,
    muon_data_s1[OBJECT_PHI_LSB+:COORD_WIDTH] == COORD_RESERVED,
    em_data_s1[OBJECT_PHI_LSB+:COORD_WIDTH] == COORD_RESERVED,
    hadronic_data_s1[OBJECT_PHI_LSB+:COORD_WIDTH] == COORD_RESERVED,
    track_data_s1[OBJECT_PHI_LSB+:COORD_WIDTH] == COORD_RESERVED
  };

  wire track_z0_reserved_s1 = (track_data_s1[TRACK_Z0_LSB+:Z0_WIDTH] == COORD_RESERVED);
  wire [LINKS-1:0] word_invalid_s1 = word_reserved_s1 | eta_reserved_s1 | phi_reserved_s1
                                   | {{LINKS - 1{1'b0}}, track_z0_reserved_s1};

  // ---------------------------------------------------------------------------
  // Object links
  // ---------------------------------------------------------------------------
  wire track_write_s3;
  // A write index stays below the capacity, so its top bits can be idle
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRACK_COUNT_WIDTH-1:0] track_index_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [COORD_WIDTH-1:0] track_eta_s3;
  wire [COORD_WIDTH-1:0] track_phi_s3;
  wire track_overlap_s3;
  wire [TRACK_PAYLOAD_WIDTH-1:0] track_payload_s3;
  wire [TRACK_COUNT_WIDTH-1:0] track_count_next;
  wire track_capacity_next;
  wire track_range_next;
  wire track_capacity_error_s3;
  wire track_range_error_s3;

  fu_in_object #(
      .CAPACITY   (TRACKS),
      .COUNT_WIDTH(TRACK_COUNT_WIDTH),
      .EXTRA_WIDTH(TRACK_PAYLOAD_WIDTH)
  ) u_track_object (
      .clk(clk),
      .rst_n(rst_n),
      .object_start_s1(frame_start_s1[LINK_TRACK]),
      .object_valid_s1(frame_object_s1[LINK_TRACK]),
      .object_invalid_s1(word_invalid_s1[LINK_TRACK]),
      .object_eta_s1(track_data_s1[OBJECT_ETA_LSB+:COORD_WIDTH]),
      .object_phi_s1(track_data_s1[OBJECT_PHI_LSB+:COORD_WIDTH]),
      .object_payload_s1({
        track_data_s1[TRACK_QUALITY_LSB+:QUALITY_WIDTH],
        track_data_s1[TRACK_Z0_LSB+:Z0_WIDTH],
        track_data_s1[OBJECT_PT_LSB+:PT_WIDTH]
      }),
      .eta_offset_s2(eta_offset_s2[LINK_TRACK*OFFSET_WIDTH+:OFFSET_WIDTH]),
      .phi_offset_s2(phi_offset_s2[LINK_TRACK*OFFSET_WIDTH+:OFFSET_WIDTH]),
      .eta_span_s3(eta_span_s3),
      .eta_core_s3(eta_core_s3),
      .phi_span_s3(phi_span_s3),
      .phi_core_s3(phi_core_s3),
      .object_write_s3(track_write_s3),
      .object_index_s3(track_index_s3),
      .object_eta_s3(track_eta_s3),
      .object_phi_s3(track_phi_s3),
      .object_overlap_s3(track_overlap_s3),
      .object_payload_s3(track_payload_s3),
      .object_count_next(track_count_next),
      .object_capacity_next(track_capacity_next),
      .object_range_next(track_range_next),
      .object_capacity_error_s3(track_capacity_error_s3),
      .object_range_error_s3(track_range_error_s3)
  );

  wire hadronic_write_s3;
  wire [HADRONIC_COUNT_WIDTH-1:0] hadronic_index_s3;
  wire [COORD_WIDTH-1:0] hadronic_eta_s3;
  wire [COORD_WIDTH-1:0] hadronic_phi_s3;
  wire hadronic_overlap_s3;
  wire [HADRONIC_PAYLOAD_WIDTH-1:0] hadronic_payload_s3;
  wire [HADRONIC_COUNT_WIDTH-1:0] hadronic_count_next;
  wire hadronic_capacity_next;
  wire hadronic_range_next;
  wire hadronic_capacity_error_s3;
  wire hadronic_range_error_s3;

  fu_in_object #(
      .CAPACITY   (HADRONIC),
      .COUNT_WIDTH(HADRONIC_COUNT_WIDTH),
      .EXTRA_WIDTH(HADRONIC_PAYLOAD_WIDTH)
  ) u_hadronic_object (
      .clk(clk),
      .rst_n(rst_n),
      .object_start_s1(frame_start_s1[LINK_HADRONIC]),
      .object_valid_s1(frame_object_s1[LINK_HADRONIC]),
      .object_invalid_s1(word_invalid_s1[LINK_HADRONIC]),
      .object_eta_s1(hadronic_data_s1[OBJECT_ETA_LSB+:COORD_WIDTH]),
      .object_phi_s1(hadronic_data_s1[OBJECT_PHI_LSB+:COORD_WIDTH]),
      .object_payload_s1({
        hadronic_data_s1[CLUSTER_EM_BIT], hadronic_data_s1[OBJECT_PT_LSB+:PT_WIDTH]
      }),
      .eta_offset_s2(eta_offset_s2[LINK_HADRONIC*OFFSET_WIDTH+:OFFSET_WIDTH]),
      .phi_offset_s2(phi_offset_s2[LINK_HADRONIC*OFFSET_WIDTH+:OFFSET_WIDTH]),
      .eta_span_s3(eta_span_s3),
      .eta_core_s3(eta_core_s3),
      .phi_span_s3(phi_span_s3),
      .phi_core_s3(phi_core_s3),
      .object_write_s3(hadronic_write_s3),
      .object_index_s3(hadronic_index_s3),
      .object_eta_s3(hadronic_eta_s3),
      .object_phi_s3(hadronic_phi_s3),
      .object_overlap_s3(hadronic_overlap_s3),
      .object_payload_s3(hadronic_payload_s3),
      .object_count_next(hadronic_count_next),
      .object_capacity_next(hadronic_capacity_next),
      .object_range_next(hadronic_range_next),
      .object_capacity_error_s3(hadronic_capacity_error_s3),
      .object_range_error_s3(hadronic_range_error_s3)
  );

  wire em_write_s3;
  wire [EM_COUNT_WIDTH-1:0] em_index_s3;
  wire [COORD_WIDTH-1:0] em_eta_s3;
  wire [COORD_WIDTH-1:0] em_phi_s3;
  wire em_overlap_s3;
  wire [EM_PAYLOAD_WIDTH-1:0] em_payload_s3;
  wire [EM_COUNT_WIDTH-1:0] em_count_next;
  wire em_capacity_next;
  wire em_range_next;
  wire em_capacity_error_s3;
  wire em_range_error_s3;

  fu_in_object #(
      .CAPACITY   (EM),
      .COUNT_WIDTH(EM_COUNT_WIDTH),
      .EXTRA_WIDTH(EM_PAYLOAD_WIDTH)
  ) u_em_object (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .object_start_s1         (frame_start_s1[LINK_EM]),
      .object_valid_s1         (frame_object_s1[LINK_EM]),
      .object_invalid_s1       (word_invalid_s1[LINK_EM]),
      .object_eta_s1           (em_data_s1[OBJECT_ETA_LSB+:COORD_WIDTH]),
      .object_phi_s1           (em_data_s1[OBJECT_PHI_LSB+:COORD_WIDTH]),
      .object_payload_s1       (em_data_s1[OBJECT_PT_LSB+:PT_WIDTH]),
      .eta_offset_s2           (eta_offset_s2[LINK_EM*OFFSET_WIDTH+:OFFSET_WIDTH]),
      .phi_offset_s2           (phi_offset_s2[LINK_EM*OFFSET_WIDTH+:OFFSET_WIDTH]),
      .eta_span_s3             (eta_span_s3),
      .eta_core_s3             (eta_core_s3),
      .phi_span_s3             (phi_span_s3),
      .phi_core_s3             (phi_core_s3),
      .object_write_s3         (em_write_s3),
      .object_index_s3         (em_index_s3),
      .object_eta_s3           (em_eta_s3),
      .object_phi_s3           (em_phi_s3),
      .object_overlap_s3       (em_overlap_s3),
      .object_payload_s3       (em_payload_s3),
      .object_count_next       (em_count_next),
      .object_capacity_next    (em_capacity_next),
      .object_range_next       (em_range_next),
      .object_capacity_error_s3(em_capacity_error_s3),
      .object_range_error_s3   (em_range_error_s3)
  );

  wire muon_write_s3;
  wire [MUON_COUNT_WIDTH-1:0] muon_index_s3;
  wire [COORD_WIDTH-1:0] muon_eta_s3;
  wire [COORD_WIDTH-1:0] muon_phi_s3;
  wire [MUON_COUNT_WIDTH-1:0] muon_count_next;
  wire muon_capacity_next;
  wire muon_range_next;
  wire muon_capacity_error_s3;
  wire muon_range_error_s3;

  // Muon lanes hold no pT and no overlap tag
  /* verilator lint_off UNUSEDSIGNAL */
  wire muon_overlap_s3;
  wire [MUON_PAYLOAD_WIDTH-1:0] muon_payload_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  fu_in_object #(
      .CAPACITY   (MUONS),
      .COUNT_WIDTH(MUON_COUNT_WIDTH),
      .EXTRA_WIDTH(MUON_PAYLOAD_WIDTH)
  ) u_muon_object (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .object_start_s1         (frame_start_s1[LINK_MUON]),
      .object_valid_s1         (frame_object_s1[LINK_MUON]),
      .object_invalid_s1       (word_invalid_s1[LINK_MUON]),
      .object_eta_s1           (muon_data_s1[OBJECT_ETA_LSB+:COORD_WIDTH]),
      .object_phi_s1           (muon_data_s1[OBJECT_PHI_LSB+:COORD_WIDTH]),
      .object_payload_s1       (1'b0),
      .eta_offset_s2           (eta_offset_s2[LINK_MUON*OFFSET_WIDTH+:OFFSET_WIDTH]),
      .phi_offset_s2           (phi_offset_s2[LINK_MUON*OFFSET_WIDTH+:OFFSET_WIDTH]),
      .eta_span_s3             (eta_span_s3),
      .eta_core_s3             (eta_core_s3),
      .phi_span_s3             (phi_span_s3),
      .phi_core_s3             (phi_core_s3),
      .object_write_s3         (muon_write_s3),
      .object_index_s3         (muon_index_s3),
      .object_eta_s3           (muon_eta_s3),
      .object_phi_s3           (muon_phi_s3),
      .object_overlap_s3       (muon_overlap_s3),
      .object_payload_s3       (muon_payload_s3),
      .object_count_next       (muon_count_next),
      .object_capacity_next    (muon_capacity_next),
      .object_range_next       (muon_range_next),
      .object_capacity_error_s3(muon_capacity_error_s3),
      .object_range_error_s3   (muon_range_error_s3)
  );

  // ---------------------------------------------------------------------------
  // Vertex frame
  // ---------------------------------------------------------------------------
  reg                         vertex_start_s2;
  reg                         vertex_object_s2;
  reg                         vertex_invalid_s2;
  reg [VERTEX_DATA_WIDTH-1:0] vertex_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vertex_start_s2  <= 1'b0;
      vertex_object_s2 <= 1'b0;
    end else begin
      vertex_start_s2  <= frame_start_s1[LINK_VERTEX];
      vertex_object_s2 <= frame_object_s1[LINK_VERTEX];
    end
  end

  always @(posedge clk) begin
    if (word_valid_s1[LINK_VERTEX]) begin
      vertex_invalid_s2 <= word_invalid_s1[LINK_VERTEX];
      vertex_data_s2    <= vertex_data_s1;
    end
  end

  reg vertex_have;
  reg vertex_capacity_seen;
  reg vertex_range_seen;
  reg [MODE_WIDTH-1:0] vertex_mode;
  reg vertex0_valid;
  reg vertex1_valid;
  reg [Z0_WIDTH-1:0] vertex0_z;
  reg [Z0_WIDTH-1:0] vertex1_z;

  wire vertex_accept_s2 = vertex_object_s2 & ~vertex_invalid_s2;
  wire vertex_keep_s2 = vertex_accept_s2 & ~vertex_have;
  wire vertex_capacity_error_s2 = vertex_accept_s2 & vertex_have;
  wire vertex_range_error_s2 = vertex_object_s2 & vertex_invalid_s2;
  reg vertex_capacity_error_s3;
  reg vertex_range_error_s3;

  // Status in the same stage as the object links
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vertex_capacity_error_s3 <= 1'b0;
      vertex_range_error_s3    <= 1'b0;
    end else begin
      vertex_capacity_error_s3 <= vertex_capacity_error_s2;
      vertex_range_error_s3    <= vertex_range_error_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vertex_have          <= 1'b0;
      vertex_capacity_seen <= 1'b0;
      vertex_range_seen    <= 1'b0;
      vertex_mode          <= MODE_BARREL;
      vertex0_valid        <= 1'b0;
      vertex1_valid        <= 1'b0;
    end else if (vertex_start_s2) begin
      vertex_have          <= 1'b0;
      vertex_capacity_seen <= 1'b0;
      vertex_range_seen    <= 1'b0;
      vertex_mode          <= vertex_data_s2[HEADER_MODE_LSB+:MODE_WIDTH];
      vertex0_valid        <= 1'b0;
      vertex1_valid        <= 1'b0;
    end else begin
      vertex_capacity_seen <= vertex_capacity_seen | vertex_capacity_error_s2;
      vertex_range_seen    <= vertex_range_seen | vertex_range_error_s2;
      if (vertex_keep_s2) begin
        vertex_have   <= 1'b1;
        vertex0_valid <= vertex_data_s2[VERTEX_VALID0_BIT];
        vertex1_valid <= vertex_data_s2[VERTEX_VALID1_BIT];
      end
    end
  end

  always @(posedge clk) begin
    if (vertex_keep_s2) begin
      vertex0_z <= vertex_data_s2[VERTEX_Z0_LSB+:Z0_WIDTH];
      vertex1_z <= vertex_data_s2[VERTEX_Z1_LSB+:Z0_WIDTH];
    end
  end

  // A vertex header that is the last word of the set reaches vertex_mode only
  // at the end of the close decision cycle.
  wire [MODE_WIDTH-1:0] close_mode_s2 = vertex_start_s2 ? vertex_data_s2[HEADER_MODE_LSB+:MODE_WIDTH]
                                                        : vertex_mode;

  // ---------------------------------------------------------------------------
  // Event slots
  // ---------------------------------------------------------------------------
  reg [SLOT_WIDTH-1:0] slot4;
  reg [SLOT_WIDTH-1:0] slot3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot4 <= {SLOT_WIDTH{1'b0}};
      slot3 <= {SLOT_WIDTH{1'b0}};
    end else if (in_bank_latch) begin
      slot4 <= slot4 + {{SLOT_WIDTH - 1{1'b0}}, 1'b1};
      slot3 <= (slot3 == SLOT3_LAST) ? {SLOT_WIDTH{1'b0}} : slot3 + {{SLOT_WIDTH - 1{1'b0}}, 1'b1};
    end
  end

  // ---------------------------------------------------------------------------
  // Track store
  // ---------------------------------------------------------------------------
  wire track_write_enable = track_write_s3;
  wire [TRACK_STORE_ADDRESS_WIDTH-1:0] track_write_address = {
    slot4[0], track_index_s3[TRACK_INDEX_BITS-1:0]
  };
  wire [TRACK_RECORD_WIDTH-1:0] track_write_data = {
    track_overlap_s3,
    track_payload_s3[PT_WIDTH+Z0_WIDTH+:QUALITY_WIDTH],
    track_payload_s3[PT_WIDTH+:Z0_WIDTH],
    track_phi_s3,
    track_eta_s3,
    track_payload_s3[0+:PT_WIDTH]
  };

  fu_ram_1r1w #(
      .DEPTH        (TRACK_STORE_DEPTH),
      .WIDTH        (TRACK_RECORD_WIDTH),
      .ADDRESS_WIDTH(TRACK_STORE_ADDRESS_WIDTH)
  ) u_track_store (
      .clk          (clk),
      .write_enable (track_write_enable),
      .write_address(track_write_address),
      .write_data   (track_write_data),
      .read_enable  (link_track_read_enable),
      .read_address ({link_track_read_bank, link_track_read_address[TRACK_INDEX_BITS-1:0]}),
      .read_data    (in_track_read_data)
  );

  // ---------------------------------------------------------------------------
  // Cluster stores
  // ---------------------------------------------------------------------------
  wire hadronic_write_enable = hadronic_write_s3;
  wire [HADRONIC_STORE_ADDRESS_WIDTH-1:0] hadronic_write_address = {
    slot3, hadronic_index_s3[HADRONIC_INDEX_BITS-1:0]
  };
  wire [CLUSTER_RECORD_WIDTH-1:0] hadronic_write_data = {
    hadronic_overlap_s3,
    hadronic_payload_s3[PT_WIDTH],
    hadronic_phi_s3,
    hadronic_eta_s3,
    hadronic_payload_s3[0+:PT_WIDTH]
  };

  fu_ram_1r1w #(
      .DEPTH        (HADRONIC_STORE_DEPTH),
      .WIDTH        (CLUSTER_RECORD_WIDTH),
      .ADDRESS_WIDTH(HADRONIC_STORE_ADDRESS_WIDTH)
  ) u_hadronic_store (
      .clk(clk),
      .write_enable(hadronic_write_enable),
      .write_address(hadronic_write_address),
      .write_data(hadronic_write_data),
      .read_enable(esum_hadronic_read_enable),
      .read_address({esum_hadronic_read_bank, esum_hadronic_read_address[HADRONIC_INDEX_BITS-1:0]}),
      .read_data(in_hadronic_read_data)
  );

  wire em_write_enable = em_write_s3;
  wire [EM_STORE_ADDRESS_WIDTH-1:0] em_write_address = {slot3, em_index_s3[EM_INDEX_BITS-1:0]};
  wire [CLUSTER_RECORD_WIDTH-1:0] em_write_data = {
    em_overlap_s3, 1'b1, em_phi_s3, em_eta_s3, em_payload_s3
  };

  fu_ram_1r1w #(
      .DEPTH        (EM_STORE_DEPTH),
      .WIDTH        (CLUSTER_RECORD_WIDTH),
      .ADDRESS_WIDTH(EM_STORE_ADDRESS_WIDTH)
  ) u_em_store (
      .clk          (clk),
      .write_enable (em_write_enable),
      .write_address(em_write_address),
      .write_data   (em_write_data),
      .read_enable  (esum_em_read_enable),
      .read_address ({esum_em_read_bank, esum_em_read_address[EM_INDEX_BITS-1:0]}),
      .read_data    (in_em_read_data)
  );

  // ---------------------------------------------------------------------------
  // Lane registers
  // ---------------------------------------------------------------------------
  localparam LANE_COORD_WIDTH = LANE_RECORD_WIDTH - 1;

  reg [HADRONIC*LANE_RECORD_WIDTH-1:0] hadronic_lanes;
  reg [EM*LANE_COORD_WIDTH-1:0] em_lanes;
  reg [MUONS*LANE_COORD_WIDTH-1:0] muon_lanes;

  genvar lane;
  generate
    for (lane = 0; lane < HADRONIC; lane = lane + 1) begin : g_hadronic_lane
      localparam [HADRONIC_COUNT_WIDTH-1:0] LANE_INDEX = lane;

      always @(posedge clk) begin
        if (hadronic_write_s3 && (hadronic_index_s3 == LANE_INDEX)) begin
          hadronic_lanes[lane*LANE_RECORD_WIDTH+:LANE_RECORD_WIDTH] <= {
            hadronic_payload_s3[PT_WIDTH], hadronic_phi_s3, hadronic_eta_s3
          };
        end
      end

      assign in_lane_records[lane*LANE_RECORD_WIDTH+:LANE_RECORD_WIDTH] =
          hadronic_lanes[lane*LANE_RECORD_WIDTH+:LANE_RECORD_WIDTH];
    end

    for (lane = 0; lane < EM; lane = lane + 1) begin : g_em_lane
      localparam [EM_COUNT_WIDTH-1:0] LANE_INDEX = lane;

      always @(posedge clk) begin
        if (em_write_s3 && (em_index_s3 == LANE_INDEX)) begin
          em_lanes[lane*LANE_COORD_WIDTH+:LANE_COORD_WIDTH] <= {em_phi_s3, em_eta_s3};
        end
      end

      assign in_lane_records[(HADRONIC+lane)*LANE_RECORD_WIDTH+:LANE_RECORD_WIDTH] = {
        1'b1, em_lanes[lane*LANE_COORD_WIDTH+:LANE_COORD_WIDTH]
      };
    end

    for (lane = 0; lane < MUONS; lane = lane + 1) begin : g_muon_lane
      localparam [MUON_COUNT_WIDTH-1:0] LANE_INDEX = lane;

      always @(posedge clk) begin
        if (muon_write_s3 && (muon_index_s3 == LANE_INDEX)) begin
          muon_lanes[lane*LANE_COORD_WIDTH+:LANE_COORD_WIDTH] <= {muon_phi_s3, muon_eta_s3};
        end
      end

      assign in_lane_records[(HADRONIC+EM+lane)*LANE_RECORD_WIDTH+:LANE_RECORD_WIDTH] = {
        1'b0, muon_lanes[lane*LANE_COORD_WIDTH+:LANE_COORD_WIDTH]
      };
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Event descriptor
  // ---------------------------------------------------------------------------
  wire use_track = (vertex_mode == MODE_BARREL) | (vertex_mode == MODE_ENDCAP);
  wire use_hadronic = (vertex_mode != MODE_RESERVED);
  wire use_em = (vertex_mode == MODE_BARREL) | (vertex_mode == MODE_FORWARD);
  wire use_muon = (vertex_mode == MODE_BARREL);

  wire [FLAG_WIDTH-1:0] event_flags;

  assign event_flags[FLAG_CAPACITY] = track_capacity_next | hadronic_capacity_next
                                    | em_capacity_next | muon_capacity_next
                                    | vertex_capacity_seen;
  assign event_flags[FLAG_RANGE] = track_range_next | hadronic_range_next | em_range_next
                                 | muon_range_next | vertex_range_seen;
  assign event_flags[FLAG_FRAMING] = event_framing_s3;
  assign event_flags[FLAG_MODE] = (vertex_mode == MODE_RESERVED);
  assign event_flags[FLAG_DISCARD] = event_discard_s3;
  assign event_flags[FLAG_WIDTH-1:FLAG_NO_VERTEX] = {FLAG_WIDTH - FLAG_NO_VERTEX{1'b0}};

  wire [DESC_WIDTH-1:0] descriptor_s3 = {
    event_flags,
    use_muon ? muon_count_next : {MUON_COUNT_WIDTH{1'b0}},
    use_em ? em_count_next : {EM_COUNT_WIDTH{1'b0}},
    use_hadronic ? hadronic_count_next : {HADRONIC_COUNT_WIDTH{1'b0}},
    use_track ? track_count_next : {TRACK_COUNT_WIDTH{1'b0}},
    vertex1_valid,
    vertex1_z,
    vertex0_valid,
    vertex0_z,
    slot3,
    slot4,
    csr_active_bank,
    vertex_mode,
    close_id_s3
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_close <= 1'b0;
    end else begin
      in_close <= in_bank_latch;
    end
  end

  always @(posedge clk) begin
    if (in_bank_latch) begin
      in_descriptor <= descriptor_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  wire [STATUS_WIDTH-1:0] status_detect;

  assign status_detect[FLAG_CAPACITY] = track_capacity_error_s3 | hadronic_capacity_error_s3
                                  | em_capacity_error_s3 | muon_capacity_error_s3
                                  | vertex_capacity_error_s3;
  assign status_detect[FLAG_RANGE] = track_range_error_s3 | hadronic_range_error_s3
                               | em_range_error_s3 | muon_range_error_s3
                               | vertex_range_error_s3;
  assign status_detect[FLAG_FRAMING] = framing_error_s2;
  assign status_detect[FLAG_MODE] = close_accept_s2 & (close_mode_s2 == MODE_RESERVED);
  assign status_detect[FLAG_DISCARD] = close_discard_s2;
  assign status_detect[STATUS_WIDTH-1:FLAG_NO_VERTEX] = {STATUS_WIDTH - FLAG_NO_VERTEX{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_status_set <= {STATUS_WIDTH{1'b0}};
    end else begin
      in_status_set <= status_detect;
    end
  end

endmodule
