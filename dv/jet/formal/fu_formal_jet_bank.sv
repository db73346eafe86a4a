// =============================================================================
// fu_formal_jet_bank.sv
// Formal harness for store bank ownership and kept counts
// =============================================================================

module fu_formal_jet_bank #(
    parameter REGIONS       = 2,
    parameter KEPT          = 2,
    parameter SPACING_PROOF = 0
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [REGIONS*64-1:0] region_tdata,
    input wire [   REGIONS-1:0] region_tvalid,
    input wire [   REGIONS-1:0] region_tlast,
    input wire                  csr_enable,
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

  localparam COUNT_WIDTH = JET_BANKS * JET_KEPT_COUNT_WIDTH;
  localparam MAP_WIDTH = JET_BANKS * JET_BANK_WIDTH;
  localparam CONFIG_WIDTH = JET_TYPES + 3 * JET_PT_WIDTH + JET_CONE_R2_WIDTH + JET_ETA_WIDTH
                          + REGIONS + JET_REGION_FLAGS_WIDTH
                          + REGIONS * (JET_ETA_WIDTH + JET_PHI_WIDTH);
  localparam AGE_WIDTH = 8;
  localparam [AGE_WIDTH-1:0] AGE_ONE = 1;
  // A bank is owned from the accept edge in C + 3 through cycle C + 146,
  // when the clustering of its event ends.
  localparam [AGE_WIDTH-1:0] OWNED_LAST = JET_CLUSTER_DONE_OFFSET - JET_ACCEPT_OFFSET;
  localparam [JET_BANK_WIDTH-1:0] BANK_ONE = 1;
  localparam [AGE_WIDTH-1:0] SPACING = JET_EVENT_INTERVAL;

  // ---------------------------------------------------------------------------
  // Units under proof
  // ---------------------------------------------------------------------------
  reg                                   enable_q;
  wire                                  csr_enable_set = csr_enable & ~enable_q;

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

  // The stores have no reader here. No property depends on the stored words,
  // so the RAM read ports are tied off and the arrays drop out.
  genvar region;
  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_store
      wire [JET_STORE_WIDTH-1:0] store_seed_data;
      wire [JET_STORE_WIDTH-1:0] store_cluster_data;
      wire [    COUNT_WIDTH-1:0] store_count;

      fu_jet_store #(
          .KEPT(KEPT)
      ) u_store (
          .clk                  (clk),
          .rst_n                (rst_n),
          .in_store_write       (in_store_write[region]),
          .in_store_clear       (in_store_clear[region]),
          .in_store_position    (in_store_position[region*JET_POSITION_WIDTH+:JET_POSITION_WIDTH]),
          .in_store_data        (in_store_data[region*JET_STORE_WIDTH+:JET_STORE_WIDTH]),
          .in_fill_bank         (in_fill_bank),
          .in_accept            (in_accept),
          .seed_read_enable     (1'b0),
          .seed_read_bank       ({JET_BANK_WIDTH{1'b0}}),
          .seed_read_position   ({JET_POSITION_WIDTH{1'b0}}),
          .cluster_read_enable  (1'b0),
          .cluster_read_bank    ({JET_BANK_WIDTH{1'b0}}),
          .cluster_read_position({JET_POSITION_WIDTH{1'b0}}),
          .store_seed_data      (store_seed_data),
          .store_cluster_data   (store_cluster_data),
          .store_count          (store_count)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Register file outputs
  // ---------------------------------------------------------------------------
  // ENABLE is clear in reset and its set strobe marks the first cycle with
  // ENABLE high, as fu_jet_csr drives them. The active configuration may
  // change with the edge ending an accept cycle, or ending any cycle X with
  // ENABLE clear in X - 3 to X. That includes every commit that the
  // datasheet allows, the idle ones without their in-flight condition.
  wire [CONFIG_WIDTH-1:0] active_config = {
    csr_phi_offset,
    csr_eta_offset,
    csr_region_flag_mask,
    csr_region_enable,
    csr_ht_eta_max,
    csr_ht_jet_pt_min,
    csr_cone_r2,
    csr_seed_pt_min,
    csr_candidate_pt_min,
    csr_type_mask
  };

  reg [2:0] enable_history;
  reg live_q;
  reg boundary_q;
  reg [CONFIG_WIDTH-1:0] config_q;
  reg [REGIONS-1:0] region_enable_p1;
  reg [REGIONS-1:0] region_enable_p2;
  reg [REGIONS-1:0] region_enable_p3;

  wire boundary = in_accept | (~csr_enable & (enable_history == 3'b000));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q       <= 1'b0;
      enable_history <= 3'b000;
      live_q         <= 1'b0;
      boundary_q     <= 1'b0;
    end else begin
      enable_q       <= csr_enable;
      enable_history <= {enable_history[1:0], csr_enable};
      live_q         <= 1'b1;
      boundary_q     <= boundary;
    end
  end

  always @(posedge clk) begin
    config_q         <= active_config;
    region_enable_p1 <= csr_region_enable;
    region_enable_p2 <= region_enable_p1;
    region_enable_p3 <= region_enable_p2;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!csr_enable);
    end
    if (!first_cycle && rst_n && live_q && !boundary_q) begin
      assume (active_config == config_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  // The bank filled by an accepted event is owned from its accept edge in
  // C + 3 through cycle C + 146, the end of its clustering, with the event's
  // region enable mask, REGION_ENABLE of the accept cycle. The model keeps
  // the last three accepts as the time since the newest and the gaps between
  // them, with their banks and masks. An event four accepts back owns
  // nothing, because a_oldest_released shows that the oldest of the three
  // is released before its bank is filled again.
  localparam HISTORY = 3;
  localparam [AGE_WIDTH-1:0] AGE_RELEASED = OWNED_LAST + 1;
  localparam SUM_WIDTH = AGE_WIDTH + 2;

  reg [AGE_WIDTH-1:0] accept_gap[1:HISTORY];
  reg [JET_BANK_WIDTH-1:0] accept_bank[1:HISTORY];
  reg [REGIONS-1:0] accept_mask[1:HISTORY];
  reg [1:0] accepts;
  reg [SUM_WIDTH-1:0] accept_age[1:HISTORY];
  reg [HISTORY:1] accept_owned;
  reg [JET_BANKS-1:0] owned;
  reg [JET_BANKS-1:0] owned_q;
  reg [REGIONS-1:0] owned_mask[0:JET_BANKS-1];
  reg accept_q;
  reg carry_cycle_q;

  integer back;
  integer bank;

  always @(*) begin
    accept_age[1] = {2'b00, accept_gap[1]};
    for (back = 2; back <= HISTORY; back = back + 1) begin
      accept_age[back] = accept_age[back-1] + {2'b00, accept_gap[back]};
    end
    for (back = 1; back <= HISTORY; back = back + 1) begin
      accept_owned[back] = (accepts >= back) && (accept_age[back] <= OWNED_LAST);
    end
    for (bank = 0; bank < JET_BANKS; bank = bank + 1) begin
      owned[bank]      = 1'b0;
      owned_mask[bank] = {REGIONS{1'b0}};
      for (back = 1; back <= HISTORY; back = back + 1) begin
        if (accept_owned[back] && accept_bank[back] == bank) begin
          owned[bank]      = 1'b1;
          owned_mask[bank] = accept_mask[back];
        end
      end
    end
  end

  // Gaps saturate once they alone release a bank
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepts       <= 2'd0;
      owned_q       <= {JET_BANKS{1'b0}};
      accept_q      <= 1'b0;
      carry_cycle_q <= 1'b0;
      for (back = 1; back <= HISTORY; back = back + 1) begin
        accept_gap[back] <= AGE_RELEASED;
      end
    end else begin
      if (in_accept) begin
        accept_gap[1] <= AGE_ONE;
        for (back = 2; back <= HISTORY; back = back + 1) begin
          accept_gap[back] <= accept_gap[back-1];
        end
        if (accepts != 2'd3) begin
          accepts <= accepts + 2'd1;
        end
      end else if (accept_gap[1] != AGE_RELEASED) begin
        accept_gap[1] <= accept_gap[1] + AGE_ONE;
      end
      owned_q       <= owned;
      accept_q      <= in_accept;
      carry_cycle_q <= accept_q;
    end
  end

  always @(posedge clk) begin
    if (in_accept) begin
      accept_bank[1] <= in_fill_bank;
      accept_mask[1] <= csr_region_enable;
      for (back = 2; back <= HISTORY; back = back + 1) begin
        accept_bank[back] <= accept_bank[back-1];
        accept_mask[back] <= accept_mask[back-1];
      end
    end
  end

  wire [JET_BANK_WIDTH-1:0] event_bank = in_fill_bank - BANK_ONE;
  wire [REGIONS-1:0] event_mask = owned_mask[event_bank];
  wire [JET_BANK_WIDTH-1:0] new_fill_bank = in_fill_bank + BANK_ONE;

  // ---------------------------------------------------------------------------
  // Frames at the store stage
  // ---------------------------------------------------------------------------
  // A region's frame is live when its header reached the store stage after
  // the last accept edge, or when it was open or pending across that edge,
  // which the datasheet lets it keep. Only live frames may count in the
  // fill bank.
  reg [REGIONS-1:0] span;
  reg [REGIONS-1:0] live;

  genvar link;
  generate
    for (link = 0; link < REGIONS; link = link + 1) begin : g_live
      wire start_p2 = u_in.g_keep[link].u_keep.start_p2;
      wire start_p3 = u_in.g_keep[link].u_keep.start_p3;
      wire frame_exists = u_in.frame_open[link] | u_in.frame_pending[link];

      always @(posedge clk) begin
        if (in_accept) begin
          span[link] <= frame_exists;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live[link] <= 1'b0;
        end else if (in_accept) begin
          live[link] <= 1'b0;
        end else if (accept_q) begin
          live[link] <= span[link] | start_p3;
        end else if (start_p3) begin
          live[link] <= 1'b1;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Properties of the event
  // ---------------------------------------------------------------------------
  wire [JET_BANK_WIDTH-1:0] descriptor_bank = in_event_descriptor[JET_DESC_BANK_LSB+:JET_BANK_WIDTH];
  wire [REGIONS-1:0] descriptor_enable = in_event_descriptor[JET_DESC_ENABLE_LSB+:REGIONS];

  // The ownership proof takes the spacing of accepted closes as given, and
  // the spacing proof (SPACING_PROOF = 1) shows it on its own.
  wire spaced = !in_accept || accepts == 2'd0 || accept_gap[1] >= SPACING;

  always @(*) begin
    if (!first_cycle && rst_n && SPACING_PROOF != 0) begin
      a_accept_spacing : assert (spaced);
      a_spacing_counter :
      assert (accepts == 2'd0 || u_in.since_count == (accept_gap[1] >= SPACING ? SPACING[5:0]
          : accept_gap[1][5:0]));
    end
    if (!first_cycle && rst_n && SPACING_PROOF == 0) begin
      assume (spaced);
      a_gap_history :
      assert ((accepts < 2'd2 || accept_gap[2] >= SPACING)
          && (accepts < 2'd3 || accept_gap[3] >= SPACING));
      a_fill_not_owned : assert (!owned[in_fill_bank]);
      a_fill_last_accept : assert (accepts == 2'd0 || accept_bank[1] == event_bank);
      a_oldest_released : assert (!in_accept || !owned[new_fill_bank]);
      a_start_after_accept : assert (in_event_start == accept_q);
      a_descriptor_bank :
      assert (!in_event_start || (descriptor_bank == event_bank && descriptor_enable == event_mask));
      a_close_mask : assert (!in_accept || csr_region_enable == region_enable_p3);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties of every region
  // ---------------------------------------------------------------------------
  generate
    for (link = 0; link < REGIONS; link = link + 1) begin : g_region
      wire [COUNT_WIDTH-1:0] count = g_store[link].store_count;
      wire [MAP_WIDTH-1:0] map = g_store[link].u_store.store_map;
      wire [JET_BANK_WIDTH-1:0] write_physical = g_store[link].u_store.write_physical;
      wire [JET_KEPT_COUNT_WIDTH-1:0] kept_count = u_in.g_keep[link].u_keep.kept_count;
      wire write = in_store_write[link];
      wire [JET_KEPT_COUNT_WIDTH-1:0] fill_count =
          count[in_fill_bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH];
      wire [JET_KEPT_COUNT_WIDTH-1:0] event_count =
          count[event_bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH];

      reg [COUNT_WIDTH-1:0] count_q;
      reg [MAP_WIDTH-1:0] map_q;
      reg write_q;
      reg [JET_BANK_WIDTH-1:0] write_physical_q;
      reg [JET_BANK_WIDTH-1:0] write_bank_q;

      always @(posedge clk) begin
        count_q          <= count;
        map_q            <= map;
        write_q          <= write;
        write_physical_q <= write_physical;
        write_bank_q     <= in_fill_bank;
      end

      // The fill bank counts the live frame only, and the new fill bank
      // counts nothing in the cycle after the accept.
      always @(*) begin
        if (!first_cycle && rst_n && SPACING_PROOF == 0) begin
          a_fill_count_live :
          assert (accept_q || fill_count == (live[link] ? kept_count : {JET_KEPT_COUNT_WIDTH{1'b0}}));
          a_new_fill_empty : assert (!accept_q || fill_count == {JET_KEPT_COUNT_WIDTH{1'b0}});
          a_event_count : assert (!(accept_q && event_mask[link]) || event_count == kept_count);
          a_write_live : assert (!write || accept_q || live[link]);
          a_frame_live :
          assert (!(g_live[link].frame_exists && !g_live[link].start_p2 && !g_live[link].start_p3
              && !accept_q) || live[link]);
          a_write_lands :
          assert (!(live_q && write_q)
              || write_physical_q == map[write_bank_q*JET_BANK_WIDTH+:JET_BANK_WIDTH]);
          a_map_permutation :
          assert (((4'b0001 << map[1:0]) | (4'b0001 << map[3:2]) | (4'b0001 << map[5:4])
              | (4'b0001 << map[7:6])) == 4'b1111);
        end
      end

      genvar owned_bank;
      for (owned_bank = 0; owned_bank < JET_BANKS; owned_bank = owned_bank + 1) begin : g_bank
        localparam [JET_BANK_WIDTH-1:0] BANK_INDEX = owned_bank;

        wire enabled = owned_mask[owned_bank][link];
        wire [JET_BANK_WIDTH-1:0] physical = map[owned_bank*JET_BANK_WIDTH+:JET_BANK_WIDTH];
        wire [JET_BANK_WIDTH-1:0] physical_q = map_q[owned_bank*JET_BANK_WIDTH+:JET_BANK_WIDTH];
        wire [JET_KEPT_COUNT_WIDTH-1:0] bank_count =
            count[owned_bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH];
        wire [JET_KEPT_COUNT_WIDTH-1:0] bank_count_q =
            count_q[owned_bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH];
        wire write_owned = write & owned[owned_bank] & (write_physical == physical);

        always @(*) begin
          if (!first_cycle && rst_n && SPACING_PROOF == 0) begin
            // No write reaches an owned bank of an enabled region. A carried
            // write of a disabled region reaches the closing event's bank in
            // C + 4 only, and the map moves that bank away with the same edge.
            a_no_write_owned : assert (!(write_owned && enabled));
            a_carry_write_only : assert (!write_owned || (accept_q && BANK_INDEX == event_bank));
          end
          if (!first_cycle && rst_n && SPACING_PROOF == 0 && owned_q[owned_bank]) begin
            // The kept counts of an owned bank hold, and so does its place
            // in the RAM for an enabled region and, from C + 5, for every
            // region
            a_owned_count_holds : assert (bank_count == bank_count_q);
            a_owned_map_holds :
            assert (physical == physical_q
                || (!enabled && carry_cycle_q && BANK_INDEX == event_bank));
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  wire [REGIONS-1:0] carry;
  wire [REGIONS-1:0] write_now = in_store_write;

  generate
    for (link = 0; link < REGIONS; link = link + 1) begin : g_cover
      assign carry[link] = g_store[link].u_store.store_carry;
    end
  endgenerate

  always @(*) begin
    if (!first_cycle && rst_n) begin
      c_carry : cover (carry != 0);
      c_carry_with_write : cover ((carry & write_now) != 0);
      c_carry_enabled : cover (accept_q && (carry & csr_region_enable) != 0);
      c_disabled_region :
      cover (in_accept && csr_region_enable != {REGIONS{1'b1}} && accepts == 2'd0);
      c_write_after_accept : cover (accept_q && write_now != 0);
      c_second_accept : cover (in_accept && accepts == 2'd1);
      c_write_while_owned : cover (owned != 0 && write_now != 0 && !accept_q);
    end
  end

endmodule
