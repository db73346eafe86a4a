// =============================================================================
// fu_formal_out.sv
// Formal harness for output buffer and drop rule
// =============================================================================

module fu_formal_out #(
    parameter CANDIDATES      = 4,
    parameter PROGRESS_MARGIN = 2,
    parameter CHECK_STREAM    = 1,
    parameter CHECK_FRAMING   = 1,
    parameter CHECK_ORDER     = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire [ 5:0] slack0,
    input wire [ 5:0] slack1,
    input wire        sort_start,
    input wire [70:0] sort_descriptor,
    input wire [ 5:0] sort_count,
    input wire [ 5:0] sort_index,
    input wire [46:0] pv_charged_read_data,
    input wire [46:0] puppi_neutral_payload_read_data,
    input wire        out_tready,
    input wire        watch_pick,
    input wire [ 5:0] watch_position
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OUT_LEAD = OUT_LAST_OFFSET - SORT_START_OFFSET;
  localparam ENTRY_WIDTH = (CANDIDATES > 16) ? 5 : (CANDIDATES > 8) ? 4 : (CANDIDATES > 4) ? 3
                         : (CANDIDATES > 2) ? 2 : 1;
  localparam AGE_WIDTH = 8;
  localparam SEQUENCE_WIDTH = 4;
  localparam [AGE_WIDTH-1:0] AGE_LIMIT = {AGE_WIDTH{1'b1}};

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Sorter side, one event per interval
  // ---------------------------------------------------------------------------
  reg  [6:0] since_start;
  reg  [5:0] fill_left;
  reg  [5:0] slack0_q;
  reg  [5:0] slack1_q;

  wire       sort_index_valid = sort_start ? (sort_count != 0) : (fill_left != 0);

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
    assume (!sort_start || sort_count <= CANDIDATES);
    if (!first_cycle) begin
      assume (slack0 == slack0_q);
      assume (slack1 == slack1_q);
    end
  end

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
  wire [4:0] out_charged_read_address;
  wire [1:0] out_charged_read_bank;
  wire out_neutral_read_enable;
  wire [4:0] out_neutral_read_address;
  wire out_neutral_read_bank;
  wire [63:0] out_tdata;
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
      .sort_index                     (sort_index),
      .pv_charged_read_data           (pv_charged_read_data),
      .puppi_neutral_payload_read_data(puppi_neutral_payload_read_data),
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
  wire        handshake = out_tvalid & out_tready;
  wire        last_handshake = handshake & out_tlast;
  wire [ 5:0] header_count = out_tdata[OUT_HEADER_COUNT_LSB+:OUT_HEADER_COUNT_WIDTH];

  reg         held_q;
  reg         link_free_q;
  reg         word_handshake_q;
  reg         last_handshake_q;
  reg         inside_event;
  reg  [ 5:0] words_left;
  reg  [63:0] tdata_q;
  reg         tlast_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q           <= 1'b0;
      link_free_q      <= 1'b1;
      word_handshake_q <= 1'b0;
      last_handshake_q <= 1'b0;
      inside_event     <= 1'b0;
      words_left       <= 6'd0;
    end else begin
      held_q           <= out_tvalid & ~out_tready;
      link_free_q      <= ~out_tvalid | last_handshake;
      word_handshake_q <= handshake & ~out_tlast;
      last_handshake_q <= last_handshake;
      if (handshake) begin
        inside_event <= ~out_tlast;
        words_left   <= inside_event ? words_left - 1'b1 : header_count;
      end
    end
  end

  always @(posedge clk) begin
    tdata_q <= out_tdata;
    tlast_q <= out_tlast;
  end

  wire                      presenting = out_tvalid & ~inside_event & ~held_q;

  // ---------------------------------------------------------------------------
  // Events in close order
  // ---------------------------------------------------------------------------
  reg  [SEQUENCE_WIDTH-1:0] started;
  reg  [SEQUENCE_WIDTH-1:0] resolved;
  wire [SEQUENCE_WIDTH-1:0] unresolved = started - resolved;
  wire                      resolve = presenting | out_dropped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started  <= {SEQUENCE_WIDTH{1'b0}};
      resolved <= {SEQUENCE_WIDTH{1'b0}};
    end else begin
      started  <= started + sort_start;
      resolved <= resolved + resolve;
    end
  end

  // ---------------------------------------------------------------------------
  // One watched event
  // ---------------------------------------------------------------------------
  reg watching;
  reg watch_resolved;
  reg watch_emitting;
  reg watch_retire_due;
  reg [SEQUENCE_WIDTH-1:0] watch_sequence;
  reg [AGE_WIDTH-1:0] watch_age;
  reg [15:0] watch_id;
  reg [1:0] watch_mode;
  reg watch_bank;
  reg [FLAG_WIDTH-1:0] watch_flags;
  reg [5:0] watch_count;
  reg [1:0] watch_slot;
  reg [5:0] watch_word;
  reg [5:0] watch_expected;
  reg [5:0] watch_words_done;

  wire watch_start = sort_start & watch_pick & ~watching;
  wire [5:0] watch_slack = watch_bank ? slack1 : slack0;
  wire [AGE_WIDTH-1:0] watch_schedule = OUT_LEAD - watch_count;
  wire [AGE_WIDTH-1:0] watch_deadline = watch_schedule + watch_slack;
  wire watch_turn = watching & ~watch_resolved & (resolved == watch_sequence);
  wire watch_present = watch_turn & presenting;
  wire watch_drop = watch_turn & out_dropped;
  wire watch_live = watching & (~watch_resolved | watch_emitting);
  wire       watch_word_handshake = watch_emitting & handshake & inside_event
                                  & (watch_words_done == watch_word);

  always @(*) begin
    if (watch_start) begin
      assume (sort_count == 0 || watch_position < sort_count);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching         <= 1'b0;
      watch_resolved   <= 1'b0;
      watch_emitting   <= 1'b0;
      watch_retire_due <= 1'b0;
      watch_age        <= {AGE_WIDTH{1'b0}};
      watch_words_done <= 6'd0;
    end else begin
      if (watch_start) begin
        watching  <= 1'b1;
        watch_age <= 1;
      end else if (watching && watch_age != AGE_LIMIT) begin
        watch_age <= watch_age + 1'b1;
      end
      if (watch_present || watch_drop) begin
        watch_resolved <= 1'b1;
      end
      watch_emitting   <= (watch_present | watch_emitting) & ~last_handshake;
      watch_retire_due <= (watch_present | watch_emitting) & last_handshake;
      if (watch_emitting && handshake && inside_event) begin
        watch_words_done <= watch_words_done + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (watch_start) begin
      watch_sequence <= started;
      watch_id       <= sort_descriptor[DESC_ID_LSB+:EVENT_ID_WIDTH];
      watch_mode     <= sort_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
      watch_bank     <= sort_descriptor[DESC_BANK_BIT];
      watch_flags    <= sort_descriptor[DESC_FLAGS_LSB+:FLAG_WIDTH];
      watch_count    <= sort_count;
      watch_slot     <= u_out.allocate_slot;
      watch_word     <= watch_position;
    end
    if ((watch_start && watch_position == 0)
        || (watching && !watch_start && watch_age == {2'd0, watch_word})) begin
      watch_expected <= sort_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream rules
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (CHECK_STREAM != 0 && !first_cycle) begin
      a_valid_low_in_reset : assert (rst_n || !out_tvalid);
      a_valid_held : assert (!rst_n || !held_q || out_tvalid);
      a_data_stable : assert (!rst_n || !held_q || (out_tdata == tdata_q && out_tlast == tlast_q));
      a_no_gap_inside_event : assert (!rst_n || !word_handshake_q || out_tvalid);
    end
  end

  // ---------------------------------------------------------------------------
  // Whole events
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (CHECK_FRAMING != 0 && !first_cycle && rst_n) begin
      a_header_first : assert (!out_tvalid || inside_event || out_tdata[HEADER_BIT]);
      a_header_alone : assert (!out_tvalid || inside_event || out_tlast == (header_count == 0));
      a_candidate_word : assert (!out_tvalid || !inside_event || !out_tdata[HEADER_BIT]);
      a_last_after_count : assert (!out_tvalid || !inside_event || out_tlast == (words_left == 1));
      a_retire_cause : assert (out_retire == (out_emitted || out_dropped));
      a_retire_once : assert (!(out_emitted && out_dropped));
      a_emitted_after_last : assert (out_emitted == last_handshake_q);
    end
  end

  always @(*) begin
    if (CHECK_ORDER != 0 && !first_cycle && rst_n) begin
      a_header_count : assert (!out_tvalid || inside_event || header_count <= CANDIDATES);
      a_resolve_in_order : assert (!resolve || unresolved != 0);
      a_four_waiting : assert (unresolved <= 4);
      a_slot_free : assert (!sort_start || u_out.slot_full_q != 4'b1111);
    end
  end

  // ---------------------------------------------------------------------------
  // Watched event
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (CHECK_ORDER != 0 && !first_cycle && rst_n) begin
      a_watch_header :
      assert (!watch_present
          || (out_tdata[OUT_HEADER_ID_LSB+:EVENT_ID_WIDTH] == watch_id
              && out_tdata[OUT_HEADER_MODE_LSB+:MODE_WIDTH] == watch_mode
              && out_tdata[OUT_HEADER_BANK_BIT] == watch_bank
              && out_tdata[OUT_HEADER_FLAGS_LSB+:FLAG_WIDTH] == watch_flags
              && header_count == watch_count));
      a_watch_not_early : assert (!watch_present || watch_age >= watch_schedule);
      a_watch_not_late : assert (!watch_present || watch_age <= watch_deadline);
      a_watch_drop_late : assert (!watch_drop || watch_age >= watch_deadline);
      a_watch_drop_blocked : assert (!watch_drop || !link_free_q || watch_age > watch_deadline);
      a_watch_drop_bank : assert (!watch_drop || out_retire_bank == watch_bank);
      a_watch_progress :
      assert (!watching || watch_resolved || watch_age <= watch_deadline + PROGRESS_MARGIN);
      a_watch_emitted :
      assert (!watch_retire_due || (out_emitted && out_retire_bank == watch_bank));
      a_watch_word :
      assert (!watch_word_handshake
          || out_tdata[63:OUT_CANDIDATE_INDEX_LSB] == {11'd0, watch_expected});
      a_watch_slot_kept : assert (!watch_live || !sort_start || u_out.allocate_slot != watch_slot);
      a_watch_slot_written :
      assert (!watch_live || !u_out.buffer_write_enable_s2
          || u_out.buffer_write_address_s2[ENTRY_WIDTH+:2] != watch_slot
          || (watch_age >= 2 && watch_age <= watch_count + 1));
    end
  end

endmodule
