// =============================================================================
// fu_jet_in_checker.sv
// Bound assertions for region framing and event close
// =============================================================================
`include "fu_jet_defaults.vh"

// Waivers: the checkers of the submodules of fu_jet_in share this file, and
// the asynchronous reset of the design also disables the assertions.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off SYNCASYNCNET */

module fu_jet_in_checker #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  enable_p2,
    input wire                                  csr_enable_set,
    input wire [                   REGIONS-1:0] csr_region_enable,
    input wire [                   REGIONS-1:0] region_enable_p2,
    input wire [                   REGIONS-1:0] frame_open,
    input wire [                   REGIONS-1:0] frame_pending,
    input wire [REGIONS*JET_EVENT_ID_WIDTH-1:0] frame_id,
    input wire [                   REGIONS-1:0] frame_take_p1,
    input wire [                   REGIONS-1:0] frame_drop_p1,
    input wire                                  newest_present,
    input wire [        JET_EVENT_ID_WIDTH-1:0] newest_id,
    input wire [        JET_EVENT_ID_WIDTH-1:0] match_id,
    input wire                                  close_take_p1,
    input wire                                  in_accept,
    input wire                                  in_event_start,
    input wire [            JET_BANK_WIDTH-1:0] in_fill_bank,
    // Only the bank, kept total and enable mask fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [            JET_DESC_WIDTH-1:0] in_event_descriptor,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                                  in_discard,
    input wire [                   REGIONS-1:0] in_store_write,
    input wire [                   REGIONS-1:0] in_store_clear,
    input wire [                   REGIONS-1:0] frame_start_p1,
    input wire                                  in_error_capacity,
    input wire                                  in_error_range,
    input wire                                  in_error_framing,
    input wire                                  in_error_order,
    input wire                                  in_error_region_flag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Pending set
  // ---------------------------------------------------------------------------
  wire [REGIONS-1:0] present = frame_pending & csr_region_enable;
  wire [REGIONS-1:0] newest_holder;
  wire [REGIONS-1:0] same_as_newest;
  wire [REGIONS-1:0] close_ready;

  genvar link;
  generate
    for (link = 0; link < REGIONS; link = link + 1) begin : g_link
      wire [JET_EVENT_ID_WIDTH-1:0] id = frame_id[link*JET_EVENT_ID_WIDTH+:JET_EVENT_ID_WIDTH];

      assign newest_holder[link] = present[link] && (id == newest_id);
      assign same_as_newest[link] = !present[link] || (id == newest_id);
      assign close_ready[link] = !region_enable_p2[link] || (frame_pending[link] && id == match_id);

      a_one_state :
      assert property (@(posedge clk) disable iff (!rst_n) !(frame_open[link] && frame_pending[link]));

      a_drop_enabled_older :
      assert property (@(posedge clk) disable iff (!rst_n)
          frame_drop_p1[link] |-> present[link] && id != newest_id);

      a_take_same_id :
      assert property (@(posedge clk) disable iff (!rst_n)
          frame_take_p1[link] |-> close_take_p1 && frame_pending[link] && id == match_id);

      // The close takes the pending frame of a disabled link with the same ID
      a_take_every_same_id :
      assert property (@(posedge clk) disable iff (!rst_n)
          close_take_p1 && frame_pending[link] && id == match_id |-> frame_take_p1[link]);

      a_write_or_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_store_write[link] && in_store_clear[link] |-> in_event_start);

      // The cycle after an accept carries no header clear
      a_carry_not_header :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_event_start && in_store_clear[link] |-> !$past(
          frame_start_p1[link], 2
      ));
    end
  endgenerate

  a_newest_present :
  assert property (@(posedge clk) disable iff (!rst_n) newest_present == (|present));

  a_newest_is_present :
  assert property (@(posedge clk) disable iff (!rst_n) newest_present |-> |newest_holder);

  // A pending set of one ID never loses a frame for age
  a_no_drop_with_one_id :
  assert property (@(posedge clk) disable iff (!rst_n) &same_as_newest |-> frame_drop_p1 == '0);

  // ---------------------------------------------------------------------------
  // Close and accept
  // ---------------------------------------------------------------------------
  integer accept_age;
  reg     accept_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_age  <= 0;
      accept_seen <= 1'b0;
    end else begin
      accept_age <= in_accept ? 1 : accept_age + 1;
      if (in_accept) begin
        accept_seen <= 1'b1;
      end
    end
  end

  a_no_close_without_regions :
  assert property (@(posedge clk) disable iff (!rst_n) close_take_p1 |-> region_enable_p2 != '0);

  a_take_complete_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_take_p1 |-> (&close_ready) && enable_p2 && !csr_enable_set);

  a_accept_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) in_accept |-> $past(close_take_p1));

  a_accept_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_accept && accept_seen |-> accept_age >= JET_EVENT_INTERVAL);

  a_discard_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) in_discard |-> $past(
      close_take_p1, 2
  ) && !$past(
      in_accept
  ));

  a_take_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_take_p1 |-> ##2 in_event_start || in_discard);

  a_start_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) in_accept |=> in_event_start);

  a_start_has_accept :
  assert property (@(posedge clk) disable iff (!rst_n) in_event_start |-> $past(in_accept));

  a_bank_advances :
  assert property (@(posedge clk) disable iff (!rst_n) in_accept |=> in_fill_bank == $past(
      in_fill_bank
  ) + 1'b1);

  a_bank_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !in_accept |=> in_fill_bank == $past(
      in_fill_bank
  ));

  a_descriptor_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_event_start |-> in_event_descriptor[JET_DESC_BANK_LSB+:JET_BANK_WIDTH]
                         == in_fill_bank - 1'b1);

  a_descriptor_kept_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_event_start |-> in_event_descriptor[JET_DESC_KEPT_LSB+:JET_KEPT_TOTAL_WIDTH] == '0);

  a_descriptor_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_event_start |-> in_event_descriptor[JET_DESC_ENABLE_LSB+:REGIONS]
                         == $past(
      csr_region_enable
  ));

  a_pulses_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        close_take_p1,
        in_accept,
        in_event_start,
        in_discard,
        in_fill_bank,
        in_store_write,
        in_store_clear,
        in_error_capacity,
        in_error_range,
        in_error_framing,
        in_error_order,
        in_error_region_flag
      }
  ));

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_accept && accept_seen && accept_age == JET_EVENT_INTERVAL);

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n) in_discard);

  c_older_drop :
  cover property (@(posedge clk) disable iff (!rst_n) |frame_drop_p1);

  c_disabled_take :
  cover property (@(posedge clk) disable iff (!rst_n) |(frame_take_p1 & ~region_enable_p2));

  c_carry :
  cover property (@(posedge clk) disable iff (!rst_n) in_event_start && |in_store_clear);

endmodule

// =============================================================================
// Frame tracker of one link
// =============================================================================
module fu_jet_in_frame_checker (
    input wire       clk,
    input wire       rst_n,
    input wire       frame_take,
    input wire       frame_drop,
    input wire       frame_flush,
    input wire       frame_open,
    input wire       frame_pending,
    input wire [5:0] accepted,
    input wire       frame_start,
    input wire       frame_keep,
    input wire       frame_continue,
    input wire       word_valid,
    input wire       word_last
);

  a_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_open && frame_pending));

  a_capacity_limit :
  assert property (@(posedge clk) disable iff (!rst_n) accepted <= 6'd32);

  a_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n) frame_take |-> frame_pending);

  a_drop_pending :
  assert property (@(posedge clk) disable iff (!rst_n) frame_drop |-> frame_pending);

  a_flush_silent :
  assert property (@(posedge clk) disable iff (!rst_n) frame_flush |-> !frame_start && !frame_keep);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) frame_flush |=> !frame_open && !frame_pending);

  a_start_or_continue :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_start && frame_continue));

  a_last_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frame_start || frame_keep) && word_valid && word_last |=> frame_pending);

endmodule

// =============================================================================
// Store stage of one link
// =============================================================================
module fu_jet_in_keep_checker #(
    parameter KEPT = `FU_JET_KEPT
) (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] kept_count,
    input wire       keep_write,
    input wire       keep_clear,
    input wire       event_start,
    input wire       start_p3
);

  localparam [3:0] KEPT_LIMIT = KEPT[3:0];

  a_kept_limit :
  assert property (@(posedge clk) disable iff (!rst_n) kept_count <= KEPT_LIMIT);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) keep_write |-> kept_count < KEPT_LIMIT);

  a_carry_without_header :
  assert property (@(posedge clk) disable iff (!rst_n) event_start && keep_clear |-> !start_p3);

  a_carry_has_candidates :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_start && keep_clear |-> kept_count != 4'd0);

endmodule

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on DECLFILENAME */

bind fu_jet_in fu_jet_in_checker #(
    .REGIONS(REGIONS),
    .KEPT   (KEPT)
) u_checker (.*);

bind fu_jet_in_frame fu_jet_in_frame_checker u_checker (.*);

bind fu_jet_in_keep fu_jet_in_keep_checker #(.KEPT(KEPT)) u_checker (.*);
