// =============================================================================
// fu_jet_seed_tree.v
// Binary tree of merge nodes over the region streams
// =============================================================================

module fu_jet_seed_tree #(
    parameter LEAVES          = 18,
    parameter CANDIDATE_WIDTH = 39,
    parameter KEY_WIDTH       = 16
) (
    input wire clk,
    input wire rst_n,

    input wire tree_clear,

    input  wire [                LEAVES-1:0] leaf_valid,
    input  wire [                LEAVES-1:0] leaf_real,
    input  wire [LEAVES*CANDIDATE_WIDTH-1:0] leaf_candidate,
    output wire [                LEAVES-1:0] leaf_pop,

    input  wire                       root_pop,
    output wire                       root_valid,
    output wire                       root_real,
    output wire [CANDIDATE_WIDTH-1:0] root_candidate
);

  localparam LEVELS = $clog2(LEAVES);

  // Nodes over the leaves compare the store read data directly, and from
  // there every second level up to the root holds its head in a register.
  function integer level_registered;
    input integer level;
    begin
      if (level == LEVELS || level % 2 == 0) level_registered = 1;
      else level_registered = 0;
    end
  endfunction

  // Entries of a level, where level 0 holds the leaves
  function integer level_entries;
    input integer level;
    integer step;
    begin
      level_entries = LEAVES;
      for (step = 0; step < level; step = step + 1) begin
        level_entries = (level_entries + 1) / 2;
      end
    end
  endfunction

  // Index of the first entry of a level in the entry vectors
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
  localparam ROOT = ENTRIES - 1;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // Every level pairs entries 2i and 2i + 1 of the level below in a node, and
  // an entry without a partner passes up unchanged. Lower regions therefore
  // stay on the left at every level.
  wire [                ENTRIES-1:0] entry_valid;
  wire [                ENTRIES-1:0] entry_real;
  wire [ENTRIES*CANDIDATE_WIDTH-1:0] entry_candidate;
  wire [                ENTRIES-1:0] entry_pop;

  assign entry_valid[LEAVES-1:0] = leaf_valid;
  assign entry_real[LEAVES-1:0] = leaf_real;
  assign entry_candidate[LEAVES*CANDIDATE_WIDTH-1:0] = leaf_candidate;
  assign leaf_pop = entry_pop[LEAVES-1:0];

  assign root_valid = entry_valid[ROOT];
  assign root_real = entry_real[ROOT];
  assign root_candidate = entry_candidate[ROOT*CANDIDATE_WIDTH+:CANDIDATE_WIDTH];
  assign entry_pop[ROOT] = root_pop;

  // ---------------------------------------------------------------------------
  // Levels
  // ---------------------------------------------------------------------------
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
          fu_jet_seed_node #(
              .CANDIDATE_WIDTH(CANDIDATE_WIDTH),
              .KEY_WIDTH      (KEY_WIDTH),
              .REGISTERED     (level_registered(level))
          ) u_node (
              .clk            (clk),
              .rst_n          (rst_n),
              .node_clear     (tree_clear),
              .left_valid     (entry_valid[LEFT]),
              .left_real      (entry_real[LEFT]),
              .left_candidate (entry_candidate[LEFT*CANDIDATE_WIDTH+:CANDIDATE_WIDTH]),
              .left_pop       (entry_pop[LEFT]),
              .right_valid    (entry_valid[RIGHT]),
              .right_real     (entry_real[RIGHT]),
              .right_candidate(entry_candidate[RIGHT*CANDIDATE_WIDTH+:CANDIDATE_WIDTH]),
              .right_pop      (entry_pop[RIGHT]),
              .node_pop       (entry_pop[SELF]),
              .node_valid     (entry_valid[SELF]),
              .node_real      (entry_real[SELF]),
              .node_candidate (entry_candidate[SELF*CANDIDATE_WIDTH+:CANDIDATE_WIDTH])
          );
        end else begin : g_pass
          assign entry_valid[SELF] = entry_valid[LEFT];
          assign entry_real[SELF] = entry_real[LEFT];
          assign entry_candidate[SELF*CANDIDATE_WIDTH+:CANDIDATE_WIDTH] =
              entry_candidate[LEFT*CANDIDATE_WIDTH+:CANDIDATE_WIDTH];
          assign entry_pop[LEFT] = entry_pop[SELF];
        end
      end
    end
  endgenerate

endmodule
