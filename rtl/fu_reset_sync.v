// =============================================================================
// fu_reset_sync.v
// Reset synchronizer, asynchronous assert and synchronous release
// =============================================================================

module fu_reset_sync (
    input  wire clk,
    input  wire rst_n_async,
    output wire rst_n_sync
);

  reg reset_meta_q;
  reg reset_sync_q;

  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      reset_meta_q <= 1'b0;
      reset_sync_q <= 1'b0;
    end else begin
      reset_meta_q <= 1'b1;
      reset_sync_q <= reset_meta_q;
    end
  end

  assign rst_n_sync = reset_sync_q;

endmodule
