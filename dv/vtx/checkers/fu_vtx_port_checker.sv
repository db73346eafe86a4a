// =============================================================================
// fu_vtx_port_checker.sv
// Output ports change only at rising clock edges
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_port_checker #(
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    input wire                                   clk,
    input wire [OUTPUT_LINKS*VTX_WORD_WIDTH-1:0] vertex_tdata,
    input wire [               OUTPUT_LINKS-1:0] vertex_tvalid,
    input wire [               OUTPUT_LINKS-1:0] vertex_tlast,
    input wire [                           31:0] apb_prdata,
    input wire                                   apb_pready,
    input wire                                   apb_pslverr,
    input wire                                   irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Time of the last rising edge
  // ---------------------------------------------------------------------------
  // A neighbour on the same clock samples these ports only at rising edges,
  // so a change at any other time, a reset included, reaches it untimed. The
  // check is never switched off. Only the simulator's settling of initial
  // values at time 0 is let through.
  bit  edge_seen;
  time edge_time;

  initial begin
    edge_seen = 1'b0;
    edge_time = 0;
  end

  // A blocking assignment, so that a port change in the same time step
  // already sees the time of its edge
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    edge_seen = 1'b1;
    edge_time = $time;
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Changes of every output port
  // ---------------------------------------------------------------------------
  task automatic check_change(input string port);
    if ($time != 0 && !edge_seen) begin
      $error("%s changed at time %0t, before the first rising edge of clk", port, $time);
    end else if ($time != 0 && $time != edge_time) begin
      $error("%s changed at time %0t, %0t after the rising edge of clk at %0t", port, $time,
             $time - edge_time, edge_time);
    end
  endtask

  always @(vertex_tdata) check_change("vertex_tdata");
  always @(vertex_tvalid) check_change("vertex_tvalid");
  always @(vertex_tlast) check_change("vertex_tlast");
  always @(apb_prdata) check_change("apb_prdata");
  always @(apb_pready) check_change("apb_pready");
  always @(apb_pslverr) check_change("apb_pslverr");
  always @(irq) check_change("irq");

endmodule

bind fu_vtx_top fu_vtx_port_checker #(.OUTPUT_LINKS(OUTPUT_LINKS)) u_port_checker (.*);
