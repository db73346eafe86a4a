// =============================================================================
// fu_jet_in_match.v
// Event ID of the enabled links for the close
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_in_match #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    clk,
    rst_n,
    link_enable_next,
    link_next_id,
    match_id,
    link_match
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LEVELS = (REGIONS > 1) ? $clog2(REGIONS) : 1;
  localparam ID_WIDTH = JET_EVENT_ID_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire [REGIONS-1:0] link_enable_next;
  input wire [REGIONS*ID_WIDTH-1:0] link_next_id;
  output reg [ID_WIDTH-1:0] match_id;
  output reg [REGIONS-1:0] link_match;

  // ---------------------------------------------------------------------------
  // Reference ID
  // ---------------------------------------------------------------------------
  // The reference is the ID of the lowest enabled link, picked by a tree of
  // two-way selections. Every input is known one cycle ahead, so the pick and
  // the comparisons are registered and the close reads flops only.
  genvar level;
  genvar entry;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam ENTRIES = (REGIONS + (1 << level) - 1) >> level;

      wire [ENTRIES-1:0] any;
      wire [ENTRIES*ID_WIDTH-1:0] id;

      if (level == 0) begin : g_leaf
        assign any = link_enable_next;
        assign id  = link_next_id;
      end else begin : g_node
        for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
          wire left_any = g_level[level-1].any[2*entry];
          wire [ID_WIDTH-1:0] left_id = g_level[level-1].id[2*entry*ID_WIDTH+:ID_WIDTH];

          if (2 * entry + 1 >= ((REGIONS + (1 << (level - 1)) - 1) >> (level - 1))) begin : g_pass
            assign any[entry]                   = left_any;
            assign id[entry*ID_WIDTH+:ID_WIDTH] = left_id;
          end else begin : g_pair
            wire right_any = g_level[level-1].any[2*entry+1];
            wire [ID_WIDTH-1:0] right_id = g_level[level-1].id[(2*entry+1)*ID_WIDTH+:ID_WIDTH];

            assign any[entry]                   = left_any | right_any;
            assign id[entry*ID_WIDTH+:ID_WIDTH] = left_any ? left_id : right_id;
          end
        end
      end
    end
  endgenerate

  // The root's enable bit is not needed, because the close tests the enable
  // mask itself.
  /* verilator lint_off UNUSEDSIGNAL */
  wire reference_any = g_level[LEVELS].any[0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ID_WIDTH-1:0] reference_id = g_level[LEVELS].id[0+:ID_WIDTH];

  // ---------------------------------------------------------------------------
  // Comparisons
  // ---------------------------------------------------------------------------
  wire [REGIONS-1:0] match_next;

  genvar link;
  generate
    for (link = 0; link < REGIONS; link = link + 1) begin : g_match
      assign match_next[link] = (link_next_id[link*ID_WIDTH+:ID_WIDTH] == reference_id);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_id   <= {ID_WIDTH{1'b0}};
      link_match <= {REGIONS{1'b0}};
    end else begin
      match_id   <= reference_id;
      link_match <= match_next;
    end
  end

endmodule
