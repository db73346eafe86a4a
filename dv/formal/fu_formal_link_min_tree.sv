// =============================================================================
// fu_formal_link_min_tree.sv
// Formal harness for the link minimum tree
// =============================================================================

module fu_formal_link_min_tree #(
    parameter [32:0] SIZES         = 33'h0001001FE,
    parameter        KEY_WIDTH     = 14,
    parameter        PAYLOAD_WIDTH = 6
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [            31:0] candidate_valid,
    input wire [32*KEY_WIDTH-1:0] candidate_key
);

  localparam INDEX_WIDTH = 5;

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Inputs three cycles back, the latency of the tree
  // ---------------------------------------------------------------------------
  // A reset inside the window clears the delayed valid bits, as it clears
  // the tree's valid registers.
  reg [            31:0] valid_d1;
  reg [            31:0] valid_d2;
  reg [            31:0] valid_x;
  reg [32*KEY_WIDTH-1:0] key_d1;
  reg [32*KEY_WIDTH-1:0] key_d2;
  reg [32*KEY_WIDTH-1:0] key_x;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 32'd0;
      valid_d2 <= 32'd0;
      valid_x  <= 32'd0;
    end else begin
      valid_d1 <= candidate_valid;
      valid_d2 <= valid_d1;
      valid_x  <= valid_d2;
    end
  end

  always @(posedge clk) begin
    key_d1 <= candidate_key;
    key_d2 <= key_d1;
    key_x  <= key_d2;
  end

  // ---------------------------------------------------------------------------
  // One tree per size
  // ---------------------------------------------------------------------------
  // One tree for each set bit of SIZES. The default takes 1 to 8 and 20
  // inputs, which holds the lane counts of the reduced and the full-size
  // build. Each lane carries its own index as payload, as in fu_link, so the
  // payload names the chosen lane.
  genvar size;
  genvar lane;
  generate
    for (size = 1; size <= 32; size = size + 1) begin : g_size
      if (SIZES[size]) begin : g_tree
        wire [              size-1:0] tree_valid = candidate_valid[size-1:0];
        wire [    size*KEY_WIDTH-1:0] tree_key = candidate_key[size*KEY_WIDTH-1:0];
        wire [size*PAYLOAD_WIDTH-1:0] tree_payload;
        wire                          best_valid;
        wire [         KEY_WIDTH-1:0] best_key;
        wire [     PAYLOAD_WIDTH-1:0] best_payload;

        for (lane = 0; lane < size; lane = lane + 1) begin : g_payload
          localparam [PAYLOAD_WIDTH-1:0] LANE_INDEX = lane;
          assign tree_payload[lane*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] = LANE_INDEX;
        end

        fu_link_min_tree #(
            .INPUTS       (size),
            .KEY_WIDTH    (KEY_WIDTH),
            .PAYLOAD_WIDTH(PAYLOAD_WIDTH)
        ) u_tree (
            .clk              (clk),
            .rst_n            (rst_n),
            .candidate_valid  (tree_valid),
            .candidate_key    (tree_key),
            .candidate_payload(tree_payload),
            .best_valid       (best_valid),
            .best_key         (best_key),
            .best_payload     (best_payload)
        );

        // Chosen lane against every lane of the inputs three cycles back
        wire [INDEX_WIDTH-1:0] best_lane = best_payload[INDEX_WIDTH-1:0];
        wire [KEY_WIDTH-1:0] chosen_key = key_x[best_lane*KEY_WIDTH+:KEY_WIDTH];
        wire [size-1:0] lane_ordered;

        for (lane = 0; lane < size; lane = lane + 1) begin : g_lane
          localparam [INDEX_WIDTH-1:0] LANE_INDEX = lane;
          wire [KEY_WIDTH-1:0] lane_key = key_x[lane*KEY_WIDTH+:KEY_WIDTH];
          assign lane_ordered[lane] = !valid_x[lane]
                                  || lane_key > best_key
                                  || (lane_key == best_key && LANE_INDEX >= best_lane);
        end

        always @(*) begin
          if (!first_cycle && rst_n) begin
            a_valid_any : assert (best_valid == (|valid_x[size-1:0]));
            a_lane_in_range : assert (!best_valid || (best_payload < size));
            a_lane_valid : assert (!best_valid || valid_x[best_lane]);
            a_key_of_lane : assert (!best_valid || best_key == chosen_key);
            a_minimum_lowest : assert (!best_valid || (&lane_ordered));
          end
        end
      end
    end
  endgenerate

endmodule
