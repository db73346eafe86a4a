// =============================================================================
// fu_reset_sync.v
// Reset synchronizer, synchronous assert and release
// =============================================================================

module fu_reset_sync (
    input  wire clk,
    input  wire rst_n_async,
    output wire rst_n_sync
);

  // Both edges of rst_n_async pass the two stages, so the block's reset pins
  // and every output driven from its flops change only after a clock edge,
  // where a neighbour's timing is checked. The stages have no reset of their
  // own and take the reset level from rst_n_async at two edges.
  reg reset_meta_q;
  reg reset_sync_q;

  always @(posedge clk) begin
    reset_meta_q <= rst_n_async;
    reset_sync_q <= reset_meta_q;
  end

  assign rst_n_sync = reset_sync_q;

endmodule
