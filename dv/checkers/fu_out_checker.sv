// =============================================================================
// fu_out_checker.sv
// Bound assertions for the output link and buffer
// =============================================================================
`include "fu_defaults.vh"

module fu_out_checker #(
    parameter CANDIDATES           = `FU_CANDIDATES,
    parameter BUFFER_ADDRESS_WIDTH = 7
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            sort_start,
    input wire [                    70:0] sort_descriptor,
    input wire [                     5:0] sort_count,
    input wire [                    63:0] out_tdata,
    input wire                            out_tvalid,
    input wire                            out_tready,
    input wire                            out_tlast,
    input wire                            out_retire,
    input wire                            out_retire_bank,
    input wire                            out_emitted,
    input wire                            out_dropped,
    input wire [                     3:0] slot_full_q,
    input wire [                     1:0] allocate_slot,
    input wire                            buffer_write_enable_s2,
    input wire [BUFFER_ADDRESS_WIDTH-1:0] buffer_write_address_s2,
    input wire                            commit,
    input wire                            drop,
    input wire [                     7:0] head_timer
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Stream rules
  // ---------------------------------------------------------------------------
  wire handshake = out_tvalid & out_tready;

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid && !out_tready |=> out_tvalid);

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid && !out_tready |=> $stable(
      out_tdata
  ) && $stable(
      out_tlast
  ));

  a_no_gap_inside_event :
  assert property (@(posedge clk) disable iff (!rst_n) handshake && !out_tlast |=> out_tvalid);

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !out_tvalid);

  // ---------------------------------------------------------------------------
  // Event framing
  // ---------------------------------------------------------------------------
  reg       inside_event;
  reg [5:0] words_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_event <= 1'b0;
      words_left   <= 6'd0;
    end else if (handshake) begin
      if (!inside_event) begin
        inside_event <= !out_tlast;
        words_left   <= out_tdata[OUT_HEADER_COUNT_LSB+:OUT_HEADER_COUNT_WIDTH];
      end else begin
        inside_event <= !out_tlast;
        words_left   <= words_left - 6'd1;
      end
    end
  end

  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && !inside_event |-> out_tdata[HEADER_BIT]);

  a_header_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && !inside_event
      |-> out_tdata[OUT_HEADER_COUNT_LSB+:OUT_HEADER_COUNT_WIDTH] <= CANDIDATES);

  a_header_last_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && !inside_event
      |-> out_tlast == (out_tdata[OUT_HEADER_COUNT_LSB+:OUT_HEADER_COUNT_WIDTH] == 0));

  a_candidate_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && inside_event |-> !out_tdata[HEADER_BIT]);

  a_last_on_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && inside_event |-> out_tlast == (words_left == 6'd1));

  // ---------------------------------------------------------------------------
  // Retire accounting
  // ---------------------------------------------------------------------------
  // Drops retire out of event order, so the count is kept per bank.
  integer pending_bank0;
  integer pending_bank1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_bank0 <= 0;
      pending_bank1 <= 0;
    end else begin
      pending_bank0 <= pending_bank0
                     + ((sort_start && !sort_descriptor[DESC_BANK_BIT]) ? 1 : 0)
                     - ((out_retire && !out_retire_bank) ? 1 : 0);
      pending_bank1 <= pending_bank1
                     + ((sort_start && sort_descriptor[DESC_BANK_BIT]) ? 1 : 0)
                     - ((out_retire && out_retire_bank) ? 1 : 0);
    end
  end

  a_retire_has_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_retire |-> (out_retire_bank ? pending_bank1 : pending_bank0) > 0);

  a_events_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) pending_bank0 + pending_bank1 <= 4);

  a_emitted_retires :
  assert property (@(posedge clk) disable iff (!rst_n) out_emitted |-> out_retire && !out_dropped);

  a_dropped_retires :
  assert property (@(posedge clk) disable iff (!rst_n) out_dropped |-> out_retire && !out_emitted);

  a_retire_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) out_retire |-> out_emitted || out_dropped);

  // ---------------------------------------------------------------------------
  // Buffer slots
  // ---------------------------------------------------------------------------
  a_slot_free_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) sort_start |-> slot_full_q != 4'b1111);

  // A dropped event can leave its slot before its last words are written, so
  // a write is checked against the slot its event was given.
  reg [1:0] filled_slot;
  integer start_gap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_slot <= 2'd0;
      start_gap   <= 1000;
    end else begin
      start_gap <= sort_start ? 1 : (start_gap < 1000 ? start_gap + 1 : start_gap);
      if (sort_start) begin
        filled_slot <= allocate_slot;
      end
    end
  end

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) sort_start |-> start_gap >= EVENT_INTERVAL);

  a_write_into_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_write_enable_s2 && !sort_start
      |-> buffer_write_address_s2[BUFFER_ADDRESS_WIDTH-1-:2] == filled_slot);

  a_commit_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !head_timer[7]);

  a_commit_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && drop));

endmodule

bind fu_out fu_out_checker #(
    .CANDIDATES          (CANDIDATES),
    .BUFFER_ADDRESS_WIDTH(BUFFER_ADDRESS_WIDTH)
) u_checker (.*);
