// =============================================================================
// fu_tb_pkg.sv
// Testbench types and classes
// =============================================================================
package fu_tb_pkg;

  // ---------------------------------------------------------------------------
  // Links
  // ---------------------------------------------------------------------------
  localparam int LINK_COUNT = 5;
  localparam int LINK_TRACK = 0;
  localparam int LINK_HADRONIC = 1;
  localparam int LINK_EM = 2;
  localparam int LINK_MUON = 3;
  localparam int LINK_VERTEX = 4;

  localparam string LINK_NAMES[LINK_COUNT] = '{"track", "hadronic", "em", "muon", "vertex"};

  // ---------------------------------------------------------------------------
  // Registers read at the end of every test
  // ---------------------------------------------------------------------------
  localparam logic [15:0] ADDRESS_STATUS = 16'h0004;
  localparam logic [15:0] ADDRESS_STICKY = 16'h0008;
  localparam logic [15:0] ADDRESS_EVENT_COUNT = 16'h0010;
  localparam logic [15:0] ADDRESS_DROP_COUNT = 16'h0014;
  localparam logic [15:0] ADDRESS_DISCARD_COUNT = 16'h0018;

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
    bit          check;
    logic [31:0] expected;
  } apb_action_t;

  typedef struct {
    int unsigned cycle;
    int unsigned length;
    int unsigned percent;
  } reset_action_t;

  typedef enum int {
    STALL_NONE,
    STALL_RANDOM,
    STALL_HOLD
  } stall_kind_t;

  typedef struct {
    stall_kind_t kind;
    int unsigned percent;
    int unsigned max_length;
    int unsigned budget;
    int unsigned delay;
    int unsigned length;
  } stall_profile_t;

  function automatic int link_from_name(string name);
    for (int link = 0; link < LINK_COUNT; link++) begin
      if (LINK_NAMES[link] == name) return link;
    end
    return -1;
  endfunction

  // Lint reports class members that only tb_top reads, and the upper
  // bits of int link numbers used as indices, as unused.
  /* verilator lint_off UNUSEDSIGNAL */
  `include "fu_tb_event.svh"
  `include "fu_tb_scenario.svh"
  `include "fu_tb_link_driver.svh"
  `include "fu_tb_sink.svh"
  `include "fu_tb_apb_host.svh"
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
