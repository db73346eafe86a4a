// =============================================================================
// fu_jet_cluster_read.v
// Cluster copy read order and lane candidate select
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_cluster_read #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire clk,
    input wire rst_n,

    input wire                      read_load,
    input wire                      read_active,
    input wire [JET_BANK_WIDTH-1:0] read_bank,
    input wire [       REGIONS-1:0] read_region_enable,

    input wire [STORE_BUS_WIDTH-1:0] store_cluster_data,
    input wire [COUNT_BUS_WIDTH-1:0] store_count,

    output wire [           REGIONS-1:0] cluster_read_enable,
    output wire [POSITION_BUS_WIDTH-1:0] cluster_read_position,
    output reg  [ JET_CLUSTER_LANES-1:0] read_lane_valid,
    output reg  [     LANE_PT_WIDTH-1:0] read_lane_pt,
    output reg  [    LANE_ETA_WIDTH-1:0] read_lane_eta,
    output reg  [    LANE_PHI_WIDTH-1:0] read_lane_phi
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = JET_CLUSTER_LANES;
  localparam STORE_BUS_WIDTH = REGIONS * JET_STORE_WIDTH;
  localparam COUNT_WIDTH = JET_BANKS * JET_KEPT_COUNT_WIDTH;
  localparam COUNT_BUS_WIDTH = REGIONS * COUNT_WIDTH;
  localparam POSITION_BUS_WIDTH = REGIONS * JET_POSITION_WIDTH;
  localparam LANE_PT_WIDTH = LANES * JET_PT_WIDTH;
  localparam LANE_ETA_WIDTH = LANES * JET_ETA_WIDTH;
  localparam LANE_PHI_WIDTH = LANES * JET_PHI_WIDTH;
  localparam ORDINAL_WIDTH = $clog2(REGIONS + 1);
  localparam ORDINAL_BUS_WIDTH = REGIONS * ORDINAL_WIDTH;
  localparam SERVE_WIDTH = LANES * REGIONS;
  localparam PASS_CYCLES = (JET_CANDIDATES + LANES - 1) / LANES;

  // ---------------------------------------------------------------------------
  // Read order
  // ---------------------------------------------------------------------------
  // The regions are listed lane group by lane group (l, l + LANES, ...) and
  // each region contributes its KEPT positions in turn. Lane l takes the
  // PASS_CYCLES entries of this list from l x PASS_CYCLES on. Where REGIONS
  // is a multiple of LANES every lane holds exactly its own group. Otherwise
  // a region can be split between two lanes, which read it in different
  // cycles, because any two lanes are PASS_CYCLES >= KEPT entries apart.
  function integer group_size;
    input integer group;
    begin
      group_size = (REGIONS - group + LANES - 1) / LANES;
    end
  endfunction

  function integer region_ordinal;
    input integer region;
    integer group;
    begin
      region_ordinal = region / LANES;
      for (group = 0; group < region % LANES; group = group + 1) begin
        region_ordinal = region_ordinal + group_size(group);
      end
    end
  endfunction

  function integer lane_end;
    input integer lane;
    begin
      lane_end = (lane + 1) * PASS_CYCLES;
      if (lane_end > JET_CANDIDATES) begin
        lane_end = JET_CANDIDATES;
      end
    end
  endfunction

  function [ORDINAL_WIDTH-1:0] ordinal_size;
    /* verilator lint_off UNUSEDSIGNAL */
    input integer value;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      ordinal_size = value[ORDINAL_WIDTH-1:0];
    end
  endfunction

  // Ordinal of every region in the list
  function [ORDINAL_BUS_WIDTH-1:0] ordinal_table;
    input integer regions;
    integer region;
    begin
      ordinal_table = {ORDINAL_BUS_WIDTH{1'b0}};
      for (region = 0; region < regions; region = region + 1) begin
        ordinal_table[region*ORDINAL_WIDTH+:ORDINAL_WIDTH] = ordinal_size(region_ordinal(region));
      end
    end
  endfunction

  // Regions that each lane reads in some cycle, bit lane x REGIONS + region
  function [SERVE_WIDTH-1:0] serve_table;
    input integer lanes;
    integer lane;
    integer region;
    begin
      serve_table = {SERVE_WIDTH{1'b0}};
      for (lane = 0; lane < lanes; lane = lane + 1) begin
        for (region = 0; region < REGIONS; region = region + 1) begin
          serve_table[lane*REGIONS+region] = (region_ordinal(region) * KEPT < lane_end(lane)) &&
              ((region_ordinal(region) + 1) * KEPT > lane * PASS_CYCLES);
        end
      end
    end
  endfunction

  localparam [ORDINAL_BUS_WIDTH-1:0] ORDINALS = ordinal_table(REGIONS);
  localparam [SERVE_WIDTH-1:0] SERVES = serve_table(LANES);

  // ---------------------------------------------------------------------------
  // Lane counters
  // ---------------------------------------------------------------------------
  wire [                   LANES-1:0] lane_active;
  wire [     LANES*ORDINAL_WIDTH-1:0] lane_ordinal;
  wire [LANES*JET_POSITION_WIDTH-1:0] lane_position;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam FIRST_ENTRY = lane * PASS_CYCLES;
      localparam FIRST_ORDINAL = FIRST_ENTRY / KEPT;
      localparam FIRST_POSITION = FIRST_ENTRY % KEPT;
      localparam LAST_POSITION = KEPT - 1;
      localparam [ORDINAL_WIDTH-1:0] ORDINAL_START = ordinal_size(FIRST_ORDINAL);
      localparam [JET_POSITION_WIDTH-1:0] POSITION_START = FIRST_POSITION[JET_POSITION_WIDTH-1:0];
      localparam [JET_POSITION_WIDTH-1:0] POSITION_LAST = LAST_POSITION[JET_POSITION_WIDTH-1:0];
      localparam [ORDINAL_WIDTH-1:0] ORDINAL_END = ordinal_size(REGIONS);

      reg [ORDINAL_WIDTH-1:0] ordinal;
      reg [JET_POSITION_WIDTH-1:0] position;

      // Every lane but the last ends with the pass window. The last one ends
      // early when its share is short, with its ordinal past the list.
      if (lane == LANES - 1) begin : g_last
        assign lane_active[lane] = read_active & (ordinal != ORDINAL_END);
      end else begin : g_inner
        assign lane_active[lane] = read_active;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ordinal  <= ORDINAL_START;
          position <= POSITION_START;
        end else if (read_load) begin
          ordinal  <= ORDINAL_START;
          position <= POSITION_START;
        end else if (lane_active[lane]) begin
          if (position == POSITION_LAST) begin
            ordinal  <= ordinal + 1'b1;
            position <= {JET_POSITION_WIDTH{1'b0}};
          end else begin
            position <= position + 1'b1;
          end
        end
      end

      assign lane_ordinal[lane*ORDINAL_WIDTH+:ORDINAL_WIDTH] = ordinal;
      assign lane_position[lane*JET_POSITION_WIDTH+:JET_POSITION_WIDTH] = position;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------
  // A position takes part when its region is enabled for the event and it
  // lies below the region's kept count in the event's bank.
  reg [REGIONS-1:0] region_match;
  reg [POSITION_BUS_WIDTH-1:0] region_position;
  reg [REGIONS-1:0] region_taken;
  reg [COUNT_WIDTH-1:0] region_counts;
  reg [JET_KEPT_COUNT_WIDTH-1:0] region_count;
  integer region_index;
  integer lane_index;
  integer taken_region;
  integer taken_lane;
  integer select_region;
  integer select_lane;

  always @(*) begin
    region_match    = {REGIONS{1'b0}};
    region_position = {POSITION_BUS_WIDTH{1'b0}};
    region_taken    = {REGIONS{1'b0}};
    region_counts   = {COUNT_WIDTH{1'b0}};
    region_count    = {JET_KEPT_COUNT_WIDTH{1'b0}};
    for (region_index = 0; region_index < REGIONS; region_index = region_index + 1) begin
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
        if (SERVES[lane_index*REGIONS+region_index] && lane_active[lane_index]
            && (lane_ordinal[lane_index*ORDINAL_WIDTH+:ORDINAL_WIDTH]
                == ORDINALS[region_index*ORDINAL_WIDTH+:ORDINAL_WIDTH])) begin
          region_match[region_index] = 1'b1;
          region_position[region_index*JET_POSITION_WIDTH+:JET_POSITION_WIDTH] =
              lane_position[lane_index*JET_POSITION_WIDTH+:JET_POSITION_WIDTH];
        end
      end
      region_counts = store_count[region_index*COUNT_WIDTH+:COUNT_WIDTH];
      region_count = region_counts[{read_bank, 2'b00}+:JET_KEPT_COUNT_WIDTH];
      region_taken[region_index] = region_match[region_index] & read_region_enable[region_index]
          & ({1'b0, region_position[region_index*JET_POSITION_WIDTH+:JET_POSITION_WIDTH]}
             < region_count);
    end
  end

  assign cluster_read_enable   = region_taken;
  assign cluster_read_position = region_position;

  // ---------------------------------------------------------------------------
  // Lane candidates
  // ---------------------------------------------------------------------------
  // The store answers one cycle after the request, so the lane keeps its
  // ordinal for the select.
  reg [LANES-1:0] lane_taken;
  reg [LANES*ORDINAL_WIDTH-1:0] ordinal_s1;

  always @(*) begin
    lane_taken = {LANES{1'b0}};
    for (taken_lane = 0; taken_lane < LANES; taken_lane = taken_lane + 1) begin
      for (taken_region = 0; taken_region < REGIONS; taken_region = taken_region + 1) begin
        if (SERVES[taken_lane*REGIONS+taken_region] && region_taken[taken_region]
            && (lane_ordinal[taken_lane*ORDINAL_WIDTH+:ORDINAL_WIDTH]
                == ORDINALS[taken_region*ORDINAL_WIDTH+:ORDINAL_WIDTH])) begin
          lane_taken[taken_lane] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_lane_valid <= {LANES{1'b0}};
    end else begin
      read_lane_valid <= lane_taken;
    end
  end

  always @(posedge clk) begin
    ordinal_s1 <= lane_ordinal;
  end

  // The type field is not used by the clustering.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [JET_STORE_WIDTH-1:0] lane_word;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    read_lane_pt  = {LANE_PT_WIDTH{1'b0}};
    read_lane_eta = {LANE_ETA_WIDTH{1'b0}};
    read_lane_phi = {LANE_PHI_WIDTH{1'b0}};
    lane_word     = {JET_STORE_WIDTH{1'b0}};
    for (select_lane = 0; select_lane < LANES; select_lane = select_lane + 1) begin
      lane_word = {JET_STORE_WIDTH{1'b0}};
      for (select_region = 0; select_region < REGIONS; select_region = select_region + 1) begin
        if (SERVES[select_lane*REGIONS+select_region]
            && (ordinal_s1[select_lane*ORDINAL_WIDTH+:ORDINAL_WIDTH]
                == ORDINALS[select_region*ORDINAL_WIDTH+:ORDINAL_WIDTH])) begin
          lane_word = lane_word | store_cluster_data[select_region*JET_STORE_WIDTH+:JET_STORE_WIDTH];
        end
      end
      read_lane_pt[select_lane*JET_PT_WIDTH+:JET_PT_WIDTH] =
          lane_word[JET_STORE_PT_LSB+:JET_PT_WIDTH] & {JET_PT_WIDTH{read_lane_valid[select_lane]}};
      read_lane_eta[select_lane*JET_ETA_WIDTH+:JET_ETA_WIDTH] = lane_word[JET_STORE_ETA_LSB+:JET_ETA_WIDTH];
      read_lane_phi[select_lane*JET_PHI_WIDTH+:JET_PHI_WIDTH] = lane_word[JET_STORE_PHI_LSB+:JET_PHI_WIDTH];
    end
  end

endmodule
