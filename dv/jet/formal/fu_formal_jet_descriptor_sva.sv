// =============================================================================
// fu_formal_jet_descriptor_sva.sv
// Descriptor hold proof as concurrent assertions
// =============================================================================

module fu_formal_jet_descriptor_sva #(
    parameter REGIONS = 18
) (
    input wire               clk,
    input wire               rst_n,
    input wire               in_event_start,
    input wire [        1:0] event_bank,
    input wire [REGIONS-1:0] event_enable
);

  // Registered copies of the cycle before
  logic               live_q;
  logic [        1:0] event_bank_q;
  logic [REGIONS-1:0] event_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    event_bank_q   <= event_bank;
    event_enable_q <= event_enable;
  end

  // The bank and the enable mask change only into a cycle of in_event_start
  a_descriptor_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q && !in_event_start |-> event_bank == event_bank_q && event_enable == event_enable_q);

endmodule

bind fu_jet_in fu_formal_jet_descriptor_sva #(
    .REGIONS(REGIONS)
) u_formal_descriptor_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_event_start(in_event_start),
    .event_bank    (in_event_descriptor[JET_DESC_BANK_LSB+:JET_BANK_WIDTH]),
    .event_enable  (in_event_descriptor[JET_DESC_ENABLE_LSB+:REGIONS])
);
