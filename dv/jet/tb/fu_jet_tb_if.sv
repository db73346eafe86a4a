// =============================================================================
// fu_jet_tb_if.sv
// Port bundle of fu_jet_top for the testbench
// =============================================================================
interface fu_jet_tb_if #(
    parameter int REGIONS = 18
) (
    input logic clk
);

  // The clock generator advances cycle just before each rising edge, so a
  // process woken by that edge reads the number of the cycle it ends.
  int unsigned        cycle;
  logic               rst_n;

  // Low until the power-on reset has reached every flop of the block, so
  // that monitors and drivers ignore the outputs before then
  bit                 outputs_defined;

  // Drivers and the APB host write these through a virtual interface, and
  // lint does not count that as a driver.
  /* verilator lint_off UNDRIVEN */
  logic        [63:0] region_tdata    [REGIONS];
  logic               region_tvalid   [REGIONS];
  logic               region_tlast    [REGIONS];

  logic        [15:0] apb_paddr;
  logic               apb_psel;
  logic               apb_penable;
  logic               apb_pwrite;
  logic        [31:0] apb_pwdata;
  logic        [ 3:0] apb_pstrb;
  logic        [ 2:0] apb_pprot;
  /* verilator lint_on UNDRIVEN */

  // The region drivers read this through a virtual interface
  /* verilator lint_off UNUSEDSIGNAL */
  logic               region_tready   [REGIONS];
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [63:0] jet_tdata;
  logic               jet_tvalid;
  logic               jet_tlast;

  logic        [31:0] apb_prdata;
  logic               apb_pready;
  logic               apb_pslverr;

  logic               irq;

endinterface
