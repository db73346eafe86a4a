// =============================================================================
// fu_formal_jet_seed_tree.sv
// Formal harness for the merge tree inside fu_jet_seed
// =============================================================================

module fu_formal_jet_seed_tree #(
    parameter REGIONS = 18,
    parameter KEPT    = 8
) (
    clk,
    rst_n,
    in_event_start,
    in_event_descriptor,
    store_seed_data,
    store_count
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
  localparam CANDIDATE_WIDTH = JET_STORE_TYPE_LSB;
  localparam LEVELS = $clog2(REGIONS);

  localparam AGE_WIDTH = 6;
  localparam [AGE_WIDTH-1:0] AGE_ONE = 1;
  // fu_jet_seed reads the kept counts in the phases from 1 to the result
  // phase, JET_EVENT_INTERVAL - 1 cycles after in_event_start.
  localparam [AGE_WIDTH-1:0] AGE_LAST = JET_EVENT_INTERVAL - 1;

  input wire clk;
  input wire rst_n;
  input wire in_event_start;
  input wire [JET_DESC_WIDTH-1:0] in_event_descriptor;
  input wire [STORE_BUS_WIDTH-1:0] store_seed_data;
  input wire [COUNT_BUS_WIDTH-1:0] store_count;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire [             REGIONS-1:0] seed_read_enable;
  wire [      JET_BANK_WIDTH-1:0] seed_read_bank;
  wire [  POSITION_BUS_WIDTH-1:0] seed_read_position;
  wire                            seed_done;
  wire [      JET_DESC_WIDTH-1:0] seed_descriptor;
  wire [JET_SEED_INDEX_WIDTH-1:0] seed_count;
  wire [      SEED_ETA_WIDTH-1:0] seed_eta;
  wire [      SEED_PHI_WIDTH-1:0] seed_phi;

  fu_jet_seed #(
      .REGIONS(REGIONS),
      .KEPT   (KEPT)
  ) u_seed (
      .clk                (clk),
      .rst_n              (rst_n),
      .in_event_start     (in_event_start),
      .in_event_descriptor(in_event_descriptor),
      .store_seed_data    (store_seed_data),
      .store_count        (store_count),
      .seed_read_enable   (seed_read_enable),
      .seed_read_bank     (seed_read_bank),
      .seed_read_position (seed_read_position),
      .seed_done          (seed_done),
      .seed_descriptor    (seed_descriptor),
      .seed_count         (seed_count),
      .seed_eta           (seed_eta),
      .seed_phi           (seed_phi)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Event environment
  // ---------------------------------------------------------------------------
  // The bank and the region enable mask of the descriptor change only into a
  // cycle of in_event_start, because fu_jet_in loads them at the accept edge.
  // The kept counts of the event's bank hold over the phases in which
  // fu_jet_seed reads them, because that bank is owned. The candidate words
  // and every other field are free in every cycle, and so is in_event_start.
  wire [JET_BANK_WIDTH-1:0] event_bank = in_event_descriptor[JET_DESC_BANK_LSB+:JET_BANK_WIDTH];
  wire [REGIONS-1:0] event_enable = in_event_descriptor[JET_DESC_ENABLE_LSB+:REGIONS];

  reg live_q;
  reg started;
  reg [AGE_WIDTH-1:0] start_age;
  reg [JET_BANK_WIDTH-1:0] event_bank_q;
  reg [REGIONS-1:0] event_enable_q;
  reg [COUNT_BUS_WIDTH-1:0] store_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q    <= 1'b0;
      started   <= 1'b0;
      start_age <= {AGE_WIDTH{1'b0}};
    end else begin
      live_q <= 1'b1;
      if (in_event_start) begin
        started   <= 1'b1;
        start_age <= AGE_ONE;
      end else if (start_age != AGE_LAST + AGE_ONE) begin
        start_age <= start_age + AGE_ONE;
      end
    end
  end

  always @(posedge clk) begin
    event_bank_q   <= event_bank;
    event_enable_q <= event_enable;
    store_count_q  <= store_count;
  end

  wire counts_owned = started & ~in_event_start & (start_age <= AGE_LAST);

  genvar region;
  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_count
      wire [COUNT_WIDTH-1:0] counts = store_count[region*COUNT_WIDTH+:COUNT_WIDTH];
      wire [COUNT_WIDTH-1:0] counts_q = store_count_q[region*COUNT_WIDTH+:COUNT_WIDTH];
      wire [JET_KEPT_COUNT_WIDTH-1:0] event_count =
          counts[event_bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH];
      wire [JET_KEPT_COUNT_WIDTH-1:0] event_count_q =
          counts_q[event_bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH];

      always @(*) begin
        if (!first_cycle && rst_n && live_q && counts_owned && event_enable[region]) begin
          assume (event_count == event_count_q);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (!first_cycle && rst_n && live_q && !in_event_start) begin
      assume (event_bank == event_bank_q && event_enable == event_enable_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Tree entries
  // ---------------------------------------------------------------------------
  // The same level sizes as fu_jet_seed_tree, which pairs entries 2i and
  // 2i + 1 of the level below and keeps a head register on every second
  // level and at the root
  function integer level_entries;
    input integer level;
    integer step;
    begin
      level_entries = REGIONS;
      for (step = 0; step < level; step = step + 1) begin
        level_entries = (level_entries + 1) / 2;
      end
    end
  endfunction

  function integer level_first;
    input integer level;
    integer step;
    begin
      level_first = 0;
      for (step = 0; step < level; step = step + 1) begin
        level_first = level_first + level_entries(step);
      end
    end
  endfunction

  localparam ENTRIES = level_first(LEVELS + 1);

  wire [ENTRIES-1:0] entry_valid = u_seed.u_tree.entry_valid;
  wire [ENTRIES-1:0] entry_pop = u_seed.u_tree.entry_pop;
  wire [ENTRIES-1:0] entry_real = u_seed.u_tree.entry_real;
  wire tree_clear = in_event_start;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A node that is popped has a head on both inputs. In a registered node
  // the pop therefore always loads the next head, and the arm that empties a
  // popped head without a load is never taken. A registered head also
  // implies heads on both inputs, which makes the proof inductive.
  genvar level;
  genvar entry;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam BELOW = level_entries(level - 1);
      localparam BELOW_FIRST = level_first(level - 1);
      localparam FIRST = level_first(level);

      for (entry = 0; entry < level_entries(level); entry = entry + 1) begin : g_entry
        localparam SELF = FIRST + entry;
        localparam LEFT = BELOW_FIRST + 2 * entry;
        localparam RIGHT = LEFT + 1;

        if (2 * entry + 1 < BELOW) begin : g_node
          always @(*) begin
            if (!first_cycle && rst_n && !tree_clear) begin
              a_pop_inputs_valid :
              assert (!entry_pop[SELF] || (entry_valid[LEFT] && entry_valid[RIGHT]));
            end
          end

          if (level == LEVELS || level % 2 == 0) begin : g_registered
            wire head_valid = u_seed.u_tree.g_level[level].g_entry[entry].g_node.u_node.g_register.head_valid_q;
            wire head_load = u_seed.u_tree.g_level[level].g_entry[entry].g_node.u_node.g_register.head_load;
            wire node_pop = u_seed.u_tree.g_level[level].g_entry[entry].g_node.u_node.node_pop;
            wire node_clear = u_seed.u_tree.g_level[level].g_entry[entry].g_node.u_node.node_clear;

            always @(*) begin
              if (!first_cycle && rst_n) begin
                a_pop_loads : assert (!(node_pop && !node_clear) || head_load);
              end
              if (!first_cycle && rst_n && !tree_clear) begin
                a_head_inputs_valid :
                assert (!head_valid || (entry_valid[LEFT] && entry_valid[RIGHT]));
                c_pop_reload : cover (head_valid && node_pop && head_load && entry_real[SELF]);
                c_input_waits :
                cover (u_seed.merge_running_q && !head_valid && !entry_valid[LEFT]
                    && entry_valid[RIGHT]);
              end
            end
          end
        end
      end
    end
  endgenerate

  // The root holds a head in every cycle from FIRST_CANDIDATE_PHASE to the
  // end of the merge, so the consumer takes one candidate a cycle. The event
  // phase follows the cycles since in_event_start, and a leaf holds a
  // candidate only once reads are open, which makes the proof inductive.
  always @(*) begin
    if (!first_cycle && rst_n) begin
      a_root_pop_valid : assert (!entry_pop[ENTRIES-1] || entry_valid[ENTRIES-1]);
      a_root_ready : assert (!u_seed.stream_window || entry_valid[ENTRIES-1]);
      a_phase_age :
      assert (!u_seed.merge_running_q || (started && start_age == u_seed.merge_phase_q));
    end
  end

  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_leaf
      wire leaf_real = u_seed.g_leaf[region].leaf_real_q;
      wire leaf_read = u_seed.g_leaf[region].leaf_read;
      wire leaf_popped = u_seed.leaf_pop[region];

      always @(*) begin
        if (!first_cycle && rst_n) begin
          a_leaf_read_open : assert (!(leaf_real && u_seed.merge_running_q) || u_seed.read_open);
        end
        if (!first_cycle && rst_n && !tree_clear) begin
          c_leaf_refill : cover (leaf_real && leaf_popped && leaf_read);
          c_leaf_last : cover (leaf_real && leaf_popped && !leaf_read && u_seed.merge_running_q);
        end
      end
    end
  endgenerate

endmodule
