// =============================================================================
// fu_vtx_merge_tree.v
// Pipelined adder tree over the partial bins
// =============================================================================

module fu_vtx_merge_tree #(
    parameter INPUTS       = 18,
    parameter INPUT_WIDTH  = 12,
    parameter OUTPUT_WIDTH = 17,
    parameter LATENCY      = 4
) (
    clk,
    tree_addends,
    tree_sum
);

  // The first register follows the second adder level, the second the root,
  // and delay registers on the root pad the tree to LATENCY cycles. Every
  // node of level l is INPUT_WIDTH + l bits wide, which holds the sum of its
  // 2^l inputs.
  localparam LEVELS = $clog2(INPUTS);
  localparam SPLIT_LEVEL = 2;
  localparam STAGES = (LEVELS > SPLIT_LEVEL) ? 2 : ((LEVELS > 0) ? 1 : 0);
  localparam PAD_STAGES = LATENCY - STAGES;
  localparam ROOT_WIDTH = INPUT_WIDTH + LEVELS;

  input wire clk;
  input wire [INPUTS*INPUT_WIDTH-1:0] tree_addends;
  output wire [OUTPUT_WIDTH-1:0] tree_sum;

  // ---------------------------------------------------------------------------
  // Adder levels
  // ---------------------------------------------------------------------------
  genvar level;
  genvar node;
  genvar pad;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = (INPUTS + (1 << level) - 1) >> level;
      localparam WIDTH = INPUT_WIDTH + level;
      wire [NODES*WIDTH-1:0] level_sum;

      if (level == 0) begin : g_inputs
        assign level_sum = tree_addends;
      end else begin : g_add
        localparam PREVIOUS = (INPUTS + (1 << (level - 1)) - 1) >> (level - 1);
        localparam PREVIOUS_WIDTH = WIDTH - 1;
        localparam REGISTERED = (level == SPLIT_LEVEL) || (level == LEVELS);
        wire [NODES*WIDTH-1:0] node_sum;

        for (node = 0; node < NODES; node = node + 1) begin : g_node
          wire [PREVIOUS_WIDTH-1:0] left_sum =
              g_level[level-1].level_sum[2*node*PREVIOUS_WIDTH+:PREVIOUS_WIDTH];

          if (2 * node + 1 < PREVIOUS) begin : g_pair
            wire [PREVIOUS_WIDTH-1:0] right_sum =
                g_level[level-1].level_sum[(2*node+1)*PREVIOUS_WIDTH+:PREVIOUS_WIDTH];
            assign node_sum[node*WIDTH+:WIDTH] = {1'b0, left_sum} + {1'b0, right_sum};
          end else begin : g_single
            assign node_sum[node*WIDTH+:WIDTH] = {1'b0, left_sum};
          end
        end

        if (REGISTERED) begin : g_register
          reg [NODES*WIDTH-1:0] node_sum_q;

          always @(posedge clk) begin
            node_sum_q <= node_sum;
          end

          assign level_sum = node_sum_q;
        end else begin : g_direct
          assign level_sum = node_sum;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Latency padding
  // ---------------------------------------------------------------------------
  generate
    for (pad = 0; pad <= PAD_STAGES; pad = pad + 1) begin : g_pad
      wire [ROOT_WIDTH-1:0] pad_sum;

      if (pad == 0) begin : g_root
        assign pad_sum = g_level[LEVELS].level_sum;
      end else begin : g_delay
        reg [ROOT_WIDTH-1:0] pad_sum_q;

        always @(posedge clk) begin
          pad_sum_q <= g_pad[pad-1].pad_sum;
        end

        assign pad_sum = pad_sum_q;
      end
    end

    if (OUTPUT_WIDTH > ROOT_WIDTH) begin : g_extend
      assign tree_sum = {{(OUTPUT_WIDTH - ROOT_WIDTH) {1'b0}}, g_pad[PAD_STAGES].pad_sum};
    end else begin : g_exact
      assign tree_sum = g_pad[PAD_STAGES].pad_sum;
    end
  endgenerate

endmodule
