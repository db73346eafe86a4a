// =============================================================================
// fu_jet_seed_node.v
// Two-input merge node of the seed order tree
// =============================================================================

module fu_jet_seed_node #(
    parameter CANDIDATE_WIDTH = 39,
    parameter KEY_WIDTH       = 16,
    parameter REGISTERED      = 1
) (
    input wire clk,
    input wire rst_n,

    input wire node_clear,

    input  wire                       left_valid,
    input  wire                       left_real,
    input  wire [CANDIDATE_WIDTH-1:0] left_candidate,
    output wire                       left_pop,

    input  wire                       right_valid,
    input  wire                       right_real,
    input  wire [CANDIDATE_WIDTH-1:0] right_candidate,
    output wire                       right_pop,

    input  wire                       node_pop,
    output wire                       node_valid,
    output wire                       node_real,
    output wire [CANDIDATE_WIDTH-1:0] node_candidate
);

  // ---------------------------------------------------------------------------
  // Head choice
  // ---------------------------------------------------------------------------
  // The left input holds the lower regions, so it wins a tie. An input that
  // is not real marks the end of its stream and loses to any real one.
  wire [KEY_WIDTH-1:0] left_key = left_candidate[KEY_WIDTH-1:0];
  wire [KEY_WIDTH-1:0] right_key = right_candidate[KEY_WIDTH-1:0];
  wire left_wins = left_real & (~right_real | (left_key >= right_key));
  wire inputs_valid = left_valid & right_valid;
  wire [CANDIDATE_WIDTH-1:0] head_candidate = left_wins ? left_candidate : right_candidate;

  // ---------------------------------------------------------------------------
  // Head register
  // ---------------------------------------------------------------------------
  // A registered node refills in the cycle it is popped, and the pop reaches
  // the chosen input in the same cycle, so a stream moves one candidate a
  // cycle. A node without register passes the better head straight on.
  generate
    if (REGISTERED != 0) begin : g_register
      reg                        head_valid_q;
      reg                        head_real_q;
      reg  [CANDIDATE_WIDTH-1:0] head_candidate_q;

      wire                       head_load = (~head_valid_q | node_pop) & inputs_valid;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_valid_q <= 1'b0;
          head_real_q  <= 1'b0;
        end else if (node_clear) begin
          head_valid_q <= 1'b0;
          head_real_q  <= 1'b0;
        end else if (head_load) begin
          head_valid_q <= 1'b1;
          head_real_q  <= left_real | right_real;
        end else if (node_pop) begin
          head_valid_q <= 1'b0;
          head_real_q  <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (head_load) begin
          head_candidate_q <= head_candidate;
        end
      end

      assign left_pop       = head_load & left_wins;
      assign right_pop      = head_load & ~left_wins;
      assign node_valid     = head_valid_q;
      assign node_real      = head_real_q;
      assign node_candidate = head_candidate_q;
    end else begin : g_direct
      // Clock, reset and clear serve only the registered form
      /* verilator lint_off UNUSEDSIGNAL */
      wire direct_unused = clk | rst_n | node_clear;
      /* verilator lint_on UNUSEDSIGNAL */

      assign left_pop       = node_pop & left_wins;
      assign right_pop      = node_pop & ~left_wins;
      assign node_valid     = inputs_valid;
      assign node_real      = left_real | right_real;
      assign node_candidate = head_candidate;
    end
  endgenerate

endmodule
