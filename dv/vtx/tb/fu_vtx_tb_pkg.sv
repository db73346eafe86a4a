// =============================================================================
// fu_vtx_tb_pkg.sv
// Vertex finder testbench types and classes
// =============================================================================
`include "fu_vtx_defaults.vh"

// The run scripts build a reduced size by defining this
`ifndef FU_VTX_TB_TRACK_LINKS
`define FU_VTX_TB_TRACK_LINKS `FU_VTX_TRACK_LINKS
`endif

package fu_vtx_tb_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int TRACK_LINKS = `FU_VTX_TB_TRACK_LINKS;
  localparam int LINK_TRACKS = `FU_VTX_LINK_TRACKS;
  localparam int OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS;

  // Time steps of one clock cycle
  localparam int unsigned CLOCK_STEPS = 8;

  // ---------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned cycle;
    logic [63:0] data;
    logic        last;
  } link_beat_t;

  typedef struct {
    int unsigned cycle;
    logic        write;
    logic [15:0] address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } apb_action_t;

  typedef struct {
    int unsigned cycle;
    int unsigned length;
    int unsigned fall;
    int unsigned rise;
  } reset_action_t;

  typedef virtual fu_vtx_tb_if #(
      .TRACK_LINKS (TRACK_LINKS),
      .OUTPUT_LINKS(OUTPUT_LINKS)
  ) bus_t;

  // Lint reports class members that only fu_vtx_tb reads as unused.
  /* verilator lint_off UNUSEDSIGNAL */
  `include "fu_vtx_tb_scenario.svh"
  `include "fu_vtx_tb_link_driver.svh"
  `include "fu_vtx_tb_apb_host.svh"
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
