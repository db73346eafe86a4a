// =============================================================================
// fu_vtx_in_checker.sv
// Bound assertions for link framing and event close
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_in_checker #(
    parameter TRACK_LINKS = `FU_VTX_TRACK_LINKS
) (
    input wire                                          clk,
    input wire                                          rst_n,
    input wire                                          enable_p2,
    input wire [                       TRACK_LINKS-1:0] frame_pending,
    input wire [    TRACK_LINKS*VTX_EVENT_ID_WIDTH-1:0] frame_id,
    input wire [                       TRACK_LINKS-1:0] frame_drop_p1,
    input wire                                          newest_present,
    input wire [                VTX_EVENT_ID_WIDTH-1:0] newest_id,
    input wire                                          close_take_p1,
    input wire [                       TRACK_LINKS-1:0] in_hist_object,
    input wire [                       TRACK_LINKS-1:0] in_hist_header,
    input wire [TRACK_LINKS*VTX_HIST_ADDRESS_WIDTH-1:0] in_hist_word,
    input wire [        TRACK_LINKS*VTX_LANE_WIDTH-1:0] in_hist_lane,
    input wire                                          in_fill_bank,
    input wire                                          in_accept,
    input wire                                          in_close,
    input wire                                          in_close_bank,
    input wire [              VTX_FRONT_FLAG_WIDTH-1:0] in_close_flags,
    input wire                                          in_error_capacity,
    input wire                                          in_error_range,
    input wire                                          in_error_framing,
    input wire                                          in_discard
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Pending set
  // ---------------------------------------------------------------------------
  wire [TRACK_LINKS-1:0] newest_holder;
  wire [TRACK_LINKS-1:0] same_id;

  genvar link;
  generate
    for (link = 0; link < TRACK_LINKS; link = link + 1) begin : g_link
      wire [VTX_EVENT_ID_WIDTH-1:0] id = frame_id[link*VTX_EVENT_ID_WIDTH+:VTX_EVENT_ID_WIDTH];
      wire [VTX_HIST_ADDRESS_WIDTH-1:0] word =
          in_hist_word[link*VTX_HIST_ADDRESS_WIDTH+:VTX_HIST_ADDRESS_WIDTH];
      wire [VTX_LANE_WIDTH-1:0] lane = in_hist_lane[link*VTX_LANE_WIDTH+:VTX_LANE_WIDTH];

      assign newest_holder[link] = frame_pending[link] && (id == newest_id);
      assign same_id[link] = !frame_pending[link] || (id == newest_id);

      a_drop_only_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          frame_drop_p1[link] |-> frame_pending[link] && id != newest_id);

      a_hist_one_kind :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(in_hist_object[link] && in_hist_header[link]));

      a_hist_address :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_hist_object[link] |-> word < VTX_HIST_WORDS && lane < VTX_LANES
                                   && word * VTX_LANES + lane < VTX_BINS);
    end
  endgenerate

  a_newest_present :
  assert property (@(posedge clk) disable iff (!rst_n) newest_present == (|frame_pending));

  a_newest_is_pending :
  assert property (@(posedge clk) disable iff (!rst_n) newest_present |-> |newest_holder);

  // A pending set of one ID never loses a frame for age.
  a_no_drop_with_one_id :
  assert property (@(posedge clk) disable iff (!rst_n) &same_id |-> frame_drop_p1 == '0);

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

  a_take_complete_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_take_p1 |-> (&frame_pending) && (&same_id) && enable_p2);

  a_take_without_drop :
  assert property (@(posedge clk) disable iff (!rst_n) close_take_p1 |-> frame_drop_p1 == '0);

  a_accept_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) in_accept |-> $past(close_take_p1));

  a_accept_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_accept && accept_seen |-> accept_age >= VTX_EVENT_INTERVAL);

  a_discard_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) in_discard |-> $past(
      close_take_p1, 2
  ) && !$past(
      in_accept
  ));

  a_take_decided :
  assert property (@(posedge clk) disable iff (!rst_n) close_take_p1 |-> ##2 in_close || in_discard);

  a_close_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) in_accept |=> in_close);

  a_close_has_accept :
  assert property (@(posedge clk) disable iff (!rst_n) in_close |-> $past(in_accept));

  a_bank_flips_at_accept :
  assert property (@(posedge clk) disable iff (!rst_n) in_accept |=> in_fill_bank != $past(
      in_fill_bank
  ));

  a_bank_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !in_accept |=> in_fill_bank == $past(
      in_fill_bank
  ));

  a_close_bank_filled :
  assert property (@(posedge clk) disable iff (!rst_n) in_close |-> in_close_bank != in_fill_bank);

  a_pulses_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        in_accept,
        in_close,
        in_discard,
        in_error_capacity,
        in_error_range,
        in_error_framing,
        in_hist_object,
        in_hist_header,
        in_fill_bank
      }
  ));

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_accept && accept_seen && accept_age == VTX_EVENT_INTERVAL);

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n) in_discard);

  c_older_drop :
  cover property (@(posedge clk) disable iff (!rst_n) |frame_drop_p1);

  c_framing_flag :
  cover property (@(posedge clk) disable iff (!rst_n) in_close && in_close_flags[VTX_FLAG_FRAMING]);

  c_discard_flag :
  cover property (@(posedge clk) disable iff (!rst_n) in_close && in_close_flags[VTX_FLAG_DISCARD]);

  c_capacity_flag :
  cover property (@(posedge clk) disable iff (!rst_n) in_close && in_close_flags[VTX_FLAG_CAPACITY]);

endmodule

// =============================================================================
// Frame tracker of one link
// =============================================================================
module fu_vtx_in_frame_checker #(
    parameter LINK_TRACKS = `FU_VTX_LINK_TRACKS
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       frame_take,
    input wire                       frame_drop,
    input wire                       frame_flush,
    input wire                       frame_open,
    input wire                       frame_pending,
    input wire [VTX_COUNT_WIDTH-1:0] frame_count,
    input wire                       frame_start,
    input wire                       frame_keep
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  a_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_open && frame_pending));

  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) frame_count <= LINK_TRACKS);

  a_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n) frame_take |-> frame_pending);

  a_drop_pending :
  assert property (@(posedge clk) disable iff (!rst_n) frame_drop |-> frame_pending);

  a_flush_silent :
  assert property (@(posedge clk) disable iff (!rst_n) frame_flush |-> !frame_start && !frame_keep);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) frame_flush |=> !frame_open && !frame_pending);

endmodule

bind fu_vtx_in fu_vtx_in_checker #(.TRACK_LINKS(TRACK_LINKS)) u_checker (.*);

bind fu_vtx_in_frame fu_vtx_in_frame_checker #(.LINK_TRACKS(LINK_TRACKS)) u_checker (.*);
