// =============================================================================
// fu_vtx_cover.sv
// Test plan cover points of the vertex finder
// =============================================================================
// Each labelled cover of this file is a test plan cover point, and the
// comment line above its label is its description in the coverage report.
`include "fu_vtx_defaults.vh"

// One file holds the cover modules of every unit
/* verilator lint_off DECLFILENAME */

// -----------------------------------------------------------------------------
// Link framing and event close
// -----------------------------------------------------------------------------
module fu_vtx_in_cover #(
    parameter TRACK_LINKS = `FU_VTX_TRACK_LINKS
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   csr_enable,
    input wire                   csr_enable_set,
    input wire [TRACK_LINKS-1:0] word_valid_p1,
    input wire [TRACK_LINKS-1:0] word_header_p1,
    input wire [TRACK_LINKS-1:0] frame_pending,
    input wire [TRACK_LINKS-1:0] frame_drop_p1,
    input wire [TRACK_LINKS-1:0] frame_framing_error_p1,
    input wire [TRACK_LINKS-1:0] frame_capacity_error_p1,
    input wire [TRACK_LINKS-1:0] frame_range_error_p1,
    input wire                   close_take_p1,
    input wire                   close_accept_p1,
    input wire                   close_reject_p1,
    input wire                   in_accept,
    input wire                   in_close,
    input wire                   in_error_framing
);

  reg [6:0] since_accept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_accept <= 7'd127;
    end else if (in_accept) begin
      since_accept <= 7'd1;
    end else if (since_accept != 7'd127) begin
      since_accept <= since_accept + 7'd1;
    end
  end

  // Accepts 63 cycles apart
  c_accept_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) in_accept && since_accept == 7'd63);

  // Close discarded for spacing
  c_close_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) close_reject_p1);

  // Close taken, ENABLE already clear
  c_close_enable_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) close_accept_p1 && !csr_enable);

  // All pending, ENABLE clear
  c_pending_while_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) (&frame_pending) && !csr_enable && !close_take_p1);

  // Replaced frame or lost tlast
  c_framing_header :
  cover property (@(posedge clk) disable iff (!rst_n) |frame_framing_error_p1);

  // Older pending frame discarded
  c_framing_older :
  cover property (@(posedge clk) disable iff (!rst_n) (|frame_drop_p1) && !csr_enable_set);

  // Several older frames at once
  c_framing_older_several :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(frame_drop_p1) && !csr_enable_set);

  // Framing pulse in close cycle
  c_framing_at_close :
  cover property (@(posedge clk) disable iff (!rst_n) in_close && in_error_framing);

  // Extra word past capacity
  c_capacity :
  cover property (@(posedge clk) disable iff (!rst_n) |frame_capacity_error_p1);

  // Out-of-range word
  c_range :
  cover property (@(posedge clk) disable iff (!rst_n) |frame_range_error_p1);

  // Header in the ENABLE edge cycle
  c_enable_header :
  cover property (@(posedge clk) disable iff (!rst_n) csr_enable_set && |(word_valid_p1 & word_header_p1));

  // Object in the ENABLE edge cycle
  c_enable_object :
  cover property (@(posedge clk) disable iff (!rst_n) csr_enable_set && |(word_valid_p1 & ~word_header_p1));

  // Older discard due after ENABLE
  c_enable_older :
  cover property (@(posedge clk) disable iff (!rst_n) csr_enable_set && |frame_drop_p1);

endmodule

// -----------------------------------------------------------------------------
// Partial histogram
// -----------------------------------------------------------------------------
module fu_vtx_hist_cover (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              select_h0,
    input wire                              hit_h0,
    input wire [VTX_HIST_ADDRESS_WIDTH-1:0] in_hist_word,
    input wire [          VTX_PT_WIDTH-1:0] in_hist_pt,
    input wire [          VTX_PT_WIDTH-1:0] csr_pt_cap,
    input wire [       VTX_PARTIAL_WIDTH:0] increment_h0,
    input wire                              op_valid_h1,
    input wire                              op_forward_h1,
    input wire [             VTX_BANKS-1:0] rmw_touched_h1,
    input wire                              clear_h0,
    input wire                              cancel_h1,
    input wire                              write_h1,
    input wire                              saturated_h1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [VTX_HIST_ADDRESS_WIDTH-1:0] LAST_WORD = VTX_HIST_WORDS - 1;

  // Same word in consecutive cycles
  c_hist_forward :
  cover property (@(posedge clk) disable iff (!rst_n) select_h0 && hit_h0);

  // Touched word read back
  c_hist_read_touched :
  cover property (@(posedge clk) disable iff (!rst_n) op_valid_h1 && !op_forward_h1 && |rmw_touched_h1);

  // Header cancels a write
  c_hist_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) op_valid_h1 && cancel_h1);

  // Header, closed event write lands
  c_hist_land_at_header :
  cover property (@(posedge clk) disable iff (!rst_n) clear_h0 && write_h1);

  // Partial bin saturates
  c_hist_saturate :
  cover property (@(posedge clk) disable iff (!rst_n) write_h1 && saturated_h1);

  // Weight limited by PT_CAP
  c_hist_capped :
  cover property (@(posedge clk) disable iff (!rst_n) select_h0 && in_hist_pt > csr_pt_cap);

  // Weight of 4,096 or more
  c_hist_weight_large :
  cover property (@(posedge clk) disable iff (!rst_n) select_h0 && increment_h0[VTX_PARTIAL_WIDTH]);

  // Track in the last word
  c_hist_last_word :
  cover property (@(posedge clk) disable iff (!rst_n) select_h0 && in_hist_word == LAST_WORD);

endmodule

// -----------------------------------------------------------------------------
// Peak search
// -----------------------------------------------------------------------------
module fu_vtx_peak_cover (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          done_load,
    input wire                          group_start,
    input wire                          minimum_zero,
    input wire [  VTX_WINDOW_WIDTH-1:0] event_window,
    input wire [     VTX_SUM_WIDTH-1:0] top_sum0,
    input wire [     VTX_SUM_WIDTH-1:0] top_sum1,
    input wire [VTX_POSITION_WIDTH-1:0] top_position0,
    input wire [VTX_POSITION_WIDTH-1:0] top_position1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [VTX_POSITION_WIDTH:0] BIN_COUNT = VTX_BINS;

  wire [VTX_POSITION_WIDTH:0] last_position = BIN_COUNT - {{(VTX_POSITION_WIDTH - VTX_WINDOW_WIDTH + 1) {1'b0}},
                                                           event_window};
  wire valid0 = |top_sum0;
  wire valid1 = |top_sum1;

  // No vertex
  c_peak_none :
  cover property (@(posedge clk) disable iff (!rst_n) done_load && !valid0);

  // One vertex only
  c_peak_one :
  cover property (@(posedge clk) disable iff (!rst_n) done_load && valid0 && !valid1);

  // Two vertices
  c_peak_two :
  cover property (@(posedge clk) disable iff (!rst_n) done_load && valid1);

  // Equal sums of both vertices
  c_peak_tie :
  cover property (@(posedge clk) disable iff (!rst_n) done_load && valid1 && top_sum0 == top_sum1);

  // Vertex at position zero
  c_peak_first_position :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_load && ((valid0 && top_position0 == 0) || (valid1 && top_position1 == 0)));

  // Vertex at the last position
  c_peak_last_position :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_load && ((valid0 && {1'b0, top_position0} == last_position)
                    || (valid1 && {1'b0, top_position1} == last_position)));

  // Window 1
  c_window_1 :
  cover property (@(posedge clk) disable iff (!rst_n) done_load && event_window == 3'd1);

  // Window 2
  c_window_2 :
  cover property (@(posedge clk) disable iff (!rst_n) done_load && event_window == 3'd2);

  // Window 3
  c_window_3 :
  cover property (@(posedge clk) disable iff (!rst_n) done_load && event_window == 3'd3);

  // Window 4
  c_window_4 :
  cover property (@(posedge clk) disable iff (!rst_n) done_load && event_window == 3'd4);

  // VERTEX_MIN_SUM of zero
  c_minimum_zero :
  cover property (@(posedge clk) disable iff (!rst_n) group_start && minimum_zero);

endmodule

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
module fu_vtx_csr_cover (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      apb_pwrite,
    input wire                      apb_pready,
    input wire                      sample,
    input wire                      mapped,
    input wire                      hit_staging,
    input wire                      hit_window,
    input wire                      window_bad,
    input wire                      commit_pending,
    input wire                      commit_request,
    input wire                      commit_apply,
    input wire                      in_accept,
    input wire                      idle,
    input wire                      irq,
    input wire [VTX_FLAG_WIDTH-1:0] sticky_set,
    input wire [VTX_FLAG_WIDTH-1:0] sticky_clear,
    input wire [               1:0] flight_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg [1:0] since_reset;
  reg       reset_seen;
  reg       flight_before;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 2'd0;
    end else if (since_reset != 2'd3) begin
      since_reset <= since_reset + 2'd1;
    end
  end

  // Sampled without reset, so the edge at which a reset is first seen still
  // sees the count of the cycle before it. Until an edge has seen the reset
  // low the count is the simulator's initial value, so it is not taken.
  initial reset_seen = 1'b0;
  initial flight_before = 1'b0;

  always @(posedge clk) begin
    reset_seen    <= reset_seen || !rst_n;
    flight_before <= reset_seen && rst_n && (flight_count != 2'd0);
  end

  // Commit at an accept edge
  c_commit_accept :
  cover property (@(posedge clk) disable iff (!rst_n) commit_apply && in_accept);

  // Commit while idle
  c_commit_idle :
  cover property (@(posedge clk) disable iff (!rst_n) commit_apply && !in_accept && idle);

  // COMMIT write absorbed at accept
  c_commit_absorbed_accept :
  cover property (@(posedge clk) disable iff (!rst_n) commit_apply && commit_request && in_accept);

  // COMMIT write absorbed while idle
  c_commit_absorbed_idle :
  cover property (@(posedge clk) disable iff (!rst_n) commit_apply && commit_request && !in_accept);

  // COMMIT write at accept, none pending
  c_commit_request_at_accept :
  cover property (@(posedge clk) disable iff (!rst_n) commit_request && !commit_pending && in_accept);

  // Second COMMIT while pending
  c_commit_repeated :
  cover property (@(posedge clk) disable iff (!rst_n) commit_request && commit_pending && !commit_apply);

  // Staging write refused, pending
  c_refused_pending :
  cover property (@(posedge clk) disable iff (!rst_n) sample && apb_pwrite && hit_staging && commit_pending);

  // Staging write refused at apply
  c_refused_at_apply :
  cover property (@(posedge clk) disable iff (!rst_n)
      sample && apb_pwrite && hit_staging && commit_apply);

  // WINDOW value refused
  c_refused_window :
  cover property (@(posedge clk) disable iff (!rst_n) sample && apb_pwrite && hit_window && window_bad);

  // Unmapped address
  c_address_error :
  cover property (@(posedge clk) disable iff (!rst_n) sample && !mapped);

  // Access completes after reset
  c_access_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) apb_pready && since_reset == 2'd1);

  // Sticky set and clear together
  c_sticky_set_clear :
  cover property (@(posedge clk) disable iff (!rst_n) |(sticky_set & sticky_clear));

  // Interrupt raised
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

  // Two events in flight
  c_two_events_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) flight_count == 2'd2);

  // Reset with an event in flight
  c_reset_in_flight :
  cover property (@(posedge clk) !rst_n && flight_before);

endmodule

// -----------------------------------------------------------------------------
// Output frames
// -----------------------------------------------------------------------------
module fu_vtx_out_cover (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      out_event_done,
    input wire [VTX_FLAG_WIDTH-1:0] out_event_flags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Event flagged CAPACITY
  c_flag_capacity :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_flags[VTX_FLAG_CAPACITY]);

  // Event flagged RANGE
  c_flag_range :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_flags[VTX_FLAG_RANGE]);

  // Event flagged FRAMING
  c_flag_framing :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_flags[VTX_FLAG_FRAMING]);

  // Event flagged DISCARD
  c_flag_discard :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_flags[VTX_FLAG_DISCARD]);

  // Event flagged HIST_SATURATE
  c_flag_saturate :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_event_done && out_event_flags[VTX_FLAG_HIST_SATURATE]);

  // Event with every flag clear
  c_flag_none :
  cover property (@(posedge clk) disable iff (!rst_n) out_event_done && out_event_flags == '0);

endmodule

bind fu_vtx_in fu_vtx_in_cover #(.TRACK_LINKS(TRACK_LINKS)) u_cover (.*);
bind fu_vtx_hist fu_vtx_hist_cover u_cover (.*);
bind fu_vtx_peak fu_vtx_peak_cover u_cover (.*);
bind fu_vtx_csr fu_vtx_csr_cover u_cover (.*);
bind fu_vtx_out fu_vtx_out_cover u_cover (.*);
