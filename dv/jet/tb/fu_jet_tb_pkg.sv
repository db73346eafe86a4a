// =============================================================================
// fu_jet_tb_pkg.sv
// Jet engine testbench types and classes
// =============================================================================
`include "fu_jet_defaults.vh"

// The run script builds the reduced size by defining these two
`ifndef FU_JET_TB_REGIONS
`define FU_JET_TB_REGIONS `FU_JET_REGIONS
`endif
`ifndef FU_JET_TB_KEPT
`define FU_JET_TB_KEPT `FU_JET_KEPT
`endif

package fu_jet_tb_pkg;

  // ---------------------------------------------------------------------------
  // Sizes and timing
  // ---------------------------------------------------------------------------
  localparam int REGIONS = `FU_JET_TB_REGIONS;
  localparam int KEPT = `FU_JET_TB_KEPT;
  localparam int LATENCY = 196;
  localparam int HEADER_BIT = 63;

  // Simulation steps of one clock cycle, and the point of the falling edge
  localparam int unsigned CYCLE_TIME = 10;
  localparam int unsigned HALF_CYCLE = CYCLE_TIME / 2;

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

  typedef struct {
    int unsigned cycle;
    bit          taken;
  } handshake_expect_t;

  typedef struct {
    int unsigned close;
    logic [15:0] event_id;
  } frame_expect_t;

  typedef virtual fu_jet_tb_if #(.REGIONS(REGIONS)) bus_t;

  // Lint reports class members that only fu_jet_tb reads as unused.
  /* verilator lint_off UNUSEDSIGNAL */
  `include "fu_jet_tb_scenario.svh"
  `include "fu_jet_tb_region_driver.svh"
  `include "fu_jet_tb_apb_host.svh"
  `include "fu_jet_tb_result_monitor.svh"
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
