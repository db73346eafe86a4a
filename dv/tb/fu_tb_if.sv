// =============================================================================
// fu_tb_if.sv
// Port bundle of fu_top for the testbench
// =============================================================================
interface fu_tb_if (
    input logic clk
);

  // The clock generator advances cycle just before each rising edge, so a
  // process woken by that edge reads the number of the cycle it ends.
  int unsigned        cycle;
  logic               rst_n;

  logic        [63:0] link_tdata      [5];
  logic               link_tvalid     [5];
  logic               link_tlast      [5];

  logic        [63:0] out_tdata;
  logic               out_tvalid;
  logic               out_tready;
  logic               out_tlast;

  // The APB host drives these through a virtual interface, which Verilator
  // does not count as a driver.
  /* verilator lint_off UNDRIVEN */
  logic        [15:0] apb_paddr;
  logic               apb_psel;
  logic               apb_penable;
  logic               apb_pwrite;
  logic        [31:0] apb_pwdata;
  logic        [ 3:0] apb_pstrb;
  logic        [ 2:0] apb_pprot;
  /* verilator lint_on UNDRIVEN */
  logic        [31:0] apb_prdata;
  logic               apb_pready;
  logic               apb_pslverr;

  logic               irq;

  // tb_top sets outputs_defined from edge A + 2 of the first reset on. The
  // sink reads it through a virtual interface, which Verilator does not count
  // as a reader.
  /* verilator lint_off UNUSEDSIGNAL */
  bit                 outputs_defined;
  /* verilator lint_on UNUSEDSIGNAL */

endinterface
