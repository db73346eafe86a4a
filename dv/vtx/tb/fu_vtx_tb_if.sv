// =============================================================================
// fu_vtx_tb_if.sv
// Port bundle of fu_vtx_top for the testbench
// =============================================================================
interface fu_vtx_tb_if #(
    parameter int TRACK_LINKS  = 18,
    parameter int OUTPUT_LINKS = 3
) (
    input logic clk
);

  // The clock generator advances cycle just before each rising edge, so a
  // process woken by that edge reads the number of the cycle it ends.
  int unsigned        cycle;
  logic               rst_n;

  // Drivers and the APB host write these through a virtual interface, and
  // lint does not count that as a driver.
  /* verilator lint_off UNDRIVEN */
  logic        [63:0] track_tdata  [TRACK_LINKS];
  logic               track_tvalid [TRACK_LINKS];
  logic               track_tlast  [TRACK_LINKS];

  logic        [15:0] apb_paddr;
  logic               apb_psel;
  logic               apb_penable;
  logic               apb_pwrite;
  logic        [31:0] apb_pwdata;
  logic        [ 3:0] apb_pstrb;
  logic        [ 2:0] apb_pprot;
  /* verilator lint_on UNDRIVEN */

  logic        [63:0] vertex_tdata [OUTPUT_LINKS];
  logic               vertex_tvalid[OUTPUT_LINKS];
  logic               vertex_tlast [OUTPUT_LINKS];

  logic        [31:0] apb_prdata;
  logic               apb_pready;
  logic               apb_pslverr;

  logic               irq;

endinterface
