// =============================================================================
// fu_formal_link_min_tree_sva.sv
// Minimum tree properties as concurrent assertions
// =============================================================================

module fu_formal_link_min_tree_sva #(
    parameter INPUTS        = 20,
    parameter KEY_WIDTH     = 15,
    parameter PAYLOAD_WIDTH = 6
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [              INPUTS-1:0] candidate_valid,
    input wire [    INPUTS*KEY_WIDTH-1:0] candidate_key,
    input wire [INPUTS*PAYLOAD_WIDTH-1:0] candidate_payload,
    input wire                            best_valid,
    input wire [           KEY_WIDTH-1:0] best_key,
    input wire [       PAYLOAD_WIDTH-1:0] best_payload
);

  localparam LATENCY = 3;

  // ---------------------------------------------------------------------------
  // Reference choice
  // ---------------------------------------------------------------------------
  // The lowest-index lane among those holding the minimum valid key
  reg                         reference_valid;
  reg     [    KEY_WIDTH-1:0] reference_key;
  reg     [PAYLOAD_WIDTH-1:0] reference_payload;
  integer                     lane;

  always @(*) begin
    reference_valid   = 1'b0;
    reference_key     = {KEY_WIDTH{1'b0}};
    reference_payload = {PAYLOAD_WIDTH{1'b0}};
    for (lane = 0; lane < INPUTS; lane = lane + 1) begin
      if (candidate_valid[lane]
          && (!reference_valid || candidate_key[lane*KEY_WIDTH+:KEY_WIDTH] < reference_key)) begin
        reference_valid   = 1'b1;
        reference_key     = candidate_key[lane*KEY_WIDTH+:KEY_WIDTH];
        reference_payload = candidate_payload[lane*PAYLOAD_WIDTH+:PAYLOAD_WIDTH];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_best_valid :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |-> ##LATENCY best_valid == $past(
      reference_valid, LATENCY
  ));

  a_best_minimum_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      reference_valid |-> ##LATENCY best_key == $past(
      reference_key, LATENCY
  ) && best_payload == $past(
      reference_payload, LATENCY
  ));

endmodule

bind fu_link_min_tree fu_formal_link_min_tree_sva #(
    .INPUTS       (INPUTS),
    .KEY_WIDTH    (KEY_WIDTH),
    .PAYLOAD_WIDTH(PAYLOAD_WIDTH)
) u_formal_sva (.*);
