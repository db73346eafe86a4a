// =============================================================================
// fu_link_min_tree.v
// Pipelined minimum tree over the lane distances
// =============================================================================

module fu_link_min_tree #(
    parameter INPUTS        = 20,
    parameter KEY_WIDTH     = 15,
    parameter PAYLOAD_WIDTH = 6
) (
    clk,
    rst_n,
    candidate_valid,
    candidate_key,
    candidate_payload,
    best_valid,
    best_key,
    best_payload
);

  // Levels are registered after every second level and after the last one,
  // then padded so the latency is the same for every tree up to 32 inputs.
  localparam LEVELS = $clog2(INPUTS);
  localparam LATENCY = 3;
  localparam STAGES = (LEVELS + 1) / 2 + (((LEVELS % 2) == 0 && LEVELS > 0) ? 1 : 0);
  localparam PAD_STAGES = LATENCY - STAGES;
  localparam DATA_WIDTH = KEY_WIDTH + PAYLOAD_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire [INPUTS-1:0] candidate_valid;
  input wire [INPUTS*KEY_WIDTH-1:0] candidate_key;
  input wire [INPUTS*PAYLOAD_WIDTH-1:0] candidate_payload;
  output wire best_valid;
  output wire [KEY_WIDTH-1:0] best_key;
  output wire [PAYLOAD_WIDTH-1:0] best_payload;

  // ---------------------------------------------------------------------------
  // Compare-select levels
  // ---------------------------------------------------------------------------
  genvar level;
  genvar node;
  genvar pad;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = (INPUTS + (1 << level) - 1) >> level;
      wire [           NODES-1:0] level_valid;
      wire [NODES*DATA_WIDTH-1:0] level_data;

      if (level == 0) begin : g_inputs
        assign level_valid = candidate_valid;
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          assign level_data[node*DATA_WIDTH+:DATA_WIDTH] = {
            candidate_key[node*KEY_WIDTH+:KEY_WIDTH],
            candidate_payload[node*PAYLOAD_WIDTH+:PAYLOAD_WIDTH]
          };
        end
      end else begin : g_compare
        localparam PREVIOUS = (INPUTS + (1 << (level - 1)) - 1) >> (level - 1);
        localparam REGISTERED = ((level % 2) == 1) || (level == LEVELS);
        wire [           NODES-1:0] select_valid;
        wire [NODES*DATA_WIDTH-1:0] select_data;

        for (node = 0; node < NODES; node = node + 1) begin : g_node
          if (2 * node + 1 < PREVIOUS) begin : g_pair
            wire left_valid = g_level[level-1].level_valid[2*node];
            wire right_valid = g_level[level-1].level_valid[2*node+1];
            wire [DATA_WIDTH-1:0] left_data = g_level[level-1].level_data[2*node*DATA_WIDTH+:DATA_WIDTH];
            wire [DATA_WIDTH-1:0] right_data =
                g_level[level-1].level_data[(2*node+1)*DATA_WIDTH+:DATA_WIDTH];

            // Equal keys keep the left node, which holds the lower input index
            wire pick_right = right_valid &
                (~left_valid | (right_data[DATA_WIDTH-1:PAYLOAD_WIDTH] < left_data[DATA_WIDTH-1:PAYLOAD_WIDTH]));

            assign select_valid[node] = left_valid | right_valid;
            assign select_data[node*DATA_WIDTH+:DATA_WIDTH] = pick_right ? right_data : left_data;
          end else begin : g_single
            assign select_valid[node] = g_level[level-1].level_valid[2*node];
            assign select_data[node*DATA_WIDTH+:DATA_WIDTH] =
                g_level[level-1].level_data[2*node*DATA_WIDTH+:DATA_WIDTH];
          end
        end

        if (REGISTERED) begin : g_register
          reg [           NODES-1:0] node_valid_q;
          reg [NODES*DATA_WIDTH-1:0] node_data_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              node_valid_q <= {NODES{1'b0}};
            end else begin
              node_valid_q <= select_valid;
            end
          end

          always @(posedge clk) begin
            node_data_q <= select_data;
          end

          assign level_valid = node_valid_q;
          assign level_data  = node_data_q;
        end else begin : g_direct
          assign level_valid = select_valid;
          assign level_data  = select_data;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Latency padding
  // ---------------------------------------------------------------------------
  generate
    for (pad = 0; pad <= PAD_STAGES; pad = pad + 1) begin : g_pad
      wire                  pad_valid;
      wire [DATA_WIDTH-1:0] pad_data;

      if (pad == 0) begin : g_root
        assign pad_valid = g_level[LEVELS].level_valid[0];
        assign pad_data  = g_level[LEVELS].level_data[DATA_WIDTH-1:0];
      end else begin : g_delay
        reg                  pad_valid_q;
        reg [DATA_WIDTH-1:0] pad_data_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            pad_valid_q <= 1'b0;
          end else begin
            pad_valid_q <= g_pad[pad-1].pad_valid;
          end
        end

        always @(posedge clk) begin
          pad_data_q <= g_pad[pad-1].pad_data;
        end

        assign pad_valid = pad_valid_q;
        assign pad_data  = pad_data_q;
      end
    end
  endgenerate

  assign best_valid   = g_pad[PAD_STAGES].pad_valid;
  assign best_key     = g_pad[PAD_STAGES].pad_data[DATA_WIDTH-1:PAYLOAD_WIDTH];
  assign best_payload = g_pad[PAD_STAGES].pad_data[PAYLOAD_WIDTH-1:0];

endmodule
