// =============================================================================
// fu_esum_checker.sv
// Bound assertions for the energy sum unit
// =============================================================================
`include "fu_defaults.vh"

module fu_esum_checker #(
    parameter HADRONIC   = `FU_HADRONIC,
    parameter EM         = `FU_EM,
    parameter PAIR_UNITS = `FU_PAIR_UNITS
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   link_start,
    input wire [           70:0] link_descriptor,
    input wire                   link_result_valid,
    input wire                   esum_done,
    input wire [           70:0] esum_descriptor,
    input wire [            5:0] esum_neutral_count,
    input wire [HADRONIC+EM-1:0] esum_neutral_keep,
    input wire [HADRONIC+EM-1:0] esum_neutral_reference,
    input wire [           10:0] esum_status_set,
    input wire                   esum_gain_read_enable,
    input wire                   esum_hadronic_read_enable,
    input wire                   esum_em_read_enable,
    input wire                   puppi_neutral_read_enable,
    input wire                   puppi_neutral_read_bank,
    input wire                   puppi_forward_read_enable,
    input wire                   puppi_forward_read_bank,
    input wire                   stream_window,
    input wire                   accumulate_valid_r,
    input wire                   accumulate_bank_r,
    input wire                   scan_read_x0,
    input wire                   scan_active,
    input wire [           70:0] scan_descriptor,
    input wire                   neutral_x6,
    input wire                   list_bank,
    input wire [            5:0] neutral_position
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NEUTRALS = HADRONIC + EM;
  localparam KEEP_LIMIT = 2 * PAIR_UNITS;
  localparam FORWARD_REFERENCE_LIMIT = 30;
  localparam REFERENCE_LIMIT = (FORWARD_REFERENCE_LIMIT < KEEP_LIMIT) ? FORWARD_REFERENCE_LIMIT
                                                                     : KEEP_LIMIT;
  localparam DONE_DELAY = ESUM_DONE_OFFSET - LINK_START_OFFSET;

  // ---------------------------------------------------------------------------
  // Event spacing
  // ---------------------------------------------------------------------------
  integer start_gap;
  integer done_gap;
  reg     start_seen;
  reg     done_seen;
  reg     previous_slot4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_gap      <= 0;
      done_gap       <= 0;
      start_seen     <= 1'b0;
      done_seen      <= 1'b0;
      previous_slot4 <= 1'b0;
    end else begin
      start_gap <= link_start ? 1 : start_gap + 1;
      done_gap  <= esum_done ? 1 : done_gap + 1;
      if (link_start) begin
        start_seen     <= 1'b1;
        previous_slot4 <= link_descriptor[DESC_SLOT4_LSB];
      end
      if (esum_done) begin
        done_seen <= 1'b1;
      end
    end
  end

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_start && start_seen |-> start_gap >= EVENT_INTERVAL);

  a_done_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      esum_done && done_seen |-> done_gap >= EVENT_INTERVAL);

  // Sum banks alternate, so the scan of one event and the accumulation of
  // the next never share a bank
  a_sum_bank_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_start && start_seen && start_gap < 2 * EVENT_INTERVAL
      |-> link_descriptor[DESC_SLOT4_LSB] != previous_slot4);

  // ---------------------------------------------------------------------------
  // Strobe offsets
  // ---------------------------------------------------------------------------
  reg [DONE_DELAY-1:0] start_history;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_history <= '0;
    end else begin
      start_history <= {start_history[DONE_DELAY-2:0], link_start};
    end
  end

  a_done_offset :
  assert property (@(posedge clk) disable iff (!rst_n) link_start |-> ##DONE_DELAY esum_done);

  a_done_cause :
  assert property (@(posedge clk) disable iff (!rst_n) esum_done |-> start_history[DONE_DELAY-1]);

  a_results_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) link_result_valid |-> stream_window);

  a_status_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) esum_status_set != 11'd0 |-> esum_done);

  a_status_only_truncation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (esum_status_set & ~(11'd1 << FLAG_NEUTRAL_TRUNC)) == 11'd0);

  // ---------------------------------------------------------------------------
  // Store ownership
  // ---------------------------------------------------------------------------
  a_sum_read_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      accumulate_valid_r && scan_read_x0 |-> accumulate_bank_r != scan_descriptor[DESC_SLOT4_LSB]);

  a_neutral_port_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      neutral_x6 && puppi_neutral_read_enable |-> puppi_neutral_read_bank != list_bank);

  a_forward_port_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      neutral_x6 && puppi_forward_read_enable |-> puppi_forward_read_bank != list_bank);

  a_reads_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
      esum_hadronic_read_enable || esum_em_read_enable || esum_gain_read_enable |-> scan_active);

  // Track sums saturate and never wrap
  a_sum_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_accumulate.valid_m |->
      u_accumulate.sum_m >= u_accumulate.base_m
      && u_accumulate.sum_m >= {2'b00, u_accumulate.pt_m});

  a_list_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) neutral_x6 |-> neutral_position < NEUTRALS);

  // ---------------------------------------------------------------------------
  // Event results
  // ---------------------------------------------------------------------------
  wire [NEUTRALS-1:0] listed = (NEUTRALS'(1) << esum_neutral_count) - NEUTRALS'(1);
  wire [5:0] keep_expected = (esum_neutral_count > KEEP_LIMIT) ? KEEP_LIMIT : esum_neutral_count;
  wire [5:0] reference_expected = (esum_neutral_count > REFERENCE_LIMIT) ? REFERENCE_LIMIT
                                                                         : esum_neutral_count;
  wire truncated = esum_neutral_count > KEEP_LIMIT;

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      esum_done |-> esum_neutral_count <= NEUTRALS);

  a_keep_popcount :
  assert property (@(posedge clk) disable iff (!rst_n) esum_done |-> $countones(
      esum_neutral_keep
  ) == keep_expected);

  a_reference_popcount :
  assert property (@(posedge clk) disable iff (!rst_n) esum_done |-> $countones(
      esum_neutral_reference
  ) == reference_expected);

  a_keep_within_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      esum_done |-> (esum_neutral_keep & ~listed) == '0);

  a_reference_within_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      esum_done |-> (esum_neutral_reference & ~esum_neutral_keep) == '0);

  a_truncation_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      esum_done && truncated |->
      esum_descriptor[DESC_FLAGS_LSB+FLAG_NEUTRAL_TRUNC] && esum_status_set[FLAG_NEUTRAL_TRUNC]);

  a_no_spurious_truncation :
  assert property (@(posedge clk) disable iff (!rst_n)
      esum_done && !truncated |-> !esum_status_set[FLAG_NEUTRAL_TRUNC]);

  wire [DESC_WIDTH+2*NEUTRALS+5:0] results = {
    esum_descriptor, esum_neutral_count, esum_neutral_keep, esum_neutral_reference
  };

  a_results_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !esum_done |-> $stable(results));

endmodule

bind fu_esum fu_esum_checker #(
    .HADRONIC  (HADRONIC),
    .EM        (EM),
    .PAIR_UNITS(PAIR_UNITS)
) u_checker (.*);
