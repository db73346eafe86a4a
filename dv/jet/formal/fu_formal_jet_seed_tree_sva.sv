// =============================================================================
// fu_formal_jet_seed_tree_sva.sv
// Seed tree pop proof as concurrent assertions
// =============================================================================

module fu_formal_jet_seed_tree_sva #(
    parameter REGISTERED = 1
) (
    input wire clk,
    input wire rst_n,
    input wire node_clear,
    input wire left_valid,
    input wire right_valid,
    input wire node_pop,
    // A node without register holds no head of its own
    /* verilator lint_off UNUSEDSIGNAL */
    input wire node_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A node is popped only with a head on both inputs, so a registered node
  // loads with every pop
  a_pop_inputs_valid :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear)
      node_pop |-> left_valid && right_valid);

  generate
    if (REGISTERED != 0) begin : g_registered
      a_head_inputs_valid :
      assert property (@(posedge clk) disable iff (!rst_n || node_clear)
          node_valid |-> left_valid && right_valid);
    end
  endgenerate

endmodule

bind fu_jet_seed_node fu_formal_jet_seed_tree_sva #(
    .REGISTERED(REGISTERED)
) u_formal_seed_tree_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .node_clear (node_clear),
    .left_valid (left_valid),
    .right_valid(right_valid),
    .node_pop   (node_pop),
    .node_valid (node_valid)
);
