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
    input wire        in_store_clear,
    input wire [ 2:0] in_store_position,
    input wire [41:0] in_store_data,
    input wire [ 1:0] in_fill_bank,
    input wire        in_accept,
    input wire        seed_read_enable,
    input wire [ 1:0] seed_read_bank,
    input wire [ 2:0] seed_read_position,
    input wire        cluster_read_enable,
    input wire [ 1:0] cluster_read_bank,
    input wire [ 2:0] cluster_read_position,
    input wire [41:0] store_seed_data,
    input wire [41:0] store_cluster_data,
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
  // Carry
  // ---------------------------------------------------------------------------
  // A clear in the cycle after an accept marks a frame that spans the edge.
  // The map and count it asks for are registered and compared with |-> in
  // the next cycle, since $past and |=> in Verilator 5.052 can read the copy
  // of another generate block.
  function [7:0] swapped;
    input [7:0] map;
    input [1:0] first;
    input [1:0] second;
    reg [7:0] result;
    begin
      result              = map;
      result[first*2+:2]  = map[second*2+:2];
      result[second*2+:2] = map[first*2+:2];
      swapped             = result;
    end
  endfunction

  reg        accept_q;
  reg        carry_check_q;
  reg        map_check_q;
  reg  [1:0] carry_bank_q;
  reg  [3:0] carry_count_q;
  reg  [7:0] carry_map_q;

  wire       carry_marked = accept_q && in_store_clear;
  wire [1:0] old_bank = in_fill_bank - 2'd1;
  wire [3:0] old_count = store_count[old_bank*4+:4];
  wire [3:0] carried_count = in_store_write ? {1'b0, in_store_position} + 4'd1 : old_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q      <= 1'b0;
      carry_check_q <= 1'b0;
      map_check_q   <= 1'b0;
    end else begin
      accept_q      <= in_accept;
      carry_check_q <= carry_marked;
      map_check_q   <= accept_q;
    end
  end

  always @(posedge clk) begin
    carry_bank_q  <= in_fill_bank;
    carry_count_q <= carried_count;
    carry_map_q   <= carry_marked ? swapped(store_map, in_fill_bank, old_bank) : store_map;
  end

  // A marked frame has kept a candidate in the old fill bank
  a_carry_frame_kept :
  assert property (@(posedge clk) disable iff (!rst_n) carry_marked && !in_store_write |-> old_count != 4'd0);

  a_carry_taken :
  assert property (@(posedge clk) disable iff (!rst_n) carry_marked |-> store_carry);

  a_carry_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      carry_check_q |-> store_count[carry_bank_q*4+:4] == carry_count_q);

  // Old and new fill bank swap their physical banks, the others keep theirs
  a_carry_map :
  assert property (@(posedge clk) disable iff (!rst_n) map_check_q |-> store_map == carry_map_q);

  // ---------------------------------------------------------------------------
  // Contents
  // ---------------------------------------------------------------------------
  // The words of each logical bank as the kept counts describe them, written
  // at the fill bank and moved whole by a carry. After a carry the old fill
  // bank's count is stale until the bank is cleared, because its region is
  // disabled for the closing event and its reads are ignored.
  reg [41:0] logical_data[0:JET_BANKS*8-1];
  reg [7:0] logical_written[0:JET_BANKS-1];
  reg [3:0] logical_stale;
  reg [3:0] logical_carried;
  reg [7:0] written_next[0:JET_BANKS-1];
  reg [3:0] stale_next;
  reg [3:0] carried_next;

  wire [7:0] fill_written = carry_marked ? logical_written[old_bank] : logical_written[in_fill_bank];
  wire [1:0] new_bank = in_fill_bank + 2'd1;

  integer next_index;
  always @* begin
    for (next_index = 0; next_index < JET_BANKS; next_index = next_index + 1) begin
      written_next[next_index] = logical_written[next_index];
    end
    stale_next   = logical_stale;
    carried_next = logical_carried;
    if (carry_marked) begin
      written_next[in_fill_bank] = logical_written[old_bank];
      stale_next[in_fill_bank]   = 1'b0;
      carried_next[in_fill_bank] = 1'b1;
      written_next[old_bank]     = 8'd0;
      stale_next[old_bank]       = 1'b1;
      carried_next[old_bank]     = 1'b0;
    end else if (in_store_clear) begin
      written_next[in_fill_bank] = 8'd0;
      stale_next[in_fill_bank]   = 1'b0;
      carried_next[in_fill_bank] = 1'b0;
    end
    if (in_accept) begin
      written_next[new_bank] = 8'd0;
      stale_next[new_bank]   = 1'b0;
      carried_next[new_bank] = 1'b0;
    end
    if (in_store_write) begin
      written_next[in_fill_bank][in_store_position] = 1'b1;
    end
  end

  integer logical_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logical_stale   <= 4'd0;
      logical_carried <= 4'd0;
      for (logical_index = 0; logical_index < JET_BANKS; logical_index = logical_index + 1) begin
        logical_written[logical_index] <= 8'd0;
      end
    end else begin
      logical_stale   <= stale_next;
      logical_carried <= carried_next;
      for (logical_index = 0; logical_index < JET_BANKS; logical_index = logical_index + 1) begin
        logical_written[logical_index] <= written_next[logical_index];
      end
    end
  end

  // A write of the carry cycle lands after the moved words
  integer slot;
  always @(posedge clk) begin
    if (carry_marked) begin
      for (slot = 0; slot < 8; slot = slot + 1) begin
        logical_data[in_fill_bank*8+slot] <= logical_data[old_bank*8+slot];
      end
    end
    if (in_store_write) begin
      logical_data[in_fill_bank*8+in_store_position] <= in_store_data;
    end
  end

  // Positions below a kept count that were not written since the bank's clear
  reg [3:0] count_unwritten;
  integer count_index;
  always @* begin
    for (count_index = 0; count_index < JET_BANKS; count_index = count_index + 1) begin
      count_unwritten[count_index] = !logical_stale[count_index]
          && |((9'd1 << store_count[count_index*4+:4]) - 9'd1 & ~{1'b0, logical_written[count_index]});
    end
  end

  a_count_written :
  assert property (@(posedge clk) disable iff (!rst_n) count_unwritten == 4'd0);

  // Each write takes a position not written since the bank's clear
  a_write_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) in_store_write |-> !fill_written[in_store_position]);

  // Read data of the words written, one cycle after the read
  reg        seed_check_q;
  reg        seed_carried_q;
  reg        cluster_check_q;
  reg [41:0] seed_expected_q;
  reg [41:0] cluster_expected_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_check_q    <= 1'b0;
      seed_carried_q  <= 1'b0;
      cluster_check_q <= 1'b0;
    end else begin
      seed_check_q <= seed_read_enable && logical_written[seed_read_bank][seed_read_position];
      seed_carried_q <= logical_carried[seed_read_bank];
      cluster_check_q <= cluster_read_enable
          && logical_written[cluster_read_bank][cluster_read_position];
    end
  end

  always @(posedge clk) begin
    seed_expected_q    <= logical_data[seed_read_bank*8+seed_read_position];
    cluster_expected_q <= logical_data[cluster_read_bank*8+cluster_read_position];
  end

  a_seed_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) seed_check_q |-> store_seed_data == seed_expected_q);

  a_cluster_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      cluster_check_q |-> store_cluster_data == cluster_expected_q);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_carry :
  cover property (@(posedge clk) disable iff (!rst_n) store_carry);

  c_carry_with_write :
  cover property (@(posedge clk) disable iff (!rst_n) store_carry && in_store_write);

  c_carried_word_read :
  cover property (@(posedge clk) disable iff (!rst_n) seed_check_q && seed_carried_q);

endmodule

/* verilator lint_on SYNCASYNCNET */

bind fu_jet_store fu_jet_store_checker #(.KEPT(KEPT)) u_checker (.*);
