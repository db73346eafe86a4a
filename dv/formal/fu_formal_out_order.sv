// =============================================================================
// fu_formal_out_order.sv
// Formal harness for output event order and drops
// =============================================================================

module fu_formal_out_order #(
    parameter CANDIDATES  = 2,
    parameter CHECK_WORDS = 1,
    parameter COVER_TRACE = 0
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
    input wire        out_tready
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
  localparam AGE_WIDTH = 8;
  localparam WAIT_WIDTH = 8;
  localparam SINCE_WIDTH = 7;
  localparam COUNT_WIDTH = OUT_HEADER_COUNT_WIDTH;
  localparam DROPS_WIDTH = OUT_HEADER_DROPS_WIDTH;
  localparam RESOLVE_MARGIN = 2;
  localparam ENTRY_WIDTH = (CANDIDATES > 16) ? 5 : (CANDIDATES > 8) ? 4 : (CANDIDATES > 4) ? 3
                         : (CANDIDATES > 2) ? 2 : 1;
  localparam ENTRIES = 1 << ENTRY_WIDTH;
  localparam WRITE_DELAY = 3;

  localparam [AGE_WIDTH-1:0] AGE_LIMIT = {AGE_WIDTH{1'b1}};
  localparam [WAIT_WIDTH-1:0] WAIT_LIMIT = {WAIT_WIDTH{1'b1}};
  localparam [SINCE_WIDTH-1:0] SINCE_LIMIT = {SINCE_WIDTH{1'b1}};
  localparam [DROPS_WIDTH-1:0] DROPS_LIMIT = {DROPS_WIDTH{1'b1}};
  localparam [AGE_WIDTH-1:0] TIMER_OFFSET = OUT_LEAD - 1;
  localparam [AGE_WIDTH-1:0] AGE_BOUND = OUT_LEAD + 63 + RESOLVE_MARGIN;
  localparam HEAD_LEAD = AGE_BOUND - EVENT_INTERVAL + 1;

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
  reg  [SINCE_WIDTH-1:0] since_start;
  reg  [COUNT_WIDTH-1:0] fill_left;

  wire                   sort_index_valid = sort_start ? (sort_count != 0) : (fill_left != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= SINCE_LIMIT;
      fill_left   <= {COUNT_WIDTH{1'b0}};
    end else begin
      if (sort_start) begin
        since_start <= 1;
      end else if (since_start != SINCE_LIMIT) begin
        since_start <= since_start + 1'b1;
      end
      if (sort_start) begin
        fill_left <= (sort_count != 0) ? sort_count - 1'b1 : {COUNT_WIDTH{1'b0}};
      end else if (fill_left != 0) begin
        fill_left <= fill_left - 1'b1;
      end
    end
  end

  always @(*) begin
    assume (!sort_start || (rst_n && since_start >= EVENT_INTERVAL));
    assume (!sort_start || sort_count <= CANDIDATES);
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
  wire                   handshake = out_tvalid & out_tready;
  wire                   last_handshake = handshake & out_tlast;
  wire [COUNT_WIDTH-1:0] header_count = out_tdata[OUT_HEADER_COUNT_LSB+:COUNT_WIDTH];
  wire [DROPS_WIDTH-1:0] header_drops = out_tdata[OUT_HEADER_DROPS_LSB+:DROPS_WIDTH];

  reg                    held_q;
  reg                    link_free_q;
  reg                    last_handshake_q;
  reg                    inside_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q           <= 1'b0;
      link_free_q      <= 1'b1;
      last_handshake_q <= 1'b0;
      inside_event     <= 1'b0;
    end else begin
      held_q           <= out_tvalid & ~out_tready;
      link_free_q      <= ~out_tvalid | last_handshake;
      last_handshake_q <= last_handshake;
      if (handshake) begin
        inside_event <= ~out_tlast;
      end
    end
  end

  wire presenting = out_tvalid & ~inside_event & ~held_q;

  // ---------------------------------------------------------------------------
  // Candidate words in sort order
  // ---------------------------------------------------------------------------
  // The word of a sorted index takes the payload read in the next cycle.
  reg fill_valid_s1;
  reg [SEQUENCE_WIDTH-1:0] fill_record_s1;
  reg [ENTRY_WIDTH-1:0] fill_position_s1;
  reg [INDEX_WIDTH-1:0] fill_index_s1;
  reg fill_valid_s2;
  reg [SEQUENCE_WIDTH-1:0] fill_record_s2;
  reg [ENTRY_WIDTH-1:0] fill_position_s2;

  wire [ PAYLOAD_WIDTH-1:0] fill_payload_s1 = fill_index_s1[INDEX_WIDTH-1]
                                            ? puppi_neutral_payload_read_data : pv_charged_read_data;
  wire [WORD_WIDTH-1:0] fill_word_s1 = {
    {(WORD_WIDTH - OUT_CANDIDATE_INDEX_LSB - INDEX_WIDTH) {1'b0}},
    fill_index_s1,
    fill_payload_s1[PAYLOAD_TYPE_LSB+:TYPE_WIDTH],
    fill_payload_s1[PAYLOAD_WEIGHT_LSB+:WEIGHT_WIDTH],
    fill_payload_s1[PAYLOAD_PHI_LSB+:COORD_WIDTH],
    fill_payload_s1[PAYLOAD_ETA_LSB+:COORD_WIDTH],
    fill_payload_s1[PAYLOAD_PT_LSB+:PT_WIDTH]
  };

  // ---------------------------------------------------------------------------
  // Event records in close order
  // ---------------------------------------------------------------------------
  // A record lives from its sort start until its event is presented or
  // dropped, and at most two are unresolved at once. An event on the link can
  // outlive later records, so its count, bank and slot are copied when its
  // header is presented.
  reg [SEQUENCE_WIDTH-1:0] started;
  reg [SEQUENCE_WIDTH-1:0] resolved;
  reg emitting_valid;
  reg [COUNT_WIDTH-1:0] emitting_count;
  reg emitting_bank;
  reg [1:0] emitting_slot;
  reg [WORD_WIDTH-1:0] emitting_word[0:ENTRIES-1];
  reg [WORD_WIDTH-1:0] event_word[0:EVENTS*ENTRIES-1];
  wire [WORD_WIDTH-1:0] current_word[0:ENTRIES-1];
  reg [COUNT_WIDTH-1:0] sent;
  reg [DROPS_WIDTH-1:0] drops;
  reg [WAIT_WIDTH-1:0] head_wait;
  reg resolve_q;

  reg [AGE_WIDTH-1:0] event_age[0:EVENTS-1];
  reg [COUNT_WIDTH-1:0] event_count[0:EVENTS-1];
  reg event_bank[0:EVENTS-1];
  reg [EVENT_ID_WIDTH-1:0] event_id[0:EVENTS-1];
  reg [MODE_WIDTH-1:0] event_mode[0:EVENTS-1];
  reg [FLAG_WIDTH-1:0] event_flags[0:EVENTS-1];
  reg [1:0] event_slot[0:EVENTS-1];

  wire [SEQUENCE_WIDTH-1:0] unresolved = started - resolved;
  wire resolve = presenting | out_dropped;
  wire current_valid = presenting | emitting_valid;
  wire [COUNT_WIDTH-1:0] current_count = presenting ? event_count[resolved] : emitting_count;
  wire current_bank = presenting ? event_bank[resolved] : emitting_bank;
  wire [1:0] current_slot = presenting ? event_slot[resolved] : emitting_slot;
  integer record;
  integer entry;

  genvar position;

  generate
    for (position = 0; position < ENTRIES; position = position + 1) begin : g_current_word
      assign current_word[position] = presenting ? event_word[{resolved, position[ENTRY_WIDTH-1:0]}]
                                                 : emitting_word[position];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started        <= {SEQUENCE_WIDTH{1'b0}};
      resolved       <= {SEQUENCE_WIDTH{1'b0}};
      emitting_valid <= 1'b0;
      sent           <= {COUNT_WIDTH{1'b0}};
      drops          <= {DROPS_WIDTH{1'b0}};
      head_wait      <= {WAIT_WIDTH{1'b0}};
      resolve_q      <= 1'b0;
      fill_valid_s1  <= 1'b0;
      fill_valid_s2  <= 1'b0;
      for (record = 0; record < EVENTS; record = record + 1) begin
        event_age[record] <= AGE_LIMIT;
      end
    end else begin
      started        <= started + sort_start;
      resolved       <= resolved + resolve;
      fill_valid_s1  <= sort_index_valid;
      fill_valid_s2  <= fill_valid_s1;
      emitting_valid <= current_valid & ~last_handshake;
      if (last_handshake) begin
        sent <= {COUNT_WIDTH{1'b0}};
      end else if (handshake) begin
        sent <= sent + 1'b1;
      end
      if (presenting) begin
        drops <= {DROPS_WIDTH{1'b0}};
      end else if (out_dropped && drops != DROPS_LIMIT) begin
        drops <= drops + 1'b1;
      end
      resolve_q <= resolve;
      if (resolve) begin
        head_wait <= {WAIT_WIDTH{1'b0}};
      end else if (head_wait != WAIT_LIMIT) begin
        head_wait <= head_wait + 1'b1;
      end
      for (record = 0; record < EVENTS; record = record + 1) begin
        if (sort_start && started == record) begin
          event_age[record] <= 1;
        end else if (event_age[record] != AGE_LIMIT) begin
          event_age[record] <= event_age[record] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    emitting_count <= current_count;
    emitting_bank  <= current_bank;
    emitting_slot  <= current_slot;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      emitting_word[entry] <= current_word[entry];
    end
    fill_record_s1   <= sort_start ? started : started - 1'b1;
    fill_position_s1 <= sort_start ? {ENTRY_WIDTH{1'b0}} : since_start[ENTRY_WIDTH-1:0];
    fill_index_s1    <= sort_index;
    fill_record_s2   <= fill_record_s1;
    fill_position_s2 <= fill_position_s1;
    if (fill_valid_s1) begin
      event_word[{fill_record_s1, fill_position_s1}] <= fill_word_s1;
    end
  end

  always @(posedge clk) begin
    if (sort_start) begin
      event_count[started] <= sort_count;
      event_bank[started]  <= sort_descriptor[DESC_BANK_BIT];
      event_id[started]    <= sort_descriptor[DESC_ID_LSB+:EVENT_ID_WIDTH];
      event_mode[started]  <= sort_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
      event_flags[started] <= sort_descriptor[DESC_FLAGS_LSB+:FLAG_WIDTH];
      event_slot[started]  <= u_out.allocate_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration of waiting events
  // ---------------------------------------------------------------------------
  // SLACK of a bank may change in any cycle in which no unresolved event
  // and no event on the link belongs to that bank.
  reg [5:0] slack0_q;
  reg [5:0] slack1_q;
  reg [3:0] bank_in_use;

  always @(posedge clk) begin
    slack0_q <= slack0;
    slack1_q <= slack1;
  end

  always @(*) begin
    bank_in_use = 4'd0;
    for (record = 0; record < EVENTS; record = record + 1) begin
      if (((record - resolved) & (EVENTS - 1)) < unresolved) begin
        bank_in_use[event_bank[record]] = 1'b1;
      end
    end
    if (current_valid) begin
      bank_in_use[current_bank] = 1'b1;
    end
  end

  always @(*) begin
    if (!first_cycle) begin
      assume (!bank_in_use[0] || slack0 == slack0_q);
      assume (!bank_in_use[1] || slack1 == slack1_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest unresolved event
  // ---------------------------------------------------------------------------
  wire [          5:0] head_slack = event_bank[resolved] ? slack1 : slack0;
  wire [AGE_WIDTH-1:0] head_age = event_age[resolved];
  wire [AGE_WIDTH-1:0] head_schedule = OUT_LEAD - event_count[resolved];
  wire [AGE_WIDTH-1:0] head_deadline = head_schedule + head_slack;

  // The oldest waiting event is presented in the cycle after a free link
  // within its window, and dropped in the cycle after it reaches its
  // deadline while the link stays held.
  wire                 head_still = (unresolved != 0) & ~resolve;
  wire                 link_free = ~out_tvalid | last_handshake;
  wire [AGE_WIDTH-1:0] head_next_age = head_age + 1'b1;
  reg                  present_due_q;
  reg                  drop_due_q;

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
    if (!first_cycle && rst_n) begin
      a_resolve_in_order : assert (!resolve || unresolved != 0);
      a_two_waiting : assert (unresolved <= 2);
      a_slot_free : assert (!sort_start || u_out.slot_full_q != 4'b1111);
      a_present_oldest :
      assert (!presenting
          || (out_tdata[HEADER_BIT]
              && out_tdata[OUT_HEADER_ID_LSB+:EVENT_ID_WIDTH] == event_id[resolved]
              && out_tdata[OUT_HEADER_MODE_LSB+:MODE_WIDTH] == event_mode[resolved]
              && out_tdata[OUT_HEADER_BANK_BIT] == event_bank[resolved]
              && out_tdata[OUT_HEADER_FLAGS_LSB+:FLAG_WIDTH] == event_flags[resolved]
              && header_count == event_count[resolved]));
      a_present_drops : assert (!presenting || header_drops == drops);
      a_present_not_early : assert (!presenting || head_age >= head_schedule);
      a_present_not_late : assert (!presenting || head_age <= head_deadline);
      a_drop_oldest : assert (!out_dropped || out_retire_bank == event_bank[resolved]);
      a_drop_late : assert (!out_dropped || head_age >= head_deadline);
      a_drop_blocked : assert (!out_dropped || !link_free_q || head_age > head_deadline);
      a_resolved_in_time :
      assert (unresolved == 0 || head_age <= head_deadline + RESOLVE_MARGIN
          || head_wait <= RESOLVE_MARGIN);
      a_present_when_due : assert (!present_due_q || presenting);
      a_drop_when_due : assert (!drop_due_q || !out_tvalid || presenting || out_dropped);
      a_retire_once : assert (!(out_emitted && out_dropped));
      a_emitted_bank : assert (!out_emitted || out_retire_bank == emitting_bank);
      a_candidate_word :
      assert (CHECK_WORDS == 0 || !(handshake && inside_event)
          || out_tdata == current_word[sent-1'b1]);
      a_slot_kept : assert (!sort_start || !slot_taken[u_out.allocate_slot]);
      a_slot_written :
      assert (!u_out.buffer_write_enable_s2
          || (u_out.buffer_write_address_s2 == {event_slot[started-1'b1], fill_position_s2}
              && fill_record_s2 == started - 1'b1
              && fill_position_s2 < event_count[started-1'b1]));
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants of the unit and the records
  // ---------------------------------------------------------------------------
  // These carry the induction. The queue of fu_out runs one cycle ahead of
  // the records, because a commit or a drop shows at the ports a cycle later.
  wire [SEQUENCE_WIDTH-1:0] queue_first = resolved + resolve;
  wire [SEQUENCE_WIDTH-1:0] queue_level = unresolved - resolve;
  wire [AGE_WIDTH-1:0] queue_schedule = OUT_LEAD - event_count[queue_first];
  wire [ AGE_WIDTH-1:0] queue_deadline = queue_schedule + (event_bank[queue_first] ? slack1 : slack0);
  wire queue_late = (queue_level != 0) & (event_age[queue_first] >= queue_deadline);
  wire [DROPS_WIDTH-1:0] drops_now = (out_dropped && drops != DROPS_LIMIT) ? drops + 1'b1 : drops;

  always @(*) begin
    if (!first_cycle && rst_n) begin
      i_queue_read : assert (u_out.order_read_q == queue_first);
      i_queue_write : assert (u_out.order_write_q == started);
      i_queue_level : assert (u_out.order_level_q == {1'b0, queue_level});
      i_late_head : assert (!queue_late || resolve || (resolve_q && last_handshake_q));
      i_after_last : assert (!last_handshake_q || sent == 0);
      i_held_busy : assert (!held_q || (!last_handshake_q && !link_free_q));
      i_head_wait : assert (!resolve_q || head_wait == 0);
      i_head_since : assert (unresolved == 0 || head_age <= head_wait + HEAD_LEAD);
      i_tvalid : assert (out_tvalid == current_valid);
      i_tlast : assert (out_tlast == (out_tvalid && u_out.emit_left_q == 0));
      i_inside : assert (inside_event == (sent != 0));
      i_held : assert (!held_q || out_tvalid);
      i_sent : assert (!current_valid || sent <= current_count);
      i_current_count : assert (!current_valid || current_count <= CANDIDATES);
      i_idle_sent : assert (current_valid || sent == 0);
      i_emit_left : assert (!current_valid || u_out.emit_left_q == current_count - sent);
      i_emit_slot :
      assert (!current_valid
          || (u_out.emit_slot_q == current_slot && u_out.emit_bank_q == current_bank));
      i_drops : assert (u_out.drop_count_q == (presenting ? {DROPS_WIDTH{1'b0}} : drops_now));
      i_since :
      assert (since_start == SINCE_LIMIT
          ? event_age[started-1'b1] >= SINCE_LIMIT
          : event_age[started-1'b1] == since_start);
      i_fill_left :
      assert (fill_left == ((since_start < event_count[started-1'b1])
          ? event_count[started-1'b1] - since_start : {COUNT_WIDTH{1'b0}}));
      i_newest_count :
      assert (since_start == SINCE_LIMIT || event_count[started-1'b1] <= CANDIDATES);
      i_fill_newest : assert (since_start >= OUT_LEAD - CANDIDATES || unresolved != 0);
      i_fill_valid :
      assert (fill_valid_s1 == (since_start <= event_count[started-1'b1])
          && fill_valid_s2 == (since_start >= 2 && since_start <= event_count[started-1'b1] + 1));
      i_fill_slot :
      assert (fill_left == 0
          || (u_out.fill_slot_q == event_slot[started-1'b1]
              && u_out.fill_position_q == since_start[ENTRY_WIDTH-1:0]));
      i_fill_s1 :
      assert (u_out.payload_valid_s1 == fill_valid_s1
          && (!fill_valid_s1
              || (u_out.payload_index_s1 == fill_index_s1
                  && u_out.payload_neutral_s1 == fill_index_s1[INDEX_WIDTH-1]
                  && u_out.payload_address_s1 == {event_slot[fill_record_s1], fill_position_s1}
                  && fill_record_s1 == started - 1'b1
                  && fill_position_s1 == since_start - 1'b1
                  && fill_position_s1 < event_count[fill_record_s1])));
      i_fill_s2 :
      assert (u_out.buffer_write_enable_s2 == fill_valid_s2
          && (!fill_valid_s2
              || ((CHECK_WORDS == 0
                  || u_out.buffer_write_data_s2 == event_word[{fill_record_s2, fill_position_s2}])
                  && u_out.buffer_write_address_s2 == {event_slot[fill_record_s2], fill_position_s2}
                  && fill_record_s2 == started - 1'b1
                  && fill_position_s2 == since_start - 2'd2
                  && fill_position_s2 < event_count[fill_record_s2])));
      i_read_position :
      assert (!current_valid || sent >= current_count
          || u_out.emit_position_q == sent[ENTRY_WIDTH-1:0] + 1'b1);
      i_read_data :
      assert (CHECK_WORDS == 0 || !current_valid || sent >= current_count
          || u_out.u_buffer.g_flops.ram_read_data_q == current_word[sent[ENTRY_WIDTH-1:0]]);
      i_word_on_link :
      assert (CHECK_WORDS == 0 || !current_valid || sent == 0 || out_tdata == current_word[sent-1'b1]);
    end
  end

  genvar index;
  genvar other;
  wire [3:0] slot_taken;

  generate
    for (index = 0; index < EVENTS; index = index + 1) begin : g_record
      wire [SEQUENCE_WIDTH-1:0] behind = index - resolved;
      wire [SEQUENCE_WIDTH-1:0] queued_behind = index - queue_first;
      wire waiting = behind < unresolved;
      wire queued = queued_behind < queue_level;
      wire live = queued;
      wire [1:0] slot = event_slot[index];
      wire [AGE_WIDTH-1:0] timer = event_age[index] + event_count[index] - TIMER_OFFSET;

      always @(*) begin
        if (!first_cycle && rst_n) begin
          assert (!waiting || event_count[index] <= CANDIDATES);
          assert (!(live && current_valid) || slot != current_slot);
          assert (!waiting || event_age[index] <= AGE_BOUND);
          assert (!live || u_out.slot_full_q[slot]);
          assert (!live
              || (u_out.slot_count_q[slot] == event_count[index]
                  && u_out.slot_bank_q[slot] == event_bank[index]
                  && u_out.slot_id_q[slot] == event_id[index]
                  && u_out.slot_mode_q[slot] == event_mode[index]
                  && u_out.slot_flags_q[slot] == event_flags[index]));
          assert (!queued || u_out.order_slot_q[index] == slot);
          assert (!queued || u_out.slot_timer_q[slot] == timer);
        end
      end

      for (
          position = 0; position < CHECK_WORDS * CANDIDATES; position = position + 1
      ) begin : g_word
        always @(*) begin
          if (!first_cycle && rst_n) begin
            assert (!live || position >= event_count[index]
                || event_age[index] < position + WRITE_DELAY
                || u_out.u_buffer.g_flops.ram_array[{slot, position[ENTRY_WIDTH-1:0]}]
                   == event_word[{index[SEQUENCE_WIDTH-1:0], position[ENTRY_WIDTH-1:0]}]);
          end
        end
      end

      for (other = 0; other < EVENTS; other = other + 1) begin : g_other
        if (other != index) begin : g_pair
          wire other_live = g_record[other].live;
          wire other_waiting = g_record[other].waiting;
          wire [SEQUENCE_WIDTH-1:0] other_behind = g_record[other].behind;

          always @(*) begin
            if (!first_cycle && rst_n) begin
              assert (!(live && other_live) || slot != event_slot[other]);
              assert (!(waiting && other_waiting && behind < other_behind)
                  || event_age[index] >= event_age[other] + EVENT_INTERVAL);
            end
          end
        end
      end
    end
  endgenerate

  generate
    for (index = 0; index < 4; index = index + 1) begin : g_slot
      wire [EVENTS-1:0] holders;

      for (other = 0; other < EVENTS; other = other + 1) begin : g_holder
        assign holders[other] = g_record[other].live && g_record[other].slot == index;
      end

      assign slot_taken[index] = holders != 0 || (current_valid && current_slot == index);

      always @(*) begin
        if (!first_cycle && rst_n) begin
          assert (u_out.slot_full_q[index] == slot_taken[index]);
        end
      end
    end

    for (
        position = 0; position < CHECK_WORDS * CANDIDATES; position = position + 1
    ) begin : g_current_ram
      always @(*) begin
        if (!first_cycle && rst_n) begin
          assert (!current_valid || position >= current_count
              || u_out.u_buffer.g_flops.ram_array[{current_slot, position[ENTRY_WIDTH-1:0]}]
                 == current_word[position]);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Reached in the cover run
  // ---------------------------------------------------------------------------
  // The cover run keeps reset released and starts the first event in cycle 1,
  // so that a drop falls within its depth.
  reg second_cycle = 1'b0;
  reg dropped_seen;

  always @(posedge clk) begin
    second_cycle <= first_cycle;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_seen <= 1'b0;
    end else begin
      dropped_seen <= dropped_seen | out_dropped;
    end
  end

  always @(*) begin
    if (COVER_TRACE && !first_cycle) begin
      assume (rst_n);
      assume (started != 0 || sort_start == second_cycle);
    end
  end

  always @(*) begin
    if (!first_cycle && rst_n) begin
      c_drop : cover (out_dropped);
      c_late_present : cover (presenting && last_handshake_q && head_age > head_schedule);
      c_emit_after_drop : cover (dropped_seen && out_emitted);
    end
  end

endmodule
