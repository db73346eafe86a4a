// =============================================================================
// fu_jet_in_newest.v
// Newest pending event ID of the enabled links
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_in_newest #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    clk,
    rst_n,
    link_present,
    link_id,
    link_next_id,
    newest_present,
    newest_id,
    link_older
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LEVELS = (REGIONS > 1) ? $clog2(REGIONS) : 1;
  localparam ID_WIDTH = JET_EVENT_ID_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire [REGIONS-1:0] link_present;
  input wire [REGIONS*ID_WIDTH-1:0] link_id;
  // A link that passes the first two levels unpaired needs no registered test
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REGIONS*ID_WIDTH-1:0] link_next_id;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire newest_present;
  output wire [ID_WIDTH-1:0] newest_id;
  output wire [REGIONS-1:0] link_older;

  // ---------------------------------------------------------------------------
  // Modular age
  // ---------------------------------------------------------------------------
  // older(a, b) holds when (b - a) mod 2^16 lies in 1 to 32767.
  function older;
    input [ID_WIDTH-1:0] first;
    input [ID_WIDTH-1:0] second;
    reg [ID_WIDTH-1:0] difference;
    begin
      difference = second - first;
      older = ~difference[ID_WIDTH-1] & (first != second);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pair tree
  // ---------------------------------------------------------------------------
  // Stored IDs change only when a header is framed, so the comparisons of the
  // first two levels are registered from the IDs of the next cycle. The
  // present bits, which hold REGION_ENABLE of this cycle, only steer those
  // levels, and only the upper levels compare in the cycle.
  genvar level;
  genvar entry;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam ENTRIES = (REGIONS + (1 << level) - 1) >> level;

      wire [ENTRIES-1:0] present;
      wire [ENTRIES*ID_WIDTH-1:0] id;
      // Right-hand winners, read only from the first level
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ENTRIES-1:0] pick;
      /* verilator lint_on UNUSEDSIGNAL */

      if (level == 0) begin : g_leaf
        assign present = link_present;
        assign id      = link_id;
        assign pick    = {ENTRIES{1'b0}};
      end else begin : g_node
        for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
          wire left_present = g_level[level-1].present[2*entry];
          wire [ID_WIDTH-1:0] left_id = g_level[level-1].id[2*entry*ID_WIDTH+:ID_WIDTH];

          if (2 * entry + 1 >= ((REGIONS + (1 << (level - 1)) - 1) >> (level - 1))) begin : g_pass
            assign present[entry]               = left_present;
            assign id[entry*ID_WIDTH+:ID_WIDTH] = left_id;
            assign pick[entry]                  = 1'b0;
          end else begin : g_pair
            wire right_present = g_level[level-1].present[2*entry+1];
            wire [ID_WIDTH-1:0] right_id = g_level[level-1].id[(2*entry+1)*ID_WIDTH+:ID_WIDTH];
            wire left_older;

            if (level == 1) begin : g_registered
              reg older_q;
              wire older_next = older(
                  link_next_id[2*entry*ID_WIDTH+:ID_WIDTH],
                  link_next_id[(2*entry+1)*ID_WIDTH+:ID_WIDTH]
              );

              always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                  older_q <= 1'b0;
                end else begin
                  older_q <= older_next;
                end
              end

              assign left_older = older_q;
            end else if (level == 2) begin : g_registered_quad
              // Left entry holds links 4e and 4e+1, right entry 4e+2 and,
              // when it exists, 4e+3.
              localparam RIGHT_LINKS = (4 * entry + 3 < REGIONS) ? 2 : 1;

              reg [2*RIGHT_LINKS-1:0] older_q;
              wire left_pick = g_level[1].pick[2*entry];

              genvar left;
              genvar right;
              for (left = 0; left < 2; left = left + 1) begin : g_left
                for (right = 0; right < RIGHT_LINKS; right = right + 1) begin : g_right
                  wire older_next = older(
                      link_next_id[(4*entry+left)*ID_WIDTH+:ID_WIDTH],
                      link_next_id[(4*entry+2+right)*ID_WIDTH+:ID_WIDTH]
                  );

                  always @(posedge clk or negedge rst_n) begin
                    if (!rst_n) begin
                      older_q[left*RIGHT_LINKS+right] <= 1'b0;
                    end else begin
                      older_q[left*RIGHT_LINKS+right] <= older_next;
                    end
                  end
                end
              end

              if (RIGHT_LINKS == 2) begin : g_right_pair
                wire right_pick = g_level[1].pick[2*entry+1];

                assign left_older = older_q[{left_pick, right_pick}];
              end else begin : g_right_single
                assign left_older = older_q[left_pick];
              end
            end else begin : g_compare
              assign left_older = older(left_id, right_id);
            end

            wire take_right = right_present & (~left_present | left_older);

            assign present[entry]               = left_present | right_present;
            assign id[entry*ID_WIDTH+:ID_WIDTH] = take_right ? right_id : left_id;
            assign pick[entry]                  = take_right;
          end
        end
      end
    end
  endgenerate

  assign newest_present = g_level[LEVELS].present[0];
  assign newest_id      = g_level[LEVELS].id[0+:ID_WIDTH];

  // ---------------------------------------------------------------------------
  // Links older than the newest
  // ---------------------------------------------------------------------------
  genvar link;
  generate
    for (link = 0; link < REGIONS; link = link + 1) begin : g_older
      assign link_older[link] = link_present[link] & older(
          link_id[link*ID_WIDTH+:ID_WIDTH], newest_id
      );
    end
  endgenerate

endmodule
