// =============================================================================
// fu_pv_checker.sv
// Bound assertions for the vertex association unit
// =============================================================================
`include "fu_defaults.vh"

module fu_pv_checker #(
    parameter TRACKS = `FU_TRACKS
) (
    input wire        clk,
    input wire        rst_n,
    input wire        link_start,
    input wire        link_result_valid,
    input wire        stream_window,
    input wire        pv_start,
    input wire [70:0] pv_descriptor,
    input wire        pv_key_valid,
    input wire [ 5:0] pv_key_index,
    input wire        pv_done,
    input wire [ 5:0] pv_reference_count,
    input wire [10:0] pv_status_set,
    input wire        reference_s3,
    input wire [ 5:0] reference_position,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slot fields of the descriptor are checked
    input wire [70:0] event_descriptor,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        puppi_reference_read_enable,
    input wire [ 1:0] puppi_reference_read_bank,
    input wire        out_charged_read_enable,
    input wire [ 1:0] out_charged_read_bank
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam KEY_DELAY = PV_START_OFFSET - LINK_START_OFFSET;
  localparam DONE_DELAY = PV_DONE_OFFSET - LINK_START_OFFSET;

  // ---------------------------------------------------------------------------
  // Event spacing and key window
  // ---------------------------------------------------------------------------
  integer start_gap;
  integer key_slot;
  integer keys_counted;
  reg     start_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_gap    <= 0;
      start_seen   <= 1'b0;
      key_slot     <= TRACKS;
      keys_counted <= 0;
    end else begin
      start_gap <= link_start ? 1 : start_gap + 1;
      if (link_start) begin
        start_seen <= 1'b1;
      end
      if (pv_start) begin
        key_slot     <= 1;
        keys_counted <= pv_key_valid ? 1 : 0;
      end else begin
        if (key_slot < TRACKS) begin
          key_slot <= key_slot + 1;
        end
        if (pv_key_valid) begin
          keys_counted <= keys_counted + 1;
        end
      end
    end
  end

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_start && start_seen |-> start_gap >= EVENT_INTERVAL);

  a_results_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) link_result_valid |-> stream_window);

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

  a_start_offset :
  assert property (@(posedge clk) disable iff (!rst_n) link_start |-> ##KEY_DELAY pv_start);

  a_start_cause :
  assert property (@(posedge clk) disable iff (!rst_n) pv_start |-> start_history[KEY_DELAY-1]);

  a_done_offset :
  assert property (@(posedge clk) disable iff (!rst_n) link_start |-> ##DONE_DELAY pv_done);

  a_done_cause :
  assert property (@(posedge clk) disable iff (!rst_n) pv_done |-> start_history[DONE_DELAY-1]);

  a_keys_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_key_valid |-> pv_start || key_slot < TRACKS);

  a_key_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) pv_key_valid |-> pv_key_index < TRACKS);

  a_status_with_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_status_set != 11'd0 |-> pv_start && pv_descriptor[DESC_FLAGS_LSB+FLAG_NO_VERTEX]);

  a_status_only_no_vertex :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pv_status_set & ~(11'd1 << FLAG_NO_VERTEX)) == 11'd0);

  // ---------------------------------------------------------------------------
  // Reference list
  // ---------------------------------------------------------------------------
  a_reference_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      reference_s3 |-> reference_position < TRACKS);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) pv_done |-> pv_reference_count <= TRACKS);

  // Every owned primary key is also a reference
  a_count_covers_keys :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_done |-> 32'(pv_reference_count) >= keys_counted);

  a_count_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !pv_done |-> $stable(pv_reference_count));

  // ---------------------------------------------------------------------------
  // Store ownership
  // ---------------------------------------------------------------------------
  a_reference_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      reference_s3 && puppi_reference_read_enable
      |-> puppi_reference_read_bank != event_descriptor[DESC_SLOT3_LSB+:SLOT_WIDTH]);

  a_reference_write_bank_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      reference_s3 |-> event_descriptor[DESC_SLOT3_LSB+:SLOT_WIDTH] != 2'd3);

  a_reference_bank_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      puppi_reference_read_enable |-> puppi_reference_read_bank != 2'd3);

  a_payload_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_key_valid && out_charged_read_enable
      |-> out_charged_read_bank != event_descriptor[DESC_SLOT4_LSB+:SLOT_WIDTH]);

endmodule

bind fu_pv fu_pv_checker #(.TRACKS(TRACKS)) u_checker (.*);
