// =============================================================================
// fu_jet_sums.v
// Jet order, HT, magnitudes and angles
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_sums #(
    parameter REGIONS = `FU_JET_REGIONS
) (
    input wire clk,
    input wire rst_n,

    input wire                                       cluster_done,
    input wire [                 JET_DESC_WIDTH-1:0] cluster_descriptor,
    input wire [           JET_SEED_INDEX_WIDTH-1:0] cluster_jet_count,
    input wire [         JET_SEEDS*JET_PT_WIDTH-1:0] cluster_jet_pt,
    input wire [        JET_SEEDS*JET_ETA_WIDTH-1:0] cluster_jet_eta,
    input wire [        JET_SEEDS*JET_PHI_WIDTH-1:0] cluster_jet_phi,
    input wire [JET_SEEDS*JET_CONSTITUENT_WIDTH-1:0] cluster_jet_constituents,
    input wire [               JET_VECTOR_WIDTH-1:0] cluster_met_x,
    input wire [               JET_VECTOR_WIDTH-1:0] cluster_met_y,
    input wire [                   JET_PT_WIDTH-1:0] cluster_scalar_sum,
    input wire [               JET_VECTOR_WIDTH-1:0] cluster_mht_x,
    input wire [               JET_VECTOR_WIDTH-1:0] cluster_mht_y,

    output reg                                        sums_done,
    output wire [                 JET_DESC_WIDTH-1:0] sums_descriptor,
    output wire [           JET_SEED_INDEX_WIDTH-1:0] sums_jet_count,
    output reg  [         JET_SEEDS*JET_PT_WIDTH-1:0] sums_jet_pt,
    output reg  [        JET_SEEDS*JET_ETA_WIDTH-1:0] sums_jet_eta,
    output reg  [        JET_SEEDS*JET_PHI_WIDTH-1:0] sums_jet_phi,
    output reg  [JET_SEEDS*JET_CONSTITUENT_WIDTH-1:0] sums_jet_constituents,
    output reg  [ JET_SEEDS*JET_SEED_INDEX_WIDTH-1:0] sums_jet_seed,
    output wire [                   JET_PT_WIDTH-1:0] sums_met,
    output wire [                  JET_PHI_WIDTH-1:0] sums_met_phi,
    output wire [                   JET_PT_WIDTH-1:0] sums_scalar_sum,
    output reg  [                   JET_PT_WIDTH-1:0] sums_mht,
    output wire [                  JET_PHI_WIDTH-1:0] sums_mht_phi,
    output wire [                   JET_PT_WIDTH-1:0] sums_ht
);

  // The field file sizes the stores by KEPT, which this unit does not use.
  localparam KEPT = `FU_JET_KEPT;

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RANK_WIDTH = JET_SEED_INDEX_WIDTH;
  localparam KEY_WIDTH = JET_PT_WIDTH + JET_SEED_INDEX_WIDTH;
  localparam SATURATE_BIT = JET_DESC_FLAGS_LSB + JET_FLAG_SATURATE;
  localparam [JET_PT_WIDTH-1:0] SUM_MAXIMUM = JET_SUM_MAXIMUM;

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  // Steps count cycles after cluster_done. Jet j is picked in step j + 1 and
  // ranked one step later, which writes it to the output slot of its rank.
  // MET starts at cluster_done, and MHT starts so that its result is ready in
  // the load step. The results are valid from sums_done until the next
  // cluster_done, which covers every cycle in which fu_jet_out reads them.
  localparam STEP_WIDTH = 6;
  localparam CORDIC_INTERVAL = JET_CORDIC_ITERATIONS + 1;
  localparam CORDIC_DONE_DELAY = JET_CORDIC_ITERATIONS + 10;
  localparam SUMS_DELAY = JET_SUMS_DONE_OFFSET - JET_CLUSTER_DONE_OFFSET;
  localparam LOAD_DELAY = SUMS_DELAY - 1;
  localparam MHT_DELAY = LOAD_DELAY - CORDIC_DONE_DELAY;
  localparam [STEP_WIDTH-1:0] FIRST_STEP = 1;
  localparam [STEP_WIDTH-1:0] SELECT_LAST_STEP = JET_SEEDS;
  localparam [STEP_WIDTH-1:0] MHT_START_STEP = MHT_DELAY[STEP_WIDTH-1:0];
  localparam [STEP_WIDTH-1:0] LOAD_STEP = LOAD_DELAY[STEP_WIDTH-1:0];

  generate
    if (MHT_DELAY < CORDIC_INTERVAL || LOAD_DELAY <= JET_SEEDS + 1
        || JET_OUT_LAST_OFFSET >= JET_CLUSTER_DONE_OFFSET + JET_EVENT_INTERVAL)
    begin : g_schedule_check
      fu_jet_sums_window_too_short u_schedule_check ();
    end
  endgenerate

  reg                   sums_active;
  reg  [STEP_WIDTH-1:0] sums_step;

  wire                  load = sums_active && (sums_step == LOAD_STEP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_active <= 1'b0;
      sums_step   <= {STEP_WIDTH{1'b0}};
    end else if (cluster_done) begin
      sums_active <= 1'b1;
      sums_step   <= FIRST_STEP;
    end else if (sums_active) begin
      sums_active <= ~load;
      sums_step   <= sums_step + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Jet pick
  // ---------------------------------------------------------------------------
  // A jet at or past the jet count is not picked, so its fields enter the
  // rank stage as zero.
  wire [JET_SEED_INDEX_WIDTH-1:0] select_jet = sums_step[JET_SEED_INDEX_WIDTH-1:0] - 1'b1;
  wire select_active = sums_active && (sums_step <= SELECT_LAST_STEP);

  wire [JET_SEEDS-1:0] jet_valid;
  wire [JET_SEEDS-1:0] jet_pick;

  genvar jet;
  generate
    for (jet = 0; jet < JET_SEEDS; jet = jet + 1) begin : g_pick
      localparam [JET_SEED_INDEX_WIDTH-1:0] JET_INDEX = jet;

      assign jet_valid[jet] = (cluster_jet_count > JET_INDEX);
      assign jet_pick[jet]  = select_active && (select_jet == JET_INDEX) && jet_valid[jet];
    end
  endgenerate

  reg [JET_PT_WIDTH-1:0] pick_pt;
  reg [JET_ETA_WIDTH-1:0] pick_eta;
  reg [JET_PHI_WIDTH-1:0] pick_phi;
  reg [JET_CONSTITUENT_WIDTH-1:0] pick_constituents;

  integer pick_index;

  always @(*) begin
    pick_pt           = {JET_PT_WIDTH{1'b0}};
    pick_eta          = {JET_ETA_WIDTH{1'b0}};
    pick_phi          = {JET_PHI_WIDTH{1'b0}};
    pick_constituents = {JET_CONSTITUENT_WIDTH{1'b0}};
    for (pick_index = 0; pick_index < JET_SEEDS; pick_index = pick_index + 1) begin
      if (jet_pick[pick_index]) begin
        pick_pt = pick_pt | cluster_jet_pt[pick_index*JET_PT_WIDTH+:JET_PT_WIDTH];
        pick_eta = pick_eta | cluster_jet_eta[pick_index*JET_ETA_WIDTH+:JET_ETA_WIDTH];
        pick_phi = pick_phi | cluster_jet_phi[pick_index*JET_PHI_WIDTH+:JET_PHI_WIDTH];
        pick_constituents = pick_constituents
            | cluster_jet_constituents[pick_index*JET_CONSTITUENT_WIDTH+:JET_CONSTITUENT_WIDTH];
      end
    end
  end

  reg rank_active;
  reg rank_valid;
  reg [JET_SEED_INDEX_WIDTH-1:0] rank_jet;
  reg [JET_PT_WIDTH-1:0] rank_pt;
  reg [JET_ETA_WIDTH-1:0] rank_eta;
  reg [JET_PHI_WIDTH-1:0] rank_phi;
  reg [JET_CONSTITUENT_WIDTH-1:0] rank_constituents;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_active <= 1'b0;
      rank_valid  <= 1'b0;
    end else begin
      rank_active <= select_active;
      rank_valid  <= select_active && |(jet_pick & jet_valid);
    end
  end

  always @(posedge clk) begin
    rank_jet          <= select_jet;
    rank_pt           <= pick_pt;
    rank_eta          <= pick_eta;
    rank_phi          <= pick_phi;
    rank_constituents <= pick_constituents;
  end

  // ---------------------------------------------------------------------------
  // Rank
  // ---------------------------------------------------------------------------
  // The rank of a jet is the number of valid jets ahead of it. Jet k is ahead
  // of jet j when its key {pT, ~k} is greater, which puts the lower seed
  // number first at equal pT. A jet is never ahead of itself. A valid jet is
  // written to the slot of its rank and any other jet writes zero to its own
  // slot, so every slot is written once in the pass.
  wire [ JET_SEEDS-1:0] jet_ahead;
  wire [ KEY_WIDTH-1:0] rank_key = {rank_pt, ~rank_jet};
  reg  [RANK_WIDTH-1:0] rank_value;
  wire [RANK_WIDTH-1:0] rank_slot = rank_valid ? rank_value : rank_jet;

  generate
    for (jet = 0; jet < JET_SEEDS; jet = jet + 1) begin : g_rank
      localparam [JET_SEED_INDEX_WIDTH-1:0] JET_INDEX = jet;

      wire [KEY_WIDTH-1:0] jet_key = {cluster_jet_pt[jet*JET_PT_WIDTH+:JET_PT_WIDTH], ~JET_INDEX};

      assign jet_ahead[jet] = jet_valid[jet] && (jet_key > rank_key);

      always @(posedge clk) begin
        if (rank_active && (rank_slot == JET_INDEX)) begin
          sums_jet_pt[jet*JET_PT_WIDTH+:JET_PT_WIDTH] <= rank_pt;
          sums_jet_eta[jet*JET_ETA_WIDTH+:JET_ETA_WIDTH] <= rank_eta;
          sums_jet_phi[jet*JET_PHI_WIDTH+:JET_PHI_WIDTH] <= rank_phi;
          sums_jet_constituents[jet*JET_CONSTITUENT_WIDTH+:JET_CONSTITUENT_WIDTH] <=
              rank_constituents;
          sums_jet_seed[jet*JET_SEED_INDEX_WIDTH+:JET_SEED_INDEX_WIDTH] <=
              rank_jet & {JET_SEED_INDEX_WIDTH{rank_valid}};
        end
      end
    end
  endgenerate

  integer ahead_index;

  always @(*) begin
    rank_value = {RANK_WIDTH{1'b0}};
    for (ahead_index = 0; ahead_index < JET_SEEDS; ahead_index = ahead_index + 1) begin
      rank_value = rank_value + {{(RANK_WIDTH - 1) {1'b0}}, jet_ahead[ahead_index]};
    end
  end

  // ---------------------------------------------------------------------------
  // HT
  // ---------------------------------------------------------------------------
  wire [JET_PT_WIDTH-1:0] ht_pt_min = cluster_descriptor[JET_DESC_HT_PT_MIN_LSB+:JET_PT_WIDTH];
  wire [JET_ETA_WIDTH-1:0] ht_eta_max = cluster_descriptor[JET_DESC_HT_ETA_MAX_LSB+:JET_ETA_WIDTH];

  // An eta of -2,048 gives 2,048, which the 12-bit unsigned value holds.
  wire [JET_ETA_WIDTH-1:0] rank_eta_absolute = rank_eta[JET_ETA_WIDTH-1] ? -rank_eta : rank_eta;
  wire ht_pass = rank_valid && (rank_pt >= ht_pt_min) && (rank_eta_absolute <= ht_eta_max);

  reg [JET_PT_WIDTH-1:0] ht_sum;
  reg ht_saturate;

  // Outside the pass the addend is zero, so the sum holds by itself.
  wire ht_first = rank_active && (rank_jet == {JET_SEED_INDEX_WIDTH{1'b0}});
  wire [JET_PT_WIDTH-1:0] ht_base = ht_first ? {JET_PT_WIDTH{1'b0}} : ht_sum;
  wire [JET_PT_WIDTH-1:0] ht_addend = ht_pass ? rank_pt : {JET_PT_WIDTH{1'b0}};
  wire [JET_PT_WIDTH:0] ht_total = {1'b0, ht_base} + {1'b0, ht_addend};
  wire ht_overflow = rank_active && ht_total[JET_PT_WIDTH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ht_saturate <= 1'b0;
    end else begin
      ht_saturate <= (ht_saturate && !ht_first) || ht_overflow;
    end
  end

  always @(posedge clk) begin
    ht_sum <= ht_overflow ? SUM_MAXIMUM : ht_total[JET_PT_WIDTH-1:0];
  end

  // ---------------------------------------------------------------------------
  // Magnitudes and angles
  // ---------------------------------------------------------------------------
  wire mht_start = sums_active && (sums_step == MHT_START_STEP);
  wire cordic_start = cluster_done || mht_start;
  wire [JET_VECTOR_WIDTH-1:0] cordic_x = cluster_done ? cluster_met_x : cluster_mht_x;
  wire [JET_VECTOR_WIDTH-1:0] cordic_y = cluster_done ? cluster_met_y : cluster_mht_y;

  // Busy is watched by the bound checker. The fixed schedule starts MHT only
  // after it falls.
  /* verilator lint_off UNUSEDSIGNAL */
  wire cordic_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cordic_done;
  wire [JET_PT_WIDTH-1:0] cordic_magnitude;
  wire [JET_PHI_WIDTH-1:0] cordic_angle;
  wire cordic_saturate;

  fu_jet_sums_cordic u_cordic (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_start    (cordic_start),
      .cordic_x        (cordic_x),
      .cordic_y        (cordic_y),
      .cordic_busy     (cordic_busy),
      .cordic_done     (cordic_done),
      .cordic_magnitude(cordic_magnitude),
      .cordic_angle    (cordic_angle),
      .cordic_saturate (cordic_saturate)
  );

  // MET is held here until the next MET is done. MHT is taken from the
  // engine in the load step, which is its done cycle, and its angle holds in
  // the engine until the next MET has finished its iterations.
  reg met_pending;
  reg met_saturate;
  reg [JET_PT_WIDTH-1:0] met_magnitude;
  reg [JET_PHI_WIDTH-1:0] met_angle;

  wire met_capture = cordic_done && met_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      met_pending  <= 1'b0;
      met_saturate <= 1'b0;
    end else begin
      if (cluster_done) begin
        met_pending <= 1'b1;
      end else if (cordic_done) begin
        met_pending <= 1'b0;
      end
      if (met_capture) begin
        met_saturate <= cordic_saturate;
      end
    end
  end

  always @(posedge clk) begin
    if (met_capture) begin
      met_magnitude <= cordic_magnitude;
      met_angle     <= cordic_angle;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // The cluster results hold until the next cluster_done, so the descriptor,
  // jet count and scalar sum are passed on without a copy.
  reg mht_saturate;

  wire sums_saturate = ht_saturate || met_saturate || mht_saturate;
  reg [JET_DESC_WIDTH-1:0] descriptor_flagged;

  always @(*) begin
    descriptor_flagged               = cluster_descriptor;
    descriptor_flagged[SATURATE_BIT] = cluster_descriptor[SATURATE_BIT] || sums_saturate;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_done    <= 1'b0;
      mht_saturate <= 1'b0;
    end else begin
      sums_done <= load;
      if (load) begin
        mht_saturate <= cordic_saturate;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      sums_mht <= cordic_magnitude;
    end
  end

  assign sums_descriptor = descriptor_flagged;
  assign sums_jet_count  = cluster_jet_count;
  assign sums_met        = met_magnitude;
  assign sums_met_phi    = met_angle;
  assign sums_scalar_sum = cluster_scalar_sum;
  assign sums_mht_phi    = cordic_angle;
  assign sums_ht         = ht_sum;

endmodule
