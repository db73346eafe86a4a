// =============================================================================
// fu_jet_cluster_checker.sv
// Bound assertions for the jet clustering and sums
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_cluster_checker #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             seed_done,
    input wire [       JET_DESC_WIDTH-1:0] seed_descriptor,
    input wire [ JET_SEED_INDEX_WIDTH-1:0] seed_count,
    input wire [       SEED_ETA_WIDTH-1:0] seed_eta,
    input wire [       SEED_PHI_WIDTH-1:0] seed_phi,
    input wire [      STORE_BUS_WIDTH-1:0] store_cluster_data,
    input wire [      COUNT_BUS_WIDTH-1:0] store_count,
    input wire [              REGIONS-1:0] cluster_read_enable,
    input wire [       JET_BANK_WIDTH-1:0] cluster_read_bank,
    input wire [   POSITION_BUS_WIDTH-1:0] cluster_read_position,
    input wire                             cluster_done,
    input wire [       JET_DESC_WIDTH-1:0] cluster_descriptor,
    input wire [ JET_SEED_INDEX_WIDTH-1:0] cluster_jet_count,
    input wire [     JET_PT_BUS_WIDTH-1:0] cluster_jet_pt,
    input wire [       SEED_ETA_WIDTH-1:0] cluster_jet_eta,
    input wire [       SEED_PHI_WIDTH-1:0] cluster_jet_phi,
    input wire [CONSTITUENT_BUS_WIDTH-1:0] cluster_jet_constituents,
    input wire [     JET_VECTOR_WIDTH-1:0] cluster_met_x,
    input wire [     JET_VECTOR_WIDTH-1:0] cluster_met_y,
    input wire [         JET_PT_WIDTH-1:0] cluster_scalar_sum,
    input wire [     JET_VECTOR_WIDTH-1:0] cluster_mht_x,
    input wire [     JET_VECTOR_WIDTH-1:0] cluster_mht_y,
    input wire [    JET_CLUSTER_LANES-1:0] read_lane_valid,
    input wire [    LANE_CHOICE_WIDTH-1:0] lane_choice,
    input wire                             jets_mht_valid,
    input wire [     JET_PT_BUS_WIDTH-1:0] jets_pt,
    input wire [CONSTITUENT_BUS_WIDTH-1:0] jets_constituents,
    input wire [        MET_SUM_WIDTH-1:0] vector_met_x,
    input wire [        MET_SUM_WIDTH-1:0] vector_met_y,
    input wire [        MHT_SUM_WIDTH-1:0] vector_mht_x,
    input wire [        MHT_SUM_WIDTH-1:0] vector_mht_y,
    input wire [         JET_PT_WIDTH-1:0] vector_scalar
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = JET_CLUSTER_LANES;
  localparam STORE_BUS_WIDTH = REGIONS * JET_STORE_WIDTH;
  localparam COUNT_WIDTH = JET_BANKS * JET_KEPT_COUNT_WIDTH;
  localparam COUNT_BUS_WIDTH = REGIONS * COUNT_WIDTH;
  localparam POSITION_BUS_WIDTH = REGIONS * JET_POSITION_WIDTH;
  localparam SEED_ETA_WIDTH = JET_SEEDS * JET_ETA_WIDTH;
  localparam SEED_PHI_WIDTH = JET_SEEDS * JET_PHI_WIDTH;
  localparam JET_PT_BUS_WIDTH = JET_SEEDS * JET_PT_WIDTH;
  localparam CONSTITUENT_BUS_WIDTH = JET_SEEDS * JET_CONSTITUENT_WIDTH;
  localparam LANE_CHOICE_WIDTH = LANES * JET_SEEDS;
  localparam PRODUCT_WIDTH = JET_PT_WIDTH + JET_TRIG_WIDTH - 1;
  localparam MET_SUM_WIDTH = PRODUCT_WIDTH + $clog2(JET_CANDIDATES + 1) + 1;
  localparam MHT_SUM_WIDTH = PRODUCT_WIDTH + $clog2(JET_SEEDS + 1) + 1;
  localparam PASS_CYCLES = (JET_CANDIDATES + LANES - 1) / LANES;

  // Internal schedule of the unit, in cycles after seed_done
  localparam DONE_DELAY = JET_CLUSTER_DONE_OFFSET - JET_SEED_DONE_OFFSET;
  localparam READ_FIRST = 3;
  localparam READ_END = READ_FIRST + PASS_CYCLES;
  localparam PASS_WINDOW_END = READ_FIRST + JET_CLUSTER_CYCLES_LIMIT;
  localparam FIRST_JETS = READ_FIRST + 2 + JET_CONE_LATENCY;
  localparam FIRST_VECTOR = FIRST_JETS + 1;
  localparam SELECT_FIRST = READ_FIRST + JET_CLUSTER_CYCLES_LIMIT + 1 + JET_CONE_LATENCY + 1;
  localparam FIRST_MHT = SELECT_FIRST + 1 + JET_CONE_LATENCY + 1;
  localparam CHECK_AGE = JET_EVENT_INTERVAL - 1;

  // ---------------------------------------------------------------------------
  // Event ages
  // ---------------------------------------------------------------------------
  // age counts cycles since the last seed_done and older_age since the one
  // before it, so the result of either can be due.
  integer age;
  integer older_age;
  reg     seen;
  reg     older_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age        <= 0;
      older_age  <= 0;
      seen       <= 1'b0;
      older_seen <= 1'b0;
    end else if (seed_done) begin
      age        <= 1;
      older_age  <= age + 1;
      seen       <= 1'b1;
      older_seen <= seen;
    end else begin
      age       <= age + 1;
      older_age <= older_age + 1;
    end
  end

  a_seed_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) seed_done && seen |-> age >= JET_EVENT_INTERVAL);

  a_done_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      cluster_done == ((seen && age == DONE_DELAY) || (older_seen && older_age == DONE_DELAY)));

  a_results_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !cluster_done |-> $stable(
      cluster_descriptor
  ) && $stable(
      cluster_jet_count
  ) && $stable(
      cluster_jet_pt
  ) && $stable(
      cluster_jet_eta
  ) && $stable(
      cluster_jet_phi
  ) && $stable(
      cluster_jet_constituents
  ) && $stable(
      cluster_met_x
  ) && $stable(
      cluster_met_y
  ) && $stable(
      cluster_scalar_sum
  ) && $stable(
      cluster_mht_x
  ) && $stable(
      cluster_mht_y
  ));

  // ---------------------------------------------------------------------------
  // Cluster copy reads
  // ---------------------------------------------------------------------------
  reg [JET_BANK_WIDTH-1:0] event_bank;
  reg [       REGIONS-1:0] event_enable;

  always @(posedge clk) begin
    if (seed_done) begin
      event_bank   <= seed_descriptor[JET_DESC_BANK_LSB+:JET_BANK_WIDTH];
      event_enable <= seed_descriptor[JET_DESC_ENABLE_LSB+:REGIONS];
    end
  end

  function automatic integer kept_count(input integer region);
    kept_count = int'(store_count[region*COUNT_WIDTH+int'(event_bank)*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH]);
  endfunction

  function automatic integer read_position(input integer region);
    read_position = int'(cluster_read_position[region*JET_POSITION_WIDTH+:JET_POSITION_WIDTH]);
  endfunction

  function automatic bit reads_take_part();
    integer region;
    integer position;
    integer limit;
    reads_take_part = 1'b1;
    for (region = 0; region < REGIONS; region = region + 1) begin
      position = read_position(region);
      limit = kept_count(region);
      if (cluster_read_enable[region] && (!event_enable[region] || position >= limit)) begin
        reads_take_part = 1'b0;
      end
    end
  endfunction

  a_read_event_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      |cluster_read_enable |-> seen && cluster_read_bank == event_bank);

  a_read_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      |cluster_read_enable |-> age >= READ_FIRST && age < READ_END);

  a_read_takes_part :
  assert property (@(posedge clk) disable iff (!rst_n) |cluster_read_enable |-> reads_take_part());

  // Positions read since seed_done, bit region x KEPT + position
  reg     [REGIONS*KEPT-1:0] read_done;
  reg     [REGIONS*KEPT-1:0] read_twice;
  integer                    region_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done  <= '0;
      read_twice <= '0;
    end else if (seed_done) begin
      read_done  <= '0;
      read_twice <= '0;
    end else begin
      for (region_index = 0; region_index < REGIONS; region_index = region_index + 1) begin
        if (cluster_read_enable[region_index] && read_position(region_index) < KEPT) begin
          if (read_done[region_index*KEPT+read_position(region_index)]) begin
            read_twice[region_index*KEPT+read_position(region_index)] <= 1'b1;
          end
          read_done[region_index*KEPT+read_position(region_index)] <= 1'b1;
        end
      end
    end
  end

  function automatic bit reads_complete();
    integer region;
    integer position;
    integer limit;
    reads_complete = 1'b1;
    for (region = 0; region < REGIONS; region = region + 1) begin
      limit = kept_count(region);
      for (position = 0; position < KEPT; position = position + 1) begin
        if (read_done[region*KEPT+position] != (event_enable[region] && position < limit)) begin
          reads_complete = 1'b0;
        end
      end
    end
  endfunction

  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) read_twice == '0);

  a_read_every_position :
  assert property (@(posedge clk) disable iff (!rst_n) seen && age == READ_END |-> reads_complete());

  // ---------------------------------------------------------------------------
  // Lane 0 between passes
  // ---------------------------------------------------------------------------
  // A store answer of the pass reaches lane 0 from READ_FIRST + 1 to
  // READ_FIRST + JET_CLUSTER_CYCLES_LIMIT, ages of whichever event is newest.
  a_mht_outside_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      jets_mht_valid |-> !(age > READ_FIRST && age <= PASS_WINDOW_END) && !read_lane_valid[0]);

  a_lane_valid_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      |read_lane_valid |-> seen && age > READ_FIRST && age <= READ_END);

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  a_cleared_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      cluster_done |-> jets_pt == '0 && jets_constituents == '0 && vector_met_x == '0
                       && vector_met_y == '0 && vector_mht_x == '0 && vector_mht_y == '0
                       && vector_scalar == '0);

  a_jets_start_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && age == FIRST_JETS |-> jets_pt == '0 && jets_constituents == '0 && vector_scalar == '0);

  a_met_starts_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && age == FIRST_VECTOR |-> vector_met_x == '0 && vector_met_y == '0);

  a_mht_starts_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && age == FIRST_MHT |-> vector_mht_x == '0 && vector_mht_y == '0);

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_choice
      a_choice_one_seed :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          lane_choice[lane*JET_SEEDS+:JET_SEEDS]
      ));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Results against the datasheet rules
  // ---------------------------------------------------------------------------
  // The candidates are taken from the store answers, so the rules below see
  // exactly what the unit read.
  localparam CANDIDATES = JET_CANDIDATES;

  integer               candidate_pt    [CANDIDATES];
  integer               candidate_eta   [CANDIDATES];
  integer               candidate_phi   [CANDIDATES];
  integer               candidate_total;
  reg     [REGIONS-1:0] answer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer          <= '0;
      candidate_total <= 0;
    end else begin
      answer <= cluster_read_enable;
      if (seed_done) begin
        candidate_total <= 0;
      end else begin
        candidate_total <= candidate_total + $countones(answer);
      end
    end
  end

  always @(posedge clk) begin
    integer index;
    integer region;
    index = candidate_total;
    if (!seed_done) begin
      for (region = 0; region < REGIONS; region = region + 1) begin
        if (answer[region] && index < CANDIDATES) begin
          candidate_pt[index] <= int'(store_cluster_data[region*JET_STORE_WIDTH+JET_STORE_PT_LSB+:JET_PT_WIDTH]);
          candidate_eta[index] <= int'(signed'(
              store_cluster_data[region*JET_STORE_WIDTH+JET_STORE_ETA_LSB+:JET_ETA_WIDTH]));
          candidate_phi[index] <= int'(store_cluster_data[region*JET_STORE_WIDTH+JET_STORE_PHI_LSB+:JET_PHI_WIDTH]);
          index = index + 1;
        end
      end
    end
  end

  integer trig[JET_TRIG_ENTRIES];

  initial begin
    integer index;
    for (index = 0; index < JET_TRIG_ENTRIES; index = index + 1) begin
      trig[index] = $rtoi($floor(32768.0 * $cos(index * 3.14159265358979323846 / 720.0) + 0.5));
    end
  end

  function automatic longint cosine(input integer phi);
    integer quadrant;
    integer step;
    quadrant = phi / 360;
    step = phi - 360 * quadrant;
    case (quadrant)
      0: cosine = longint'(trig[step]);
      1: cosine = -longint'(trig[360-step]);
      2: cosine = -longint'(trig[step]);
      default: cosine = longint'(trig[360-step]);
    endcase
  endfunction

  function automatic longint sine(input integer phi);
    integer quadrant;
    integer step;
    quadrant = phi / 360;
    step = phi - 360 * quadrant;
    case (quadrant)
      0: sine = longint'(trig[360-step]);
      1: sine = longint'(trig[step]);
      2: sine = -longint'(trig[360-step]);
      default: sine = -longint'(trig[step]);
    endcase
  endfunction

  function automatic bit in_cone(input integer eta, input integer phi, input integer seed,
                                 input integer r2);
    integer delta_eta;
    integer delta_phi;
    delta_eta = eta - int'(signed'(seed_eta[seed*JET_ETA_WIDTH+:JET_ETA_WIDTH]));
    delta_phi = phi - int'(seed_phi[seed*JET_PHI_WIDTH+:JET_PHI_WIDTH]);
    if (delta_phi >= 720) delta_phi = delta_phi - 1440;
    if (delta_phi < -720) delta_phi = delta_phi + 1440;
    if (delta_eta >= 128 || delta_eta <= -128 || delta_phi >= 128 || delta_phi <= -128) begin
      in_cone = 1'b0;
    end else begin
      in_cone = delta_eta * delta_eta + delta_phi * delta_phi < r2;
    end
  endfunction

  // floor(-S / 2^11), clamped, with the clamp in bit 22
  function automatic [JET_VECTOR_WIDTH:0] missing(input longint sum);
    longint value;
    value = (-sum) >>> JET_VECTOR_SHIFT;
    if (value > 64'sd2097151) missing = {1'b1, 22'h1FFFFF};
    else if (value < -64'sd2097152) missing = {1'b1, 22'h200000};
    else missing = {1'b0, value[JET_VECTOR_WIDTH-1:0]};
  endfunction

  reg [JET_DESC_WIDTH-1:0] expected_descriptor;
  reg [JET_SEED_INDEX_WIDTH-1:0] expected_count;
  reg [JET_PT_BUS_WIDTH-1:0] expected_pt;
  reg [SEED_ETA_WIDTH-1:0] expected_eta;
  reg [SEED_PHI_WIDTH-1:0] expected_phi;
  reg [CONSTITUENT_BUS_WIDTH-1:0] expected_constituents;
  reg [JET_VECTOR_WIDTH-1:0] expected_met_x;
  reg [JET_VECTOR_WIDTH-1:0] expected_met_y;
  reg [JET_PT_WIDTH-1:0] expected_scalar;
  reg [JET_VECTOR_WIDTH-1:0] expected_mht_x;
  reg [JET_VECTOR_WIDTH-1:0] expected_mht_y;
  reg expected_ready;

  // Formed late in the pass window, before the next event's reads begin
  always @(posedge clk or negedge rst_n) begin
    integer index;
    integer seed;
    integer jets;
    integer r2;
    integer ht_pt_min;
    integer ht_eta_max;
    integer magnitude;
    longint jet_sum[JET_SEEDS];
    integer jet_constituents[JET_SEEDS];
    longint sum_x;
    longint sum_y;
    longint scalar;
    longint jet_x;
    longint jet_y;
    reg saturate;
    reg [JET_VECTOR_WIDTH:0] clamped;
    if (!rst_n) begin
      expected_ready <= 1'b0;
    end else if (seen && age == CHECK_AGE) begin
      jets = int'(seed_count);
      r2 = int'(seed_descriptor[JET_DESC_CONE_R2_LSB+:JET_CONE_R2_WIDTH]);
      ht_pt_min = int'(seed_descriptor[JET_DESC_HT_PT_MIN_LSB+:JET_PT_WIDTH]);
      ht_eta_max = int'(seed_descriptor[JET_DESC_HT_ETA_MAX_LSB+:JET_ETA_WIDTH]);
      saturate = 1'b0;
      sum_x = 0;
      sum_y = 0;
      scalar = 0;
      for (seed = 0; seed < JET_SEEDS; seed = seed + 1) begin
        jet_sum[seed] = 0;
        jet_constituents[seed] = 0;
      end
      for (index = 0; index < candidate_total; index = index + 1) begin
        for (seed = 0; seed < jets; seed = seed + 1) begin
          if (in_cone(candidate_eta[index], candidate_phi[index], seed, r2)) begin
            jet_sum[seed] = jet_sum[seed] + longint'(candidate_pt[index]);
            jet_constituents[seed] = jet_constituents[seed] + 1;
            break;
          end
        end
        sum_x  = sum_x + longint'(candidate_pt[index]) * cosine(candidate_phi[index]);
        sum_y  = sum_y + longint'(candidate_pt[index]) * sine(candidate_phi[index]);
        scalar = scalar + longint'(candidate_pt[index]);
      end
      jet_x = 0;
      jet_y = 0;
      for (seed = 0; seed < JET_SEEDS; seed = seed + 1) begin
        if (jet_sum[seed] > JET_SUM_MAXIMUM) begin
          jet_sum[seed] = JET_SUM_MAXIMUM;
          saturate = 1'b1;
        end
        magnitude = int'(signed'(seed_eta[seed*JET_ETA_WIDTH+:JET_ETA_WIDTH]));
        if (magnitude < 0) magnitude = -magnitude;
        if (seed < jets && jet_sum[seed] >= longint'(ht_pt_min) && magnitude <= ht_eta_max) begin
          jet_x = jet_x + jet_sum[seed] * cosine(int'(seed_phi[seed*JET_PHI_WIDTH+:JET_PHI_WIDTH]));
          jet_y = jet_y + jet_sum[seed] * sine(int'(seed_phi[seed*JET_PHI_WIDTH+:JET_PHI_WIDTH]));
        end
        expected_pt[seed*JET_PT_WIDTH+:JET_PT_WIDTH] <= jet_sum[seed][JET_PT_WIDTH-1:0];
        expected_constituents[seed*JET_CONSTITUENT_WIDTH+:JET_CONSTITUENT_WIDTH] <=
            jet_constituents[seed][JET_CONSTITUENT_WIDTH-1:0];
      end
      if (scalar > JET_SUM_MAXIMUM) begin
        scalar   = JET_SUM_MAXIMUM;
        saturate = 1'b1;
      end
      clamped = missing(sum_x);
      expected_met_x <= clamped[JET_VECTOR_WIDTH-1:0];
      saturate = saturate | clamped[JET_VECTOR_WIDTH];
      clamped  = missing(sum_y);
      expected_met_y <= clamped[JET_VECTOR_WIDTH-1:0];
      saturate = saturate | clamped[JET_VECTOR_WIDTH];
      clamped  = missing(jet_x);
      expected_mht_x <= clamped[JET_VECTOR_WIDTH-1:0];
      saturate = saturate | clamped[JET_VECTOR_WIDTH];
      clamped  = missing(jet_y);
      expected_mht_y <= clamped[JET_VECTOR_WIDTH-1:0];
      saturate = saturate | clamped[JET_VECTOR_WIDTH];
      expected_scalar <= scalar[JET_PT_WIDTH-1:0];
      expected_count <= seed_count;
      expected_eta <= seed_eta;
      expected_phi <= seed_phi;
      expected_descriptor <= seed_descriptor
          | (JET_DESC_WIDTH'(saturate) << (JET_DESC_FLAGS_LSB + JET_FLAG_SATURATE));
      expected_ready <= 1'b1;
    end
  end

  a_kept_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && age == CHECK_AGE |-> candidate_total
      == int'(seed_descriptor[JET_DESC_KEPT_LSB+:JET_KEPT_TOTAL_WIDTH]));

  a_descriptor_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      cluster_done && expected_ready |-> cluster_descriptor == expected_descriptor
                                          && cluster_jet_count == expected_count);

  a_jets_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      cluster_done && expected_ready |-> cluster_jet_pt == expected_pt
                                          && cluster_jet_constituents == expected_constituents
                                          && cluster_jet_eta == expected_eta
                                          && cluster_jet_phi == expected_phi);

  a_met_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      cluster_done && expected_ready |-> cluster_met_x == expected_met_x && cluster_met_y == expected_met_y
                                          && cluster_scalar_sum == expected_scalar);

  a_mht_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      cluster_done && expected_ready |-> cluster_mht_x == expected_mht_x && cluster_mht_y == expected_mht_y);

endmodule

bind fu_jet_cluster fu_jet_cluster_checker #(
    .REGIONS(REGIONS),
    .KEPT   (KEPT)
) u_checker (.*);
