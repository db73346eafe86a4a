// =============================================================================
// fu_jet_in.v
// Region link framing, kept candidates and event close
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_in #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    clk,
    rst_n,
    region_tdata,
    region_tvalid,
    region_tlast,
    csr_enable,
    csr_enable_set,
    csr_type_mask,
    csr_candidate_pt_min,
    csr_seed_pt_min,
    csr_cone_r2,
    csr_ht_jet_pt_min,
    csr_ht_eta_max,
    csr_region_enable,
    csr_region_flag_mask,
    csr_eta_offset,
    csr_phi_offset,
    in_store_write,
    in_store_clear,
    in_store_position,
    in_store_data,
    in_fill_bank,
    in_accept,
    in_event_start,
    in_event_descriptor,
    in_error_capacity,
    in_error_range,
    in_error_framing,
    in_error_order,
    in_error_region_flag,
    in_discard
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ID_BUS_WIDTH = REGIONS * JET_EVENT_ID_WIDTH;
  localparam ETA_BUS_WIDTH = REGIONS * JET_ETA_WIDTH;
  localparam PHI_BUS_WIDTH = REGIONS * JET_PHI_WIDTH;
  localparam POSITION_BUS_WIDTH = REGIONS * JET_POSITION_WIDTH;
  localparam STORE_BUS_WIDTH = REGIONS * JET_STORE_WIDTH;

  // Candidate fields, and the header fields in the same bits
  localparam FIELD_WIDTH = JET_CANDIDATE_PHI_LSB + JET_LOCAL_WIDTH;
  localparam FIELD_BUS_WIDTH = REGIONS * FIELD_WIDTH;
  localparam TYPE_BUS_WIDTH = REGIONS * JET_TYPE_WIDTH;

  localparam SINCE_WIDTH = 6;
  localparam [SINCE_WIDTH-1:0] SINCE_LIMIT = JET_EVENT_INTERVAL;
  localparam [SINCE_WIDTH-1:0] SINCE_ONE = 1;
  // The spacing test runs one cycle ahead of the accept cycle.
  localparam [SINCE_WIDTH-1:0] SINCE_READY =
      JET_EVENT_INTERVAL - (JET_ACCEPT_OFFSET - JET_CLOSE_TAKE_OFFSET);

  localparam [JET_BANK_WIDTH-1:0] BANK_ONE = 1;
  localparam [JET_TYPE_WIDTH-1:0] TYPE_LAST = JET_TYPES - 1;
  localparam [JET_FLAG_WIDTH-1:0] FRAMING_FLAG = 1 << JET_FLAG_FRAMING;

  input wire clk;
  input wire rst_n;
  input wire [REGIONS*JET_WORD_WIDTH-1:0] region_tdata;
  input wire [REGIONS-1:0] region_tvalid;
  input wire [REGIONS-1:0] region_tlast;
  input wire csr_enable;
  input wire csr_enable_set;
  input wire [JET_TYPES-1:0] csr_type_mask;
  input wire [JET_PT_WIDTH-1:0] csr_candidate_pt_min;
  input wire [JET_PT_WIDTH-1:0] csr_seed_pt_min;
  input wire [JET_CONE_R2_WIDTH-1:0] csr_cone_r2;
  input wire [JET_PT_WIDTH-1:0] csr_ht_jet_pt_min;
  input wire [JET_ETA_WIDTH-1:0] csr_ht_eta_max;
  input wire [REGIONS-1:0] csr_region_enable;
  input wire [JET_REGION_FLAGS_WIDTH-1:0] csr_region_flag_mask;
  input wire [ETA_BUS_WIDTH-1:0] csr_eta_offset;
  input wire [PHI_BUS_WIDTH-1:0] csr_phi_offset;
  output wire [REGIONS-1:0] in_store_write;
  output wire [REGIONS-1:0] in_store_clear;
  output wire [POSITION_BUS_WIDTH-1:0] in_store_position;
  output wire [STORE_BUS_WIDTH-1:0] in_store_data;
  output reg [JET_BANK_WIDTH-1:0] in_fill_bank;
  output reg in_accept;
  output reg in_event_start;
  output wire [JET_DESC_WIDTH-1:0] in_event_descriptor;
  output reg in_error_capacity;
  output reg in_error_range;
  output wire in_error_framing;
  output reg in_error_order;
  output reg in_error_region_flag;
  output reg in_discard;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  reg  [        REGIONS-1:0] word_valid_p1;
  reg  [        REGIONS-1:0] word_header_p1;
  reg  [        REGIONS-1:0] word_last_p1;
  reg  [        REGIONS-1:0] word_invalid_p1;
  reg  [FIELD_BUS_WIDTH-1:0] word_field_p1;
  reg  [ TYPE_BUS_WIDTH-1:0] word_type_p1;

  wire [        REGIONS-1:0] word_invalid_p0;

  // The range test is formed ahead of the register, so one flag is stored in
  // place of the reserved bits.
  genvar link;
  generate
    for (link = 0; link < REGIONS; link = link + 1) begin : g_port
      wire [ JET_WORD_WIDTH-1:0] word = region_tdata[link*JET_WORD_WIDTH+:JET_WORD_WIDTH];
      wire [ JET_TYPE_WIDTH-1:0] kind = word[JET_CANDIDATE_TYPE_LSB+:JET_TYPE_WIDTH];
      wire [JET_LOCAL_WIDTH-1:0] eta = word[JET_CANDIDATE_ETA_LSB+:JET_LOCAL_WIDTH];
      wire [JET_LOCAL_WIDTH-1:0] phi = word[JET_CANDIDATE_PHI_LSB+:JET_LOCAL_WIDTH];

      assign word_invalid_p0[link] =
          (|word[JET_CANDIDATE_RESERVED_MSB:JET_CANDIDATE_RESERVED_LSB])
        | (kind > TYPE_LAST)
        | (eta == JET_LOCAL_RESERVED)
        | (phi == JET_LOCAL_RESERVED);

      always @(posedge clk) begin
        word_header_p1[link] <= word[JET_HEADER_BIT];
        word_field_p1[link*FIELD_WIDTH+:FIELD_WIDTH] <= word[FIELD_WIDTH-1:0];
        word_type_p1[link*JET_TYPE_WIDTH+:JET_TYPE_WIDTH] <= kind;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_p1 <= {REGIONS{1'b0}};
    end else begin
      word_valid_p1 <= region_tvalid;
    end
  end

  always @(posedge clk) begin
    word_last_p1    <= region_tlast;
    word_invalid_p1 <= word_invalid_p0;
  end

  // ---------------------------------------------------------------------------
  // Enable alignment
  // ---------------------------------------------------------------------------
  // The close condition is that of cycle C, two cycles before the take, so
  // ENABLE and REGION_ENABLE are delayed to it. The older-ID rule uses
  // REGION_ENABLE of its own cycle.
  reg               enable_p1;
  reg               enable_p2;
  reg [REGIONS-1:0] region_enable_p1;
  reg [REGIONS-1:0] region_enable_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_p1        <= 1'b0;
      enable_p2        <= 1'b0;
      region_enable_p1 <= {REGIONS{1'b0}};
      region_enable_p2 <= {REGIONS{1'b0}};
    end else begin
      enable_p1        <= csr_enable;
      enable_p2        <= enable_p1;
      region_enable_p1 <= csr_region_enable;
      region_enable_p2 <= region_enable_p1;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame trackers
  // ---------------------------------------------------------------------------
  // The open bits are kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     REGIONS-1:0] frame_open;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     REGIONS-1:0] frame_pending;
  wire [ID_BUS_WIDTH-1:0] frame_id;
  wire [ID_BUS_WIDTH-1:0] frame_next_id;
  wire [     REGIONS-1:0] frame_continue_p1;
  wire [     REGIONS-1:0] frame_capacity;
  wire [     REGIONS-1:0] frame_range;
  wire [     REGIONS-1:0] frame_order;
  wire [     REGIONS-1:0] frame_miscount;
  wire [     REGIONS-1:0] frame_flagged;
  wire [     REGIONS-1:0] frame_start_p1;
  wire [     REGIONS-1:0] frame_keep_p1;
  wire [     REGIONS-1:0] frame_framing_error_p1;
  wire [     REGIONS-1:0] frame_capacity_error_p1;
  wire [     REGIONS-1:0] frame_range_error_p1;
  wire [     REGIONS-1:0] frame_order_error_p1;
  wire [     REGIONS-1:0] frame_miscount_error_p1;
  wire [     REGIONS-1:0] frame_flag_error_p1;
  wire [     REGIONS-1:0] frame_take_p1;
  wire [     REGIONS-1:0] frame_drop_p1;

  generate
    for (link = 0; link < REGIONS; link = link + 1) begin : g_frame
      localparam BASE = link * FIELD_WIDTH;

      wire [JET_PT_WIDTH-1:0] pt = word_field_p1[BASE+JET_CANDIDATE_PT_LSB+:JET_PT_WIDTH];
      wire [JET_COUNT_WIDTH-1:0] count = word_field_p1[BASE+JET_HEADER_COUNT_LSB+:JET_COUNT_WIDTH];
      wire [JET_REGION_FLAGS_WIDTH-1:0] flags =
          word_field_p1[BASE+JET_HEADER_FLAGS_LSB+:JET_REGION_FLAGS_WIDTH];

      fu_jet_in_frame #(
          .REGIONS(REGIONS),
          .KEPT   (KEPT)
      ) u_frame (
          .clk                 (clk),
          .rst_n               (rst_n),
          .frame_flush         (csr_enable_set),
          .frame_take          (frame_take_p1[link]),
          .frame_drop          (frame_drop_p1[link]),
          .word_valid          (word_valid_p1[link]),
          .word_header         (word_header_p1[link]),
          .word_last           (word_last_p1[link]),
          .word_invalid        (word_invalid_p1[link]),
          .word_pt             (pt),
          .word_count          (count),
          .word_flagged        (|(flags & csr_region_flag_mask)),
          .frame_open          (frame_open[link]),
          .frame_pending       (frame_pending[link]),
          .frame_id            (frame_id[link*JET_EVENT_ID_WIDTH+:JET_EVENT_ID_WIDTH]),
          .frame_next_id       (frame_next_id[link*JET_EVENT_ID_WIDTH+:JET_EVENT_ID_WIDTH]),
          .frame_continue      (frame_continue_p1[link]),
          .frame_capacity      (frame_capacity[link]),
          .frame_range         (frame_range[link]),
          .frame_order         (frame_order[link]),
          .frame_miscount      (frame_miscount[link]),
          .frame_flagged       (frame_flagged[link]),
          .frame_start         (frame_start_p1[link]),
          .frame_keep          (frame_keep_p1[link]),
          .frame_framing_error (frame_framing_error_p1[link]),
          .frame_capacity_error(frame_capacity_error_p1[link]),
          .frame_range_error   (frame_range_error_p1[link]),
          .frame_order_error   (frame_order_error_p1[link]),
          .frame_miscount_error(frame_miscount_error_p1[link]),
          .frame_flag_error    (frame_flag_error_p1[link])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Older pending frames
  // ---------------------------------------------------------------------------
  // Pending frames of enabled links older than the newest pending ID are
  // discarded. When every such frame holds one ID none is older, so no
  // further test is needed. newest_present and newest_id are kept for the
  // bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire newest_present;
  wire [JET_EVENT_ID_WIDTH-1:0] newest_id;
  /* verilator lint_on UNUSEDSIGNAL */

  fu_jet_in_newest #(
      .REGIONS(REGIONS),
      .KEPT   (KEPT)
  ) u_newest (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_present  (frame_pending & csr_region_enable),
      .link_id       (frame_id),
      .link_next_id  (frame_next_id),
      .newest_present(newest_present),
      .newest_id     (newest_id),
      .link_older    (frame_drop_p1)
  );

  // ---------------------------------------------------------------------------
  // Event close
  // ---------------------------------------------------------------------------
  wire [JET_EVENT_ID_WIDTH-1:0] match_id;
  wire [           REGIONS-1:0] link_match;

  fu_jet_in_match #(
      .REGIONS(REGIONS),
      .KEPT   (KEPT)
  ) u_match (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_enable_next(region_enable_p1),
      .link_next_id    (frame_next_id),
      .match_id        (match_id),
      .link_match      (link_match)
  );

  // Every enabled link holds a pending frame with the reference ID. A
  // disabled link whose pending frame holds that ID is taken too.
  wire [REGIONS-1:0] close_link_ready = ~region_enable_p2 | (frame_pending & link_match);
  wire close_take_p1 = (|region_enable_p2) & (&close_link_ready) & enable_p2 & ~csr_enable_set;

  assign frame_take_p1 = {REGIONS{close_take_p1}} & frame_pending & link_match;

  reg  [       SINCE_WIDTH-1:0] since_count;
  reg                           close_reject_p2;
  reg  [JET_EVENT_ID_WIDTH-1:0] close_id_p2;
  reg                           close_capacity_p2;
  reg                           close_range_p2;
  reg                           close_order_p2;
  reg                           close_miscount_p2;
  reg                           close_flagged_p2;

  wire                          close_ready_p1 = (since_count >= SINCE_READY) & ~in_accept;
  wire                          close_accept_p1 = close_take_p1 & close_ready_p1;
  wire                          close_reject_p1 = close_take_p1 & ~close_ready_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_count     <= SINCE_LIMIT;
      in_accept       <= 1'b0;
      close_reject_p2 <= 1'b0;
      in_discard      <= 1'b0;
      in_event_start  <= 1'b0;
      in_fill_bank    <= {JET_BANK_WIDTH{1'b0}};
    end else begin
      if (in_accept) begin
        since_count <= SINCE_ONE;
      end else if (since_count != SINCE_LIMIT) begin
        since_count <= since_count + SINCE_ONE;
      end
      in_accept       <= close_accept_p1;
      close_reject_p2 <= close_reject_p1;
      in_discard      <= close_reject_p2;
      in_event_start  <= in_accept;
      if (in_accept) begin
        in_fill_bank <= in_fill_bank + BANK_ONE;
      end
    end
  end

  // Findings of the frames taken from enabled regions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_id_p2       <= {JET_EVENT_ID_WIDTH{1'b0}};
      close_capacity_p2 <= 1'b0;
      close_range_p2    <= 1'b0;
      close_order_p2    <= 1'b0;
      close_miscount_p2 <= 1'b0;
      close_flagged_p2  <= 1'b0;
    end else if (close_take_p1) begin
      close_id_p2       <= match_id;
      close_capacity_p2 <= |(frame_capacity & region_enable_p2);
      close_range_p2    <= |(frame_range & region_enable_p2);
      close_order_p2    <= |(frame_order & region_enable_p2);
      close_miscount_p2 <= |(frame_miscount & region_enable_p2);
      close_flagged_p2  <= |(frame_flagged & region_enable_p2);
    end
  end

  // ---------------------------------------------------------------------------
  // Framing pulse
  // ---------------------------------------------------------------------------
  // The discard vector is registered and reduced in the pulse cycle, which
  // keeps the wide OR off the path through the newest-ID tree. The enable
  // flush discards every frame without a flag, so an older-ID discard at the
  // same edge raises none either.
  reg [REGIONS-1:0] drop_p2;
  reg               replace_p2;
  reg               miscount_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_p2     <= {REGIONS{1'b0}};
      replace_p2  <= 1'b0;
      miscount_p2 <= 1'b0;
    end else begin
      drop_p2     <= frame_drop_p1 & {REGIONS{~csr_enable_set}};
      replace_p2  <= |frame_framing_error_p1;
      miscount_p2 <= |frame_miscount_error_p1;
    end
  end

  wire framing_discard = replace_p2 | (|drop_p2);

  assign in_error_framing = framing_discard | miscount_p2;

  // ---------------------------------------------------------------------------
  // Event flags
  // ---------------------------------------------------------------------------
  // A discard pulse reports the discards of the edge before it. The pulse in
  // the start cycle reports the accept edge itself, so it still counts for the
  // closing event and is merged into its descriptor in that cycle. A count
  // mismatch is a finding of its frame and counts only through the close.
  reg framing_seen;
  reg discard_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_seen <= 1'b0;
      discard_seen <= 1'b0;
    end else if (in_accept) begin
      framing_seen <= 1'b0;
      discard_seen <= 1'b0;
    end else if (in_event_start) begin
      discard_seen <= discard_seen | close_reject_p2;
    end else begin
      framing_seen <= framing_seen | framing_discard;
      discard_seen <= discard_seen | close_reject_p2;
    end
  end

  // ---------------------------------------------------------------------------
  // Event descriptor
  // ---------------------------------------------------------------------------
  // The back-end fields and the enable mask are sampled in the accept cycle,
  // before a commit that applies with the same edge.
  reg [JET_EVENT_ID_WIDTH-1:0] event_id;
  reg [    JET_BANK_WIDTH-1:0] event_bank;
  reg [    JET_FLAG_WIDTH-1:0] event_flags;
  reg [      JET_PT_WIDTH-1:0] event_seed_pt_min;
  reg [ JET_CONE_R2_WIDTH-1:0] event_cone_r2;
  reg [      JET_PT_WIDTH-1:0] event_ht_jet_pt_min;
  reg [     JET_ETA_WIDTH-1:0] event_ht_eta_max;
  reg [           REGIONS-1:0] event_region_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_id            <= {JET_EVENT_ID_WIDTH{1'b0}};
      event_bank          <= {JET_BANK_WIDTH{1'b0}};
      event_flags         <= {JET_FLAG_WIDTH{1'b0}};
      event_seed_pt_min   <= {JET_PT_WIDTH{1'b0}};
      event_cone_r2       <= {JET_CONE_R2_WIDTH{1'b0}};
      event_ht_jet_pt_min <= {JET_PT_WIDTH{1'b0}};
      event_ht_eta_max    <= {JET_ETA_WIDTH{1'b0}};
      event_region_enable <= {REGIONS{1'b0}};
    end else if (in_accept) begin
      event_id                          <= close_id_p2;
      event_bank                        <= in_fill_bank;
      event_flags[JET_FLAG_CAPACITY]    <= close_capacity_p2;
      event_flags[JET_FLAG_RANGE]       <= close_range_p2;
      event_flags[JET_FLAG_FRAMING]     <= close_miscount_p2 | framing_seen | framing_discard;
      event_flags[JET_FLAG_DISCARD]     <= discard_seen;
      event_flags[JET_FLAG_ORDER]       <= close_order_p2;
      event_flags[JET_FLAG_REGION_FLAG] <= close_flagged_p2;
      event_flags[JET_FLAG_SEED_LIMIT]  <= 1'b0;
      event_flags[JET_FLAG_SATURATE]    <= 1'b0;
      event_seed_pt_min                 <= csr_seed_pt_min;
      event_cone_r2                     <= csr_cone_r2;
      event_ht_jet_pt_min               <= csr_ht_jet_pt_min;
      event_ht_eta_max                  <= csr_ht_eta_max;
      event_region_enable               <= csr_region_enable;
    end else if (in_event_start) begin
      event_flags[JET_FLAG_FRAMING] <= event_flags[JET_FLAG_FRAMING] | framing_discard;
    end
  end

  wire [JET_FLAG_WIDTH-1:0] event_flags_now = event_flags
      | ({JET_FLAG_WIDTH{in_event_start & framing_discard}} & FRAMING_FLAG);

  assign in_event_descriptor[JET_DESC_ID_LSB+:JET_EVENT_ID_WIDTH] = event_id;
  assign in_event_descriptor[JET_DESC_BANK_LSB+:JET_BANK_WIDTH] = event_bank;
  assign in_event_descriptor[JET_DESC_FLAGS_LSB+:JET_FLAG_WIDTH] = event_flags_now;
  assign in_event_descriptor[JET_DESC_KEPT_LSB+:JET_KEPT_TOTAL_WIDTH]       = {JET_KEPT_TOTAL_WIDTH{1'b0}};
  assign in_event_descriptor[JET_DESC_SEED_PT_MIN_LSB+:JET_PT_WIDTH] = event_seed_pt_min;
  assign in_event_descriptor[JET_DESC_CONE_R2_LSB+:JET_CONE_R2_WIDTH] = event_cone_r2;
  assign in_event_descriptor[JET_DESC_HT_PT_MIN_LSB+:JET_PT_WIDTH] = event_ht_jet_pt_min;
  assign in_event_descriptor[JET_DESC_HT_ETA_MAX_LSB+:JET_ETA_WIDTH] = event_ht_eta_max;
  assign in_event_descriptor[JET_DESC_ENABLE_LSB+:REGIONS] = event_region_enable;

  // ---------------------------------------------------------------------------
  // Error pulses
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_error_capacity    <= 1'b0;
      in_error_range       <= 1'b0;
      in_error_order       <= 1'b0;
      in_error_region_flag <= 1'b0;
    end else begin
      in_error_capacity    <= |frame_capacity_error_p1;
      in_error_range       <= |frame_range_error_p1;
      in_error_order       <= |frame_order_error_p1;
      in_error_region_flag <= |frame_flag_error_p1;
    end
  end

  // ---------------------------------------------------------------------------
  // Store stage
  // ---------------------------------------------------------------------------
  generate
    for (link = 0; link < REGIONS; link = link + 1) begin : g_keep
      fu_jet_in_keep #(
          .REGIONS(REGIONS),
          .KEPT   (KEPT)
      ) u_keep (
          .clk                 (clk),
          .rst_n               (rst_n),
          .keep_p1             (frame_keep_p1[link]),
          .start_p1            (frame_start_p1[link]),
          .continue_p1         (frame_continue_p1[link]),
          .field_p1            (word_field_p1[link*FIELD_WIDTH+:FIELD_WIDTH]),
          .type_p1             (word_type_p1[link*JET_TYPE_WIDTH+:JET_TYPE_WIDTH]),
          .event_start         (in_event_start),
          .csr_type_mask       (csr_type_mask),
          .csr_candidate_pt_min(csr_candidate_pt_min),
          .csr_eta_offset      (csr_eta_offset[link*JET_ETA_WIDTH+:JET_ETA_WIDTH]),
          .csr_phi_offset      (csr_phi_offset[link*JET_PHI_WIDTH+:JET_PHI_WIDTH]),
          .keep_write          (in_store_write[link]),
          .keep_clear          (in_store_clear[link]),
          .keep_position       (in_store_position[link*JET_POSITION_WIDTH+:JET_POSITION_WIDTH]),
          .keep_data           (in_store_data[link*JET_STORE_WIDTH+:JET_STORE_WIDTH])
      );
    end
  endgenerate

endmodule
