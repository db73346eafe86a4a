// =============================================================================
// fu_formal_out_sva.sv
// Output buffer and drop rule properties as concurrent assertions
// =============================================================================
`include "fu_defaults.vh"

module fu_formal_out_sva #(
    parameter CANDIDATES = `FU_CANDIDATES
) (
    input wire         clk,
    input wire         rst_n,
    input wire [603:0] csr_config_bank0,
    input wire [603:0] csr_config_bank1,
    input wire         sort_start,
    input wire [ 70:0] sort_descriptor,
    input wire [  5:0] sort_count,
    input wire         sort_index_valid,
    input wire [  5:0] sort_index,
    input wire [ 46:0] pv_charged_read_data,
    input wire [ 46:0] puppi_neutral_payload_read_data,
    input wire [ 63:0] out_tdata,
    input wire         out_tvalid,
    input wire         out_tready,
    input wire         out_tlast,
    input wire         out_retire,
    input wire         out_retire_bank,
    input wire         out_emitted,
    input wire         out_dropped,
    input wire [  3:0] slot_full_q,
    input wire [  1:0] allocate_slot,
    input wire         buffer_write_enable_s2,
    input wire [  6:0] buffer_write_address_s2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OUT_LEAD = OUT_LAST_OFFSET - SORT_START_OFFSET;
  localparam EVENTS = 16;
  localparam ENTRY_WIDTH = (CANDIDATES > 16) ? 5 : (CANDIDATES > 8) ? 4 : (CANDIDATES > 4) ? 3
                         : (CANDIDATES > 2) ? 2 : 1;
  localparam RESOLVE_MARGIN = 2;

  // ---------------------------------------------------------------------------
  // Output framing
  // ---------------------------------------------------------------------------
  wire       handshake = out_tvalid && out_tready;
  wire       last_handshake = handshake && out_tlast;
  wire [5:0] header_count = out_tdata[OUT_HEADER_COUNT_LSB+:OUT_HEADER_COUNT_WIDTH];

  reg        held_q;
  reg        link_free_q;
  reg        inside_event;
  reg  [5:0] words_left;
  reg  [5:0] words_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 1'b0;
      link_free_q  <= 1'b1;
      inside_event <= 1'b0;
      words_left   <= 6'd0;
      words_done   <= 6'd0;
    end else begin
      held_q      <= out_tvalid && !out_tready;
      link_free_q <= !out_tvalid || last_handshake;
      if (handshake) begin
        inside_event <= !out_tlast;
        words_left   <= inside_event ? words_left - 6'd1 : header_count;
        words_done   <= inside_event ? words_done + 6'd1 : 6'd0;
      end
    end
  end

  wire presenting = out_tvalid && !inside_event && !held_q;

  // ---------------------------------------------------------------------------
  // Event records in close order
  // ---------------------------------------------------------------------------
  reg [3:0] started;
  reg [3:0] resolved;
  reg current_bank;
  reg [1:0] current_slot;
  reg emitting_valid;
  reg [7:0] drops;
  reg [7:0] head_wait;
  reg [1:0] event_slot[0:EVENTS-1];
  reg [63:0] current_word[0:31];
  integer word;
  reg [31:0] cycle;
  reg [31:0] event_start[0:EVENTS-1];
  reg [15:0] event_id[0:EVENTS-1];
  reg [1:0] event_mode[0:EVENTS-1];
  reg event_bank[0:EVENTS-1];
  reg [8:0] event_flags[0:EVENTS-1];
  reg [5:0] event_count[0:EVENTS-1];
  reg [63:0] event_word[0:EVENTS-1][0:31];
  reg [3:0] fill_event;
  reg [5:0] fill_position;
  reg [5:0] fill_index;
  reg fill_valid;

  wire [3:0] unresolved = started - resolved;
  wire resolve = presenting || out_dropped;
  wire [3:0] fill_event_now = sort_start ? started : fill_event;
  wire [5:0] fill_position_now = sort_start ? 6'd0 : fill_position;
  wire [46:0] fill_payload = fill_index[INDEX_WIDTH-1] ? puppi_neutral_payload_read_data
                                                       : pv_charged_read_data;
  reg [3:0] fill_event_q;
  reg [5:0] fill_position_q;
  reg [31:0] current_start;
  wire [31:0] current_start_now = presenting ? event_start[resolved] : current_start;
  wire [63:0] fill_word = {
    11'd0,
    fill_index,
    fill_payload[PAYLOAD_TYPE_LSB+:TYPE_WIDTH],
    fill_payload[PAYLOAD_WEIGHT_LSB+:WEIGHT_WIDTH],
    fill_payload[PAYLOAD_PHI_LSB+:COORD_WIDTH],
    fill_payload[PAYLOAD_ETA_LSB+:COORD_WIDTH],
    fill_payload[PAYLOAD_PT_LSB+:PT_WIDTH]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started        <= 4'd0;
      resolved       <= 4'd0;
      cycle          <= 32'd0;
      fill_valid     <= 1'b0;
      emitting_valid <= 1'b0;
      drops          <= 8'd0;
      head_wait      <= 8'd0;
    end else begin
      emitting_valid <= (presenting || emitting_valid) && !last_handshake;
      if (presenting) begin
        drops <= 8'd0;
      end else if (out_dropped && drops != 8'hFF) begin
        drops <= drops + 8'd1;
      end
      if (resolve) begin
        head_wait <= 8'd0;
      end else if (head_wait != 8'hFF) begin
        head_wait <= head_wait + 8'd1;
      end
      cycle    <= cycle + 32'd1;
      started  <= started + {3'd0, sort_start};
      resolved <= resolved + {3'd0, resolve};
      // A held event can outlive sixteen later events, so its words are
      // copied out of the record ring when its header is presented, and
      // words still being filled are written to the copy as well.
      if (presenting) begin
        current_bank  <= event_bank[resolved];
        current_slot  <= event_slot[resolved];
        current_start <= event_start[resolved];
        for (word = 0; word < 32; word = word + 1) begin
          current_word[word] <= event_word[resolved][word];
        end
      end
      if (sort_start) begin
        event_start[started] <= cycle;
        event_id[started]    <= sort_descriptor[DESC_ID_LSB+:EVENT_ID_WIDTH];
        event_mode[started]  <= sort_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
        event_bank[started]  <= sort_descriptor[DESC_BANK_BIT];
        event_flags[started] <= sort_descriptor[DESC_FLAGS_LSB+:FLAG_WIDTH];
        event_count[started] <= sort_count;
        event_slot[started]  <= allocate_slot;
      end
      fill_valid <= sort_index_valid;
      if (sort_index_valid) begin
        fill_event      <= fill_event_now;
        fill_position   <= fill_position_now + 6'd1;
        fill_event_q    <= fill_event_now;
        fill_position_q <= fill_position_now;
        fill_index      <= sort_index;
      end
      if (fill_valid) begin
        event_word[fill_event_q][fill_position_q[4:0]] <= fill_word;
      end
      if (fill_valid && event_start[fill_event_q] == current_start_now) begin
        current_word[fill_position_q[4:0]] <= fill_word;
      end
    end
  end

  wire [ 5:0] head_slack = event_bank[resolved] ? csr_config_bank1[CFG_SLACK_LSB+:SLACK_WIDTH]
                                                : csr_config_bank0[CFG_SLACK_LSB+:SLACK_WIDTH];
  wire [31:0] head_age = cycle - event_start[resolved];
  wire [31:0] head_schedule = OUT_LEAD - {26'd0, event_count[resolved]};
  wire [31:0] head_deadline = head_schedule + {26'd0, head_slack};

  // ---------------------------------------------------------------------------
  // Stream rules
  // ---------------------------------------------------------------------------
  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !out_tvalid);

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

  // ---------------------------------------------------------------------------
  // Whole events
  // ---------------------------------------------------------------------------
  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && !inside_event |-> out_tdata[HEADER_BIT] && header_count <= CANDIDATES);

  a_header_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && !inside_event |-> out_tlast == (header_count == 0));

  a_last_after_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && inside_event |-> !out_tdata[HEADER_BIT] && out_tlast == (words_left == 1));

  a_resolve_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) resolve |-> unresolved != 0);

  a_four_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) unresolved <= 4);

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) sort_start |-> slot_full_q != 4'b1111);

  a_retire_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_retire == (out_emitted || out_dropped) && !(out_emitted && out_dropped));

  a_emitted_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) last_handshake |=> out_emitted);

  a_emitted_has_last :
  assert property (@(posedge clk) disable iff (!rst_n) !last_handshake |=> !out_emitted);

  // ---------------------------------------------------------------------------
  // Header, time and words of each event
  // ---------------------------------------------------------------------------
  a_header_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      presenting |-> out_tdata[OUT_HEADER_ID_LSB+:EVENT_ID_WIDTH] == event_id[resolved]
                  && out_tdata[OUT_HEADER_MODE_LSB+:MODE_WIDTH] == event_mode[resolved]
                  && out_tdata[OUT_HEADER_BANK_BIT] == event_bank[resolved]
                  && out_tdata[OUT_HEADER_FLAGS_LSB+:FLAG_WIDTH] == event_flags[resolved]
                  && header_count == event_count[resolved]);

  a_present_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      presenting |-> head_age >= head_schedule && head_age <= head_deadline);

  a_drop_after_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_dropped |-> head_age >= head_deadline && out_retire_bank == event_bank[resolved]);

  a_drop_only_when_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_dropped |-> !link_free_q || head_age > head_deadline);

  // An event whose deadline passes while an earlier one still waits is
  // dropped once it is the oldest, so its bound runs from that cycle.
  a_resolved_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      unresolved != 0 |-> head_age <= head_deadline + RESOLVE_MARGIN
                       || head_wait <= RESOLVE_MARGIN);

  a_present_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      presenting |-> out_tdata[OUT_HEADER_DROPS_LSB+:OUT_HEADER_DROPS_WIDTH] == drops);

  a_present_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      unresolved != 0 && !resolve && (!out_tvalid || last_handshake)
      && head_age + 1 >= head_schedule && head_age + 1 <= head_deadline |=> presenting);

  a_drop_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      unresolved != 0 && !resolve && head_age + 1 == head_deadline
      |=> !out_tvalid || presenting || out_dropped);

  a_candidate_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && inside_event |-> out_tdata == current_word[words_done[4:0]]);

  reg emitting_bank_q;

  always @(posedge clk) begin
    emitting_bank_q <= presenting ? event_bank[resolved] : current_bank;
  end

  a_emitted_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_handshake |=> out_retire_bank == emitting_bank_q);

  // ---------------------------------------------------------------------------
  // Buffer slots
  // ---------------------------------------------------------------------------
  // The queue of fu_out takes a commit or drop one cycle before the ports
  // show it, so the slots held are those of the events still queued there and
  // of the event on the link.
  wire [3:0] queue_first = resolved + {3'd0, resolve};
  wire [3:0] queue_level = unresolved - {3'd0, resolve};
  reg [3:0] slot_taken;
  integer record;

  always @(*) begin
    slot_taken = 4'd0;
    for (record = 0; record < EVENTS; record = record + 1) begin
      if (4'(record - queue_first) < queue_level) begin
        slot_taken[event_slot[record]] = 1'b1;
      end
    end
    if (presenting) begin
      slot_taken[event_slot[resolved]] = 1'b1;
    end else if (emitting_valid) begin
      slot_taken[current_slot] = 1'b1;
    end
  end

  a_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n) sort_start |-> !slot_taken[allocate_slot]);

  reg [1:0] fill_slot_q1;
  reg [1:0] fill_slot_q2;
  reg [5:0] fill_position_q2;

  always @(posedge clk) begin
    fill_slot_q1     <= sort_start ? allocate_slot : event_slot[fill_event];
    fill_slot_q2     <= fill_slot_q1;
    fill_position_q2 <= fill_position_q;
  end

  a_slot_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_write_enable_s2 |-> buffer_write_address_s2[ENTRY_WIDTH+1:0]
                                 == {fill_slot_q2, fill_position_q2[ENTRY_WIDTH-1:0]});

  a_write_while_filling :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_write_enable_s2 |-> $past(
      sort_index_valid, 2
  ));

  wire unused_bits = &{1'b0, csr_config_bank0, csr_config_bank1, fill_position_q[5], fill_position_q2};

endmodule

bind fu_out fu_formal_out_sva #(.CANDIDATES(CANDIDATES)) u_formal_sva (.*);
