// =============================================================================
// fu_jet_seed.v
// Global candidate order and seed choice
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_seed #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire clk,
    input wire rst_n,

    input wire                      in_event_start,
    input wire [JET_DESC_WIDTH-1:0] in_event_descriptor,

    // The type field of the store words plays no part in the seeds
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [STORE_BUS_WIDTH-1:0] store_seed_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [COUNT_BUS_WIDTH-1:0] store_count,

    output wire [           REGIONS-1:0] seed_read_enable,
    output wire [    JET_BANK_WIDTH-1:0] seed_read_bank,
    output wire [POSITION_BUS_WIDTH-1:0] seed_read_position,

    output reg                            seed_done,
    output reg [      JET_DESC_WIDTH-1:0] seed_descriptor,
    output reg [JET_SEED_INDEX_WIDTH-1:0] seed_count,
    output reg [      SEED_ETA_WIDTH-1:0] seed_eta,
    output reg [      SEED_PHI_WIDTH-1:0] seed_phi
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STORE_BUS_WIDTH = REGIONS * JET_STORE_WIDTH;
  localparam COUNT_WIDTH = JET_BANKS * JET_KEPT_COUNT_WIDTH;
  localparam COUNT_BUS_WIDTH = REGIONS * COUNT_WIDTH;
  localparam POSITION_BUS_WIDTH = REGIONS * JET_POSITION_WIDTH;
  localparam SEED_ETA_WIDTH = JET_SEEDS * JET_ETA_WIDTH;
  localparam SEED_PHI_WIDTH = JET_SEEDS * JET_PHI_WIDTH;

  // The slots past the ten seeds hold one more undecided candidate
  localparam SLOT_COUNT = JET_SEEDS + 1;

  // Candidates move through the tree as store words without their type
  localparam CANDIDATE_WIDTH = JET_STORE_TYPE_LSB;
  localparam CANDIDATE_BUS_WIDTH = REGIONS * CANDIDATE_WIDTH;
  localparam LEVELS = $clog2(REGIONS);

  // Phases count cycles after in_event_start. The tree has a head register
  // on REGISTERED_LEVELS of its levels, so a read in READ_PHASE gives the
  // first candidate at the root in FIRST_CANDIDATE_PHASE, candidate i comes
  // i phases later, and its seed decision two phases after that.
  // FIRST_CANDIDATE_PHASE is the first phase whose edge may write the seed
  // slots, because the next event can start 63 cycles after this one and its
  // slot writes must come after the outputs have taken this event's slots.
  localparam PHASE_WIDTH = 6;
  localparam REGISTERED_LEVELS = (LEVELS + 1) / 2;
  localparam DONE_PHASE = JET_SEED_DONE_OFFSET - JET_EVENT_START_OFFSET;
  localparam integer FIRST_CANDIDATE_PHASE = DONE_PHASE - JET_EVENT_INTERVAL;
  localparam integer READ_PHASE = FIRST_CANDIDATE_PHASE - 1 - REGISTERED_LEVELS;
  localparam LAST_DECISION_PHASE = FIRST_CANDIDATE_PHASE + JET_SEED_EXAMINE + JET_CONE_LATENCY;
  localparam RESULT_PHASE = JET_EVENT_INTERVAL - 1;
  localparam integer DONE_WAIT = DONE_PHASE - 1 - RESULT_PHASE;
  localparam DONE_WAIT_WIDTH = 4;
  localparam INDEX_WIDTH = 6;

  localparam [PHASE_WIDTH-1:0] PHASE_ONE = 1;
  localparam [PHASE_WIDTH-1:0] READ_PHASE_VALUE = READ_PHASE[PHASE_WIDTH-1:0];
  localparam [PHASE_WIDTH-1:0] FIRST_CANDIDATE_PHASE_VALUE = FIRST_CANDIDATE_PHASE[PHASE_WIDTH-1:0];
  localparam [PHASE_WIDTH-1:0] RESULT_PHASE_VALUE = RESULT_PHASE;
  localparam [DONE_WAIT_WIDTH-1:0] DONE_WAIT_VALUE = DONE_WAIT[DONE_WAIT_WIDTH-1:0];
  localparam [DONE_WAIT_WIDTH-1:0] DONE_WAIT_LAST = 1;
  localparam [INDEX_WIDTH-1:0] EXAMINE_LIMIT = JET_SEED_EXAMINE;
  localparam [JET_SEED_INDEX_WIDTH-1:0] SEED_LIMIT_COUNT = JET_SEEDS;
  localparam [JET_SEED_INDEX_WIDTH-1:0] SEED_ONE = 1;
  localparam [JET_KEPT_COUNT_WIDTH-1:0] KEPT_COUNT_ONE = 1;

  generate
    if (READ_PHASE < 1 || LAST_DECISION_PHASE >= RESULT_PHASE || DONE_WAIT < 1
        || DONE_WAIT >= (1 << DONE_WAIT_WIDTH) || RESULT_PHASE >= (1 << PHASE_WIDTH)
        || JET_STORE_PT_LSB != 0) begin : g_schedule_check
      fu_jet_seed_schedule_does_not_fit u_schedule_check ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Event phase
  // ---------------------------------------------------------------------------
  reg merge_running_q;
  reg [PHASE_WIDTH-1:0] merge_phase_q;
  reg start_follow_q;
  reg [DONE_WAIT_WIDTH-1:0] done_wait_q;

  wire result_capture = merge_running_q & (merge_phase_q == RESULT_PHASE_VALUE);
  wire output_load = done_wait_q == DONE_WAIT_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_running_q <= 1'b0;
      merge_phase_q   <= {PHASE_WIDTH{1'b0}};
      start_follow_q  <= 1'b0;
    end else begin
      start_follow_q <= in_event_start;
      if (in_event_start) begin
        merge_running_q <= 1'b1;
        merge_phase_q   <= PHASE_ONE;
      end else if (merge_running_q) begin
        merge_running_q <= ~result_capture;
        merge_phase_q   <= merge_phase_q + PHASE_ONE;
      end
    end
  end

  // The results are set aside before the next event can start, and the
  // outputs take them DONE_WAIT cycles later, so the outputs of the previous
  // event hold until then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wait_q <= {DONE_WAIT_WIDTH{1'b0}};
      seed_done   <= 1'b0;
    end else begin
      seed_done <= output_load;
      if (result_capture) begin
        done_wait_q <= DONE_WAIT_VALUE;
      end else if (done_wait_q != {DONE_WAIT_WIDTH{1'b0}}) begin
        done_wait_q <= done_wait_q - DONE_WAIT_LAST;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event descriptor
  // ---------------------------------------------------------------------------
  // The descriptor holds from in_event_start to the next one, which comes
  // after RESULT_PHASE, so the event's fields are taken from the port and
  // only set aside with the results.
  wire [JET_BANK_WIDTH-1:0] event_bank = in_event_descriptor[JET_DESC_BANK_LSB+:JET_BANK_WIDTH];
  wire [REGIONS-1:0] event_enable = in_event_descriptor[JET_DESC_ENABLE_LSB+:REGIONS];
  wire [       JET_PT_WIDTH-1:0] event_seed_pt_min = in_event_descriptor[JET_DESC_SEED_PT_MIN_LSB+:JET_PT_WIDTH];
  wire [  JET_CONE_R2_WIDTH-1:0] event_cone_r2 = in_event_descriptor[JET_DESC_CONE_R2_LSB+:JET_CONE_R2_WIDTH];

  // ---------------------------------------------------------------------------
  // Region leaves
  // ---------------------------------------------------------------------------
  // A leaf's head is the store's read data, which holds while no new read is
  // made. The leaf reads its next position in the cycle its head is popped,
  // so the next candidate is there one cycle later. A leaf whose positions
  // are all read and popped stands at the end of its stream. The event's
  // kept counts are final from in_event_start and its bank is not cleared
  // before three more events have been accepted, so the counts are read
  // from the stores throughout. Outside the event window every leaf stands
  // at the end of its stream.
  wire [REGIONS-1:0] leaf_valid;
  wire [REGIONS-1:0] leaf_real;
  wire [CANDIDATE_BUS_WIDTH-1:0] leaf_candidate;
  wire [REGIONS-1:0] leaf_pop;
  wire [REGIONS*JET_KEPT_COUNT_WIDTH-1:0] event_counts;

  wire read_open = merge_running_q & (merge_phase_q >= READ_PHASE_VALUE);

  assign seed_read_bank = event_bank;

  genvar region;
  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_leaf
      wire [COUNT_WIDTH-1:0] region_counts = store_count[region*COUNT_WIDTH+:COUNT_WIDTH];
      wire [JET_KEPT_COUNT_WIDTH-1:0] leaf_count =
          event_enable[region] ? region_counts[event_bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH]
                               : {JET_KEPT_COUNT_WIDTH{1'b0}};

      reg [JET_KEPT_COUNT_WIDTH-1:0] leaf_position_q;
      reg leaf_real_q;

      wire leaf_more = merge_running_q & (leaf_position_q != leaf_count);
      wire leaf_read = read_open & leaf_more & (~leaf_real_q | leaf_pop[region]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          leaf_position_q <= {JET_KEPT_COUNT_WIDTH{1'b0}};
          leaf_real_q     <= 1'b0;
        end else if (in_event_start) begin
          leaf_position_q <= {JET_KEPT_COUNT_WIDTH{1'b0}};
          leaf_real_q     <= 1'b0;
        end else begin
          if (leaf_read) begin
            leaf_position_q <= leaf_position_q + KEPT_COUNT_ONE;
          end
          leaf_real_q <= leaf_read | (leaf_real_q & ~leaf_pop[region]);
        end
      end

      assign event_counts[region*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH] = leaf_count;
      assign leaf_valid[region] = leaf_real_q | ~leaf_more;
      assign leaf_real[region] = leaf_real_q;
      assign leaf_candidate[region*CANDIDATE_WIDTH+:CANDIDATE_WIDTH] =
          store_seed_data[region*JET_STORE_WIDTH+:CANDIDATE_WIDTH];
      assign seed_read_enable[region] = leaf_read;
      assign seed_read_position[region*JET_POSITION_WIDTH+:JET_POSITION_WIDTH] =
          leaf_position_q[JET_POSITION_WIDTH-1:0];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Kept total
  // ---------------------------------------------------------------------------
  reg     [JET_KEPT_TOTAL_WIDTH-1:0] kept_total;
  reg     [JET_KEPT_TOTAL_WIDTH-1:0] kept_total_q;
  integer                            count_index;

  always @(*) begin
    kept_total = {JET_KEPT_TOTAL_WIDTH{1'b0}};
    for (count_index = 0; count_index < REGIONS; count_index = count_index + 1) begin
      kept_total = kept_total + {
        {(JET_KEPT_TOTAL_WIDTH - JET_KEPT_COUNT_WIDTH) {1'b0}},
        event_counts[count_index*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH]
      };
    end
  end

  always @(posedge clk) begin
    if (start_follow_q) begin
      kept_total_q <= kept_total;
    end
  end

  // ---------------------------------------------------------------------------
  // Merge tree
  // ---------------------------------------------------------------------------
  wire                       root_pop;
  wire                       root_valid;
  wire                       root_real;
  wire [CANDIDATE_WIDTH-1:0] root_candidate;

  fu_jet_seed_tree #(
      .LEAVES         (REGIONS),
      .CANDIDATE_WIDTH(CANDIDATE_WIDTH),
      .KEY_WIDTH      (JET_PT_WIDTH)
  ) u_tree (
      .clk           (clk),
      .rst_n         (rst_n),
      .tree_clear    (in_event_start),
      .leaf_valid    (leaf_valid),
      .leaf_real     (leaf_real),
      .leaf_candidate(leaf_candidate),
      .leaf_pop      (leaf_pop),
      .root_pop      (root_pop),
      .root_valid    (root_valid),
      .root_real     (root_real),
      .root_candidate(root_candidate)
  );

  // ---------------------------------------------------------------------------
  // Examination
  // ---------------------------------------------------------------------------
  // The root is taken every cycle from FIRST_CANDIDATE_PHASE until candidate
  // SEED_EXAMINE, the first one that is not examined, has been seen. A tree
  // of empty regions is ready sooner, but its end marker waits for that
  // phase too. Examination stops for good at the first examined candidate
  // below SEED_PT_MIN.
  reg [INDEX_WIDTH-1:0] stream_index_q;
  reg stream_stopped_q;

  wire [JET_PT_WIDTH-1:0] root_pt = root_candidate[JET_STORE_PT_LSB+:JET_PT_WIDTH];
  wire [JET_ETA_WIDTH-1:0] root_eta = root_candidate[JET_STORE_ETA_LSB+:JET_ETA_WIDTH];
  wire [JET_PHI_WIDTH-1:0] root_phi = root_candidate[JET_STORE_PHI_LSB+:JET_PHI_WIDTH];

  wire stream_window = merge_running_q & (merge_phase_q >= FIRST_CANDIDATE_PHASE_VALUE);
  wire stream_open = stream_window & (stream_index_q <= EXAMINE_LIMIT);
  wire stream_take = root_valid & stream_open;
  wire stream_examined = stream_take & root_real & (stream_index_q < EXAMINE_LIMIT)
                       & ~stream_stopped_q;
  wire stream_below = root_pt < event_seed_pt_min;
  wire qualify_e0 = stream_examined & ~stream_below;
  wire limit_e0 = stream_take & root_real & (stream_index_q == EXAMINE_LIMIT)
                & ~stream_stopped_q & ~stream_below;

  assign root_pop = stream_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_index_q   <= {INDEX_WIDTH{1'b0}};
      stream_stopped_q <= 1'b0;
    end else if (in_event_start) begin
      stream_index_q   <= {INDEX_WIDTH{1'b0}};
      stream_stopped_q <= 1'b0;
    end else if (stream_take) begin
      stream_index_q   <= stream_index_q + 1'b1;
      stream_stopped_q <= stream_stopped_q | (stream_examined & stream_below);
    end
  end

  // ---------------------------------------------------------------------------
  // Seed rule pipeline
  // ---------------------------------------------------------------------------
  // A candidate enters the cone tests when the root yields it (e0) and is
  // decided two cycles later (e2), so the two candidates ahead of it are
  // still undecided when it enters. The slots past the seeds made so far
  // hold them: slot n the one in e2 and slot n + 1 the one in e1, n being
  // the seed count. Cone unit s always tests against slot s, and a decision
  // only moves n. With nine seeds made, a seed among those two fills the
  // last seed slot, so the spare slot that then holds the second one needs
  // no cone unit.
  reg  [    JET_SEED_INDEX_WIDTH-1:0] seed_total_q;
  reg  [SLOT_COUNT*JET_ETA_WIDTH-1:0] slot_eta_q;
  reg  [SLOT_COUNT*JET_PHI_WIDTH-1:0] slot_phi_q;

  reg                                 qualify_e1;
  reg                                 limit_e1;
  reg  [    JET_SEED_INDEX_WIDTH-1:0] seed_total_e1;
  reg                                 qualify_e2;
  reg                                 limit_e2;
  reg  [    JET_SEED_INDEX_WIDTH-1:0] seed_total_e2;

  // Seed made one and two cycles back
  reg                                 made_e3;
  reg                                 made_e4;

  wire [               JET_SEEDS-1:0] inside_e2;

  genvar slot;
  generate
    for (slot = 0; slot < JET_SEEDS; slot = slot + 1) begin : g_cone
      fu_jet_cone u_cone (
          .clk               (clk),
          .cone_candidate_eta(root_eta),
          .cone_candidate_phi(root_phi),
          .cone_seed_eta     (slot_eta_q[slot*JET_ETA_WIDTH+:JET_ETA_WIDTH]),
          .cone_seed_phi     (slot_phi_q[slot*JET_PHI_WIDTH+:JET_PHI_WIDTH]),
          .cone_r2           (event_cone_r2),
          .cone_inside       (inside_e2[slot])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Seed decision
  // ---------------------------------------------------------------------------
  wire [JET_SEEDS-1:0] seeds_before_e2;
  wire [JET_SEEDS-1:0] ahead_two_e2;
  wire [JET_SEEDS-1:0] ahead_one_e2;

  generate
    for (slot = 0; slot < JET_SEEDS; slot = slot + 1) begin : g_decode
      localparam [JET_SEED_INDEX_WIDTH-1:0] SLOT = slot;

      assign seeds_before_e2[slot] = SLOT < seed_total_e2;
      assign ahead_two_e2[slot]    = SLOT == seed_total_e2;
      assign ahead_one_e2[slot]    = SLOT == seed_total_e2 + SEED_ONE;
    end
  endgenerate

  wire covered_e2 = (|(inside_e2 & seeds_before_e2)) | (made_e4 & (|(inside_e2 & ahead_two_e2)))
                  | (made_e3 & (|(inside_e2 & ahead_one_e2)));
  wire room_e2 = seed_total_q < SEED_LIMIT_COUNT;
  wire seed_make = qualify_e2 & room_e2 & ~covered_e2;

  reg limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qualify_e1    <= 1'b0;
      limit_e1      <= 1'b0;
      seed_total_e1 <= {JET_SEED_INDEX_WIDTH{1'b0}};
      qualify_e2    <= 1'b0;
      limit_e2      <= 1'b0;
      seed_total_e2 <= {JET_SEED_INDEX_WIDTH{1'b0}};
      made_e3       <= 1'b0;
      made_e4       <= 1'b0;
      seed_total_q  <= {JET_SEED_INDEX_WIDTH{1'b0}};
      limit_q       <= 1'b0;
    end else if (in_event_start) begin
      qualify_e1    <= 1'b0;
      limit_e1      <= 1'b0;
      seed_total_e1 <= {JET_SEED_INDEX_WIDTH{1'b0}};
      qualify_e2    <= 1'b0;
      limit_e2      <= 1'b0;
      seed_total_e2 <= {JET_SEED_INDEX_WIDTH{1'b0}};
      made_e3       <= 1'b0;
      made_e4       <= 1'b0;
      seed_total_q  <= {JET_SEED_INDEX_WIDTH{1'b0}};
      limit_q       <= 1'b0;
    end else begin
      qualify_e1    <= qualify_e0;
      limit_e1      <= limit_e0;
      seed_total_e1 <= seed_total_q;
      qualify_e2    <= qualify_e1;
      limit_e2      <= limit_e1;
      seed_total_e2 <= seed_total_e1;
      made_e3       <= seed_make;
      made_e4       <= made_e3;
      if (seed_make) begin
        seed_total_q <= seed_total_q + SEED_ONE;
      end
      if (limit_e2 & room_e2) begin
        limit_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Seed slots
  // ---------------------------------------------------------------------------
  // With the count n' after this cycle's decision, slot n' takes the e1
  // candidate from slot n' + 1 unless a seed was just made, in which case it
  // holds it already, and slot n' + 1 takes the root candidate. Slots below
  // n' are never written, and neither is any slot once n' is ten.
  wire slot_shift = stream_window;
  wire [JET_SEED_INDEX_WIDTH-1:0] seed_total_next = seed_make ? seed_total_q + SEED_ONE : seed_total_q;

  generate
    for (slot = 0; slot < SLOT_COUNT; slot = slot + 1) begin : g_slot
      localparam [JET_SEED_INDEX_WIDTH-1:0] SLOT = slot;

      wire slot_take_root = slot_shift & (seed_total_next + SEED_ONE == SLOT);
      wire slot_take_next = slot_shift & ~seed_make & (seed_total_next == SLOT);

      if (slot + 1 < SLOT_COUNT) begin : g_shift
        always @(posedge clk) begin
          if (slot_take_root) begin
            slot_eta_q[slot*JET_ETA_WIDTH+:JET_ETA_WIDTH] <= root_eta;
            slot_phi_q[slot*JET_PHI_WIDTH+:JET_PHI_WIDTH] <= root_phi;
          end else if (slot_take_next) begin
            slot_eta_q[slot*JET_ETA_WIDTH+:JET_ETA_WIDTH] <=
                slot_eta_q[(slot+1)*JET_ETA_WIDTH+:JET_ETA_WIDTH];
            slot_phi_q[slot*JET_PHI_WIDTH+:JET_PHI_WIDTH] <=
                slot_phi_q[(slot+1)*JET_PHI_WIDTH+:JET_PHI_WIDTH];
          end
        end
      end else begin : g_last
        // The spare slot has no slot above it to take from
        /* verilator lint_off UNUSEDSIGNAL */
        wire last_take_next = slot_take_next;
        /* verilator lint_on UNUSEDSIGNAL */

        always @(posedge clk) begin
          if (slot_take_root) begin
            slot_eta_q[slot*JET_ETA_WIDTH+:JET_ETA_WIDTH] <= root_eta;
            slot_phi_q[slot*JET_PHI_WIDTH+:JET_PHI_WIDTH] <= root_phi;
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Results and outputs
  // ---------------------------------------------------------------------------
  // The next event may start from RESULT_PHASE + 1 on and clears the working
  // registers, so the count, the flag and the descriptor are set aside at
  // RESULT_PHASE. The slots are first written again at the edge ending
  // FIRST_CANDIDATE_PHASE of the next event, after the outputs take them.
  reg [      JET_DESC_WIDTH-1:0] result_descriptor_next;
  reg [      JET_DESC_WIDTH-1:0] result_descriptor_q;
  reg [JET_SEED_INDEX_WIDTH-1:0] result_count_q;

  always @(*) begin
    result_descriptor_next = in_event_descriptor;
    result_descriptor_next[JET_DESC_KEPT_LSB+:JET_KEPT_TOTAL_WIDTH] = kept_total_q;
    result_descriptor_next[JET_DESC_FLAGS_LSB+JET_FLAG_SEED_LIMIT] =
        in_event_descriptor[JET_DESC_FLAGS_LSB+JET_FLAG_SEED_LIMIT] | limit_q;
  end

  always @(posedge clk) begin
    if (result_capture) begin
      result_descriptor_q <= result_descriptor_next;
      result_count_q      <= seed_total_q;
    end
  end

  always @(posedge clk) begin
    if (output_load) begin
      seed_descriptor <= result_descriptor_q;
      seed_count      <= result_count_q;
      seed_eta        <= slot_eta_q[SEED_ETA_WIDTH-1:0];
      seed_phi        <= slot_phi_q[SEED_PHI_WIDTH-1:0];
    end
  end

endmodule
