// =============================================================================
// fu_formal_jet_bank_sva.sv
// Store bank ownership proof as concurrent assertions
// =============================================================================

module fu_formal_jet_bank_sva #(
    parameter REGIONS = 18,
    parameter KEPT    = 8
) (
    input wire clk,
    input wire rst_n
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COUNT_WIDTH = JET_BANKS * JET_KEPT_COUNT_WIDTH;
  localparam MAP_WIDTH = JET_BANKS * JET_BANK_WIDTH;
  localparam AGE_WIDTH = 8;
  localparam SUM_WIDTH = AGE_WIDTH + 2;
  localparam HISTORY = 3;
  localparam [AGE_WIDTH-1:0] OWNED_LAST = JET_CLUSTER_DONE_OFFSET - JET_ACCEPT_OFFSET;
  localparam [AGE_WIDTH-1:0] AGE_RELEASED = OWNED_LAST + 1;

  // The checker is bound into fu_jet_top and reads its units by name.
  wire [JET_BANK_WIDTH-1:0] in_fill_bank = u_in.in_fill_bank;
  wire in_accept = u_in.in_accept;
  wire in_event_start = u_in.in_event_start;
  // Only the bank and the enable mask of the descriptor are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [JET_DESC_WIDTH-1:0] in_event_descriptor = u_in.in_event_descriptor;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [REGIONS-1:0] in_store_write = u_in.in_store_write;
  wire [REGIONS-1:0] csr_region_enable = u_in.csr_region_enable;
  wire [REGIONS-1:0] frame_open = u_in.frame_open;
  wire [REGIONS-1:0] frame_pending = u_in.frame_pending;

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  logic [AGE_WIDTH-1:0] accept_gap[1:HISTORY];
  logic [JET_BANK_WIDTH-1:0] accept_bank[1:HISTORY];
  logic [REGIONS-1:0] accept_mask[1:HISTORY];
  logic [1:0] accepts;
  logic [SUM_WIDTH-1:0] accept_age[1:HISTORY];
  logic [JET_BANKS-1:0] owned;
  logic [REGIONS-1:0] owned_mask[JET_BANKS];
  logic accept_q;

  always_comb begin
    accept_age[1] = SUM_WIDTH'(accept_gap[1]);
    for (int back = 2; back <= HISTORY; back++) begin
      accept_age[back] = accept_age[back-1] + SUM_WIDTH'(accept_gap[back]);
    end
    for (int bank = 0; bank < JET_BANKS; bank++) begin
      owned[bank]      = 1'b0;
      owned_mask[bank] = '0;
      for (int back = 1; back <= HISTORY; back++) begin
        if (int'(accepts) >= back && accept_age[back] <= SUM_WIDTH'(OWNED_LAST)
            && int'(accept_bank[back]) == bank) begin
          owned[bank]      = 1'b1;
          owned_mask[bank] = accept_mask[back];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepts  <= 2'd0;
      accept_q <= 1'b0;
      for (int back = 1; back <= HISTORY; back++) begin
        accept_gap[back] <= AGE_RELEASED;
      end
    end else begin
      if (in_accept) begin
        accept_gap[1] <= AGE_WIDTH'(1);
        for (int back = 2; back <= HISTORY; back++) begin
          accept_gap[back] <= accept_gap[back-1];
        end
        if (accepts != 2'd3) begin
          accepts <= accepts + 2'd1;
        end
      end else if (accept_gap[1] != AGE_RELEASED) begin
        accept_gap[1] <= accept_gap[1] + AGE_WIDTH'(1);
      end
      accept_q <= in_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      accept_bank[1] <= in_fill_bank;
      accept_mask[1] <= csr_region_enable;
      for (int back = 2; back <= HISTORY; back++) begin
        accept_bank[back] <= accept_bank[back-1];
        accept_mask[back] <= accept_mask[back-1];
      end
    end
  end

  wire [JET_BANK_WIDTH-1:0] event_bank = in_fill_bank - JET_BANK_WIDTH'(1);
  wire [JET_BANK_WIDTH-1:0] new_fill_bank = in_fill_bank + JET_BANK_WIDTH'(1);
  wire [REGIONS-1:0] event_mask = owned_mask[event_bank];

  // ---------------------------------------------------------------------------
  // Live frames at the store stage
  // ---------------------------------------------------------------------------
  logic [REGIONS-1:0] span;
  logic [REGIONS-1:0] live;
  wire [REGIONS-1:0] start_p2;
  wire [REGIONS-1:0] start_p3;

  always_ff @(posedge clk) begin
    if (in_accept) begin
      span <= frame_open | frame_pending;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
    end else if (in_accept) begin
      live <= '0;
    end else if (accept_q) begin
      live <= span | start_p3;
    end else begin
      live <= live | start_p3;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties of the event
  // ---------------------------------------------------------------------------
  a_fill_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !owned[in_fill_bank]);

  a_fill_last_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepts != 2'd0 |-> accept_bank[1] == event_bank);

  a_accept_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_accept |-> accepts == 2'd0 || accept_gap[1] >= AGE_WIDTH'(JET_EVENT_INTERVAL));

  a_oldest_released :
  assert property (@(posedge clk) disable iff (!rst_n) in_accept |-> !owned[new_fill_bank]);

  a_start_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) in_event_start == accept_q);

  a_descriptor_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_event_start |-> in_event_descriptor[JET_DESC_BANK_LSB+:JET_BANK_WIDTH] == event_bank
                         && in_event_descriptor[JET_DESC_ENABLE_LSB+:REGIONS] == event_mask);

  // REGION_ENABLE of cycle C, three cycles before the accept cycle
  logic [REGIONS-1:0] region_enable_delay[1:3];

  always_ff @(posedge clk) begin
    region_enable_delay[1] <= csr_region_enable;
    region_enable_delay[2] <= region_enable_delay[1];
    region_enable_delay[3] <= region_enable_delay[2];
  end

  a_close_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_accept |-> csr_region_enable == region_enable_delay[3]);

  // ---------------------------------------------------------------------------
  // Properties of every region
  // ---------------------------------------------------------------------------
  genvar link;
  genvar owned_bank;
  generate
    for (link = 0; link < REGIONS; link = link + 1) begin : g_region
      wire [COUNT_WIDTH-1:0] count = g_store[link].u_store.store_count;
      wire [MAP_WIDTH-1:0] map = g_store[link].u_store.store_map;
      wire [JET_BANK_WIDTH-1:0] write_physical = g_store[link].u_store.write_physical;
      wire [JET_KEPT_COUNT_WIDTH-1:0] kept_count = u_in.g_keep[link].u_keep.kept_count;
      wire write = in_store_write[link];
      wire [JET_KEPT_COUNT_WIDTH-1:0] fill_count = count[in_fill_bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH];
      wire [JET_KEPT_COUNT_WIDTH-1:0] event_count = count[event_bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH];

      // Values of the cycle before, kept here because the store signals are
      // read by hierarchical name
      logic [COUNT_WIDTH-1:0] count_q;
      logic [MAP_WIDTH-1:0] map_q;
      logic [JET_BANK_WIDTH-1:0] write_physical_q;
      logic [JET_BANK_WIDTH-1:0] write_bank_q;
      logic write_q;

      always_ff @(posedge clk) begin
        count_q          <= count;
        map_q            <= map;
        write_physical_q <= write_physical;
        write_bank_q     <= in_fill_bank;
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_q <= 1'b0;
        end else begin
          write_q <= write;
        end
      end

      assign start_p2[link] = u_in.g_keep[link].u_keep.start_p2;
      assign start_p3[link] = u_in.g_keep[link].u_keep.start_p3;

      a_fill_count_live :
      assert property (@(posedge clk) disable iff (!rst_n)
          !accept_q |-> fill_count == (live[link] ? kept_count : '0));

      a_new_fill_empty :
      assert property (@(posedge clk) disable iff (!rst_n) accept_q |-> fill_count == '0);

      a_event_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          accept_q && event_mask[link] |-> event_count == kept_count);

      a_frame_live :
      assert property (@(posedge clk) disable iff (!rst_n)
          (frame_open[link] || frame_pending[link]) && !start_p2[link] && !start_p3[link]
          && !accept_q |-> live[link]);

      a_write_live :
      assert property (@(posedge clk) disable iff (!rst_n) write && !accept_q |-> live[link]);

      a_write_lands :
      assert property (@(posedge clk) disable iff (!rst_n)
          write_q |-> write_physical_q == map[write_bank_q*JET_BANK_WIDTH+:JET_BANK_WIDTH]);

      a_map_permutation :
      assert property (@(posedge clk) disable iff (!rst_n)
          ((4'b0001 << map[1:0]) | (4'b0001 << map[3:2]) | (4'b0001 << map[5:4])
           | (4'b0001 << map[7:6])) == 4'b1111);

      for (owned_bank = 0; owned_bank < JET_BANKS; owned_bank = owned_bank + 1) begin : g_bank
        wire enabled = owned_mask[owned_bank][link];
        wire [JET_BANK_WIDTH-1:0] physical = map[owned_bank*JET_BANK_WIDTH+:JET_BANK_WIDTH];
        wire [JET_KEPT_COUNT_WIDTH-1:0] bank_count = count[owned_bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH];
        wire write_owned = write && owned[owned_bank] && write_physical == physical;

        a_no_write_owned :
        assert property (@(posedge clk) disable iff (!rst_n) !(write_owned && enabled));

        a_carry_write_only :
        assert property (@(posedge clk) disable iff (!rst_n)
            write_owned |-> accept_q && JET_BANK_WIDTH'(owned_bank) == event_bank);

        wire [JET_KEPT_COUNT_WIDTH-1:0] bank_count_q = count_q[owned_bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH];
        wire [JET_BANK_WIDTH-1:0] physical_q = map_q[owned_bank*JET_BANK_WIDTH+:JET_BANK_WIDTH];

        // Checks of the edge that ended the cycle before
        logic count_check_q;
        logic map_check_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_check_q <= 1'b0;
            map_check_q   <= 1'b0;
          end else begin
            count_check_q <= owned[owned_bank];
            map_check_q   <= owned[owned_bank]
                && !(accept_q && !enabled && JET_BANK_WIDTH'(owned_bank) == event_bank);
          end
        end

        a_owned_count_holds :
        assert property (@(posedge clk) disable iff (!rst_n)
            count_check_q |-> bank_count == bank_count_q);

        a_owned_map_holds :
        assert property (@(posedge clk) disable iff (!rst_n) map_check_q |-> physical == physical_q);
      end
    end
  endgenerate

endmodule

bind fu_jet_top fu_formal_jet_bank_sva #(
    .REGIONS(REGIONS),
    .KEPT   (KEPT)
) u_formal_bank_sva (
    .clk  (clk),
    .rst_n(rst_n_sync)
);
