// =============================================================================
// fu_formal_out_drop.sv
// Formal harness for output event order across drops
// =============================================================================

module fu_formal_out_drop #(
    parameter CANDIDATES = 2
) (
    input wire       clk,
    input wire       rst_n,
    input wire [5:0] slack0,
    input wire [5:0] slack1,
    input wire       sort_start,
    input wire       sort_bank,
    input wire [5:0] sort_count,
    input wire       out_tready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OUT_LEAD = OUT_LAST_OFFSET - SORT_START_OFFSET;
  localparam SEQUENCE_WIDTH = 2;
  localparam EVENTS = 1 << SEQUENCE_WIDTH;
  localparam CYCLE_WIDTH = 8;
  localparam [CYCLE_WIDTH-1:0] CYCLE_LIMIT = {CYCLE_WIDTH{1'b1}};

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    assume (rst_n == !first_cycle);
  end

  // ---------------------------------------------------------------------------
  // Sorter side, one event per interval
  // ---------------------------------------------------------------------------
  // Each event carries its close sequence number as its ID, so a header names
  // the event it belongs to. Candidate payloads and indices are zero.
  reg  [               6:0] since_start;
  reg  [               5:0] fill_left;
  reg  [               5:0] slack0_q;
  reg  [               5:0] slack1_q;
  reg  [SEQUENCE_WIDTH-1:0] started;

  wire                      sort_index_valid = sort_start ? (sort_count != 0) : (fill_left != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= 7'h7F;
      fill_left   <= 6'd0;
    end else begin
      if (sort_start) begin
        since_start <= 7'd1;
      end else if (since_start != 7'h7F) begin
        since_start <= since_start + 1'b1;
      end
      if (sort_start) begin
        fill_left <= (sort_count != 0) ? sort_count - 1'b1 : 6'd0;
      end else if (fill_left != 0) begin
        fill_left <= fill_left - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    slack0_q <= slack0;
    slack1_q <= slack1;
  end

  always @(*) begin
    assume (!sort_start || (rst_n && since_start >= EVENT_INTERVAL));
    assume (started != 0 || sort_start == (cycle == 1));
    assume (!sort_start || sort_count <= CANDIDATES);
    if (!first_cycle) begin
      assume (slack0 == slack0_q);
      assume (slack1 == slack1_q);
    end
  end

  wire [DESC_WIDTH-1:0] sort_descriptor = {
    {(DESC_WIDTH - DESC_BANK_BIT - 1) {1'b0}},
    sort_bank,
    {(DESC_BANK_BIT - EVENT_ID_WIDTH) {1'b0}},
    {(EVENT_ID_WIDTH - SEQUENCE_WIDTH) {1'b0}},
    started
  };
  wire [CFG_WIDTH-1:0] csr_config_bank0 = {
    {(CFG_WIDTH - CFG_SLACK_LSB - SLACK_WIDTH) {1'b0}}, slack0, {CFG_SLACK_LSB{1'b0}}
  };
  wire [CFG_WIDTH-1:0] csr_config_bank1 = {
    {(CFG_WIDTH - CFG_SLACK_LSB - SLACK_WIDTH) {1'b0}}, slack1, {CFG_SLACK_LSB{1'b0}}
  };

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire out_charged_read_enable;
  wire [TRACK_INDEX_WIDTH-1:0] out_charged_read_address;
  wire [SLOT_WIDTH-1:0] out_charged_read_bank;
  wire out_neutral_read_enable;
  wire [TRACK_INDEX_WIDTH-1:0] out_neutral_read_address;
  wire out_neutral_read_bank;
  wire [WORD_WIDTH-1:0] out_tdata;
  wire out_tvalid;
  wire out_tlast;
  wire out_retire;
  wire out_retire_bank;
  wire out_emitted;
  wire out_dropped;
  wire [STATUS_WIDTH-1:0] out_status_set;

  fu_out #(
      .CANDIDATES(CANDIDATES)
  ) u_out (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .csr_config_bank0               (csr_config_bank0),
      .csr_config_bank1               (csr_config_bank1),
      .sort_start                     (sort_start),
      .sort_descriptor                (sort_descriptor),
      .sort_count                     (sort_count),
      .sort_index_valid               (sort_index_valid),
      .sort_index                     ({INDEX_WIDTH{1'b0}}),
      .pv_charged_read_data           ({PAYLOAD_WIDTH{1'b0}}),
      .puppi_neutral_payload_read_data({PAYLOAD_WIDTH{1'b0}}),
      .out_charged_read_enable        (out_charged_read_enable),
      .out_charged_read_address       (out_charged_read_address),
      .out_charged_read_bank          (out_charged_read_bank),
      .out_neutral_read_enable        (out_neutral_read_enable),
      .out_neutral_read_address       (out_neutral_read_address),
      .out_neutral_read_bank          (out_neutral_read_bank),
      .out_tdata                      (out_tdata),
      .out_tvalid                     (out_tvalid),
      .out_tready                     (out_tready),
      .out_tlast                      (out_tlast),
      .out_retire                     (out_retire),
      .out_retire_bank                (out_retire_bank),
      .out_emitted                    (out_emitted),
      .out_dropped                    (out_dropped),
      .out_status_set                 (out_status_set)
  );

  // ---------------------------------------------------------------------------
  // Output framing
  // ---------------------------------------------------------------------------
  wire                      handshake = out_tvalid & out_tready;
  wire                      last_handshake = handshake & out_tlast;
  wire [               5:0] header_count = out_tdata[OUT_HEADER_COUNT_LSB+:OUT_HEADER_COUNT_WIDTH];
  wire [SEQUENCE_WIDTH-1:0] header_sequence = out_tdata[OUT_HEADER_ID_LSB+:SEQUENCE_WIDTH];

  reg                       held_q;
  reg                       link_free_q;
  reg                       inside_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 1'b0;
      link_free_q  <= 1'b1;
      inside_event <= 1'b0;
    end else begin
      held_q      <= out_tvalid & ~out_tready;
      link_free_q <= ~out_tvalid | last_handshake;
      if (handshake) begin
        inside_event <= ~out_tlast;
      end
    end
  end

  wire                      presenting = out_tvalid & ~inside_event & ~held_q;

  // ---------------------------------------------------------------------------
  // Event records in close order
  // ---------------------------------------------------------------------------
  reg  [   CYCLE_WIDTH-1:0] cycle;
  reg  [SEQUENCE_WIDTH-1:0] resolved;
  reg  [   CYCLE_WIDTH-1:0] event_start                                       [0:EVENTS-1];
  reg  [               5:0] event_count                                       [0:EVENTS-1];
  reg                       event_bank                                        [0:EVENTS-1];
  reg  [SEQUENCE_WIDTH-1:0] emitting;
  reg                       emitting_valid;
  reg  [SEQUENCE_WIDTH-1:0] resolved_count;

  wire [SEQUENCE_WIDTH-1:0] unresolved = started - resolved;
  wire                      resolve = presenting | out_dropped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle          <= {CYCLE_WIDTH{1'b0}};
      started        <= {SEQUENCE_WIDTH{1'b0}};
      resolved       <= {SEQUENCE_WIDTH{1'b0}};
      emitting_valid <= 1'b0;
      emitting       <= {SEQUENCE_WIDTH{1'b0}};
    end else begin
      if (cycle != CYCLE_LIMIT) begin
        cycle <= cycle + 1'b1;
      end
      started  <= started + sort_start;
      resolved <= resolved + resolve;
      if (presenting) begin
        emitting <= resolved;
      end
      emitting_valid <= (presenting | emitting_valid) & ~last_handshake;
    end
  end

  always @(posedge clk) begin
    if (sort_start) begin
      event_start[started] <= cycle;
      event_count[started] <= sort_count;
      event_bank[started]  <= sort_bank;
    end
  end

  wire [            5:0] head_slack = event_bank[resolved] ? slack1 : slack0;
  wire [CYCLE_WIDTH-1:0] head_age = cycle - event_start[resolved];
  wire [CYCLE_WIDTH-1:0] head_schedule = OUT_LEAD - event_count[resolved];
  wire [CYCLE_WIDTH-1:0] head_deadline = head_schedule + head_slack;

  // ---------------------------------------------------------------------------
  // Decisions due in the previous cycle
  // ---------------------------------------------------------------------------
  // The oldest waiting event is presented in the cycle after a free link
  // within its window, and dropped in the cycle after it reaches its
  // deadline while the link stays held.
  wire                   head_still = (unresolved != 0) & ~resolve;
  wire                   link_free = ~out_tvalid | last_handshake;
  wire [CYCLE_WIDTH-1:0] head_next_age = head_age + 1'b1;
  reg                    present_due_q;
  reg                    drop_due_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_due_q <= 1'b0;
      drop_due_q    <= 1'b0;
    end else begin
      present_due_q <= head_still & link_free & (head_next_age >= head_schedule)
                     & (head_next_age <= head_deadline);
      drop_due_q <= head_still & (head_next_age == head_deadline);
    end
  end

  // ---------------------------------------------------------------------------
  // Order, time and drops
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!first_cycle) begin
      a_resolve_in_order : assert (!resolve || unresolved != 0);
      a_slot_free : assert (!sort_start || u_out.slot_full_q != 4'b1111);
      a_present_oldest :
      assert (!presenting
          || (header_sequence == resolved
              && header_count == event_count[resolved]
              && out_tdata[OUT_HEADER_BANK_BIT] == event_bank[resolved]));
      a_present_not_early : assert (!presenting || head_age >= head_schedule);
      a_present_not_late : assert (!presenting || head_age <= head_deadline);
      a_drop_oldest : assert (!out_dropped || out_retire_bank == event_bank[resolved]);
      a_drop_late : assert (!out_dropped || head_age >= head_deadline);
      a_drop_blocked : assert (!out_dropped || !link_free_q || head_age > head_deadline);
      a_resolved_in_time : assert (unresolved == 0 || head_age <= head_deadline + 2);
      a_present_when_due : assert (!present_due_q || presenting);
      a_drop_when_due : assert (!drop_due_q || !out_tvalid || presenting || out_dropped);
      a_retire_once : assert (!(out_emitted && out_dropped));
      a_emitted_bank : assert (!out_emitted || out_retire_bank == event_bank[emitting]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reached within the bound
  // ---------------------------------------------------------------------------
  reg dropped_seen;
  reg last_handshake_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_seen     <= 1'b0;
      last_handshake_q <= 1'b0;
    end else begin
      dropped_seen     <= dropped_seen | out_dropped;
      last_handshake_q <= last_handshake;
    end
  end

  always @(*) begin
    if (!first_cycle) begin
      c_drop : cover (out_dropped);
      c_late_present : cover (presenting && last_handshake_q && head_age > head_schedule);
      c_emit_after_drop : cover (dropped_seen && out_emitted);
    end
  end

endmodule
