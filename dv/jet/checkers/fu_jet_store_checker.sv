// =============================================================================
// fu_jet_store_checker.sv
// Bound assertions for the kept candidate store
// =============================================================================
`include "fu_jet_defaults.vh"

// Waiver: the asynchronous reset of the design also disables the assertions
/* verilator lint_off SYNCASYNCNET */

module fu_jet_store_checker #(
    parameter KEPT = `FU_JET_KEPT
) (
    input wire        clk,
    input wire        rst_n,
    input wire        in_store_write,
    input wire [ 2:0] in_store_position,
    input wire [ 1:0] in_fill_bank,
    input wire        in_accept,
    input wire        seed_read_enable,
    input wire        cluster_read_enable,
    input wire [ 1:0] seed_physical,
    input wire [ 1:0] cluster_physical,
    input wire [ 1:0] write_physical,
    input wire [ 1:0] previous_bank,
    input wire [ 7:0] store_map,
    input wire [ 7:0] store_map_next,
    input wire        store_carry,
    input wire        store_carry_cycle,
    input wire [15:0] store_count
);

  localparam REGIONS = `FU_JET_REGIONS;

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] KEPT_LIMIT = KEPT[3:0];

  // Cycles from the event start to the end of its clustering
  localparam HOLD_CYCLES = JET_CLUSTER_DONE_OFFSET - JET_EVENT_START_OFFSET;

  function [1:0] entry;
    input [7:0] map;
    input [1:0] bank;
    begin
      entry = map[bank*2+:2];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Map and counts
  // ---------------------------------------------------------------------------
  a_map_permutation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (1 << store_map[1:0] | 1 << store_map[3:2] | 1 << store_map[5:4] | 1 << store_map[7:6])
      == 4'b1111);

  a_write_position :
  assert property (@(posedge clk) disable iff (!rst_n) in_store_write |-> {1'b0, in_store_position} < KEPT_LIMIT);

  genvar bank;
  generate
    for (bank = 0; bank < JET_BANKS; bank = bank + 1) begin : g_bank
      a_count_limit :
      assert property (@(posedge clk) disable iff (!rst_n) store_count[bank*4+:4] <= KEPT_LIMIT);
    end
  endgenerate

  // Kept count of the new fill bank cleared by every accept
  a_new_bank_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_accept |=> store_count[in_fill_bank*4+:4] == 4'd0);

  a_carry_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) store_carry |-> $past(in_accept));

  a_map_changes_by_carry :
  assert property (@(posedge clk) disable iff (!rst_n) !store_carry |-> store_map_next == store_map);

  // Writes go to the physical bank of the fill bank, or of the frame a carry moves
  a_write_fill_bank :
  assert property (@(posedge clk) disable iff (!rst_n) in_store_write |-> write_physical == entry(
      store_map_next, in_fill_bank
  ));

  // ---------------------------------------------------------------------------
  // Bank ownership
  // ---------------------------------------------------------------------------
  // An event owns the physical bank of its logical bank from the cycle after
  // its accept to the end of its clustering. The map of that bank is fixed
  // by the carry of the same cycle.
  integer cycle_count;
  integer release_cycle[0:JET_BANKS-1];
  wire [1:0] event_physical = entry(store_map_next, previous_bank);

  integer index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
      for (index = 0; index < JET_BANKS; index = index + 1) begin
        release_cycle[index] <= -1;
      end
    end else begin
      cycle_count <= cycle_count + 1;
      if (store_carry_cycle) begin
        release_cycle[event_physical] <= cycle_count + HOLD_CYCLES;
      end
    end
  end

  a_write_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_store_write |-> cycle_count > release_cycle[write_physical]);

  a_write_not_new_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_store_write && store_carry_cycle |-> write_physical != event_physical);

  // A carried write may meet a read of the closing event's bank for this
  // region, which is disabled for that event and never used.
  a_seed_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_read_enable && in_store_write && !store_carry |-> seed_physical != write_physical);

  a_cluster_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      cluster_read_enable && in_store_write |-> cluster_physical != write_physical);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_carry :
  cover property (@(posedge clk) disable iff (!rst_n) store_carry);

  c_carry_with_write :
  cover property (@(posedge clk) disable iff (!rst_n) store_carry && in_store_write);

endmodule

/* verilator lint_on SYNCASYNCNET */

bind fu_jet_store fu_jet_store_checker #(.KEPT(KEPT)) u_checker (.*);
