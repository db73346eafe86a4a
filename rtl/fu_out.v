// =============================================================================
// fu_out.v
// Output buffer, end-aligned emission and drop rule
// =============================================================================
`include "fu_defaults.vh"

module fu_out #(
    parameter CANDIDATES = `FU_CANDIDATES
) (
    input wire clk,
    input wire rst_n,

    input wire [CFG_WIDTH-1:0] csr_config_bank0,
    input wire [CFG_WIDTH-1:0] csr_config_bank1,

    input wire                   sort_start,
    input wire [ DESC_WIDTH-1:0] sort_descriptor,
    input wire [INDEX_WIDTH-1:0] sort_count,
    input wire                   sort_index_valid,
    input wire [INDEX_WIDTH-1:0] sort_index,

    input wire [PAYLOAD_WIDTH-1:0] pv_charged_read_data,
    input wire [PAYLOAD_WIDTH-1:0] puppi_neutral_payload_read_data,

    output wire                         out_charged_read_enable,
    output wire [TRACK_INDEX_WIDTH-1:0] out_charged_read_address,
    output wire [       SLOT_WIDTH-1:0] out_charged_read_bank,
    output wire                         out_neutral_read_enable,
    output wire [TRACK_INDEX_WIDTH-1:0] out_neutral_read_address,
    output wire                         out_neutral_read_bank,

    output reg  [WORD_WIDTH-1:0] out_tdata,
    output reg                   out_tvalid,
    input  wire                  out_tready,
    output reg                   out_tlast,

    output reg                    out_retire,
    output reg                    out_retire_bank,
    output reg                    out_emitted,
    output reg                    out_dropped,
    output reg [STATUS_WIDTH-1:0] out_status_set
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Buffer layout and timing
  // ---------------------------------------------------------------------------
  function integer entry_width;
    input integer entries;
    begin
      entry_width = 1;
      while ((1 << entry_width) < entries) begin
        entry_width = entry_width + 1;
      end
    end
  endfunction

  localparam SLOTS = 4;
  localparam SLOT_INDEX_WIDTH = 2;
  localparam ENTRY_WIDTH = entry_width(CANDIDATES);
  localparam BUFFER_DEPTH = SLOTS << ENTRY_WIDTH;
  localparam BUFFER_ADDRESS_WIDTH = SLOT_INDEX_WIDTH + ENTRY_WIDTH;
  localparam COUNT_WIDTH = entry_width(CANDIDATES + 1);
  localparam DROPS_WIDTH = OUT_HEADER_DROPS_WIDTH;
  localparam TIMER_WIDTH = 8;
  localparam STALL_WIDTH = SLACK_WIDTH + 1;

  // The timer of a waiting event reads t - (S - 1), where S is the cycle of
  // its scheduled header. It starts one cycle after sort_start.
  localparam OUT_LEAD = OUT_LAST_OFFSET - SORT_START_OFFSET;
  localparam TIMER_START = OUT_LEAD - 2;

  localparam [TIMER_WIDTH-1:0] TIMER_LOAD = TIMER_START[TIMER_WIDTH-1:0];
  localparam [TIMER_WIDTH-1:0] TIMER_LIMIT = {1'b0, {(TIMER_WIDTH - 1) {1'b1}}};
  localparam [DROPS_WIDTH-1:0] DROPS_LIMIT = {DROPS_WIDTH{1'b1}};
  localparam [STALL_WIDTH-1:0] STALL_LIMIT = {STALL_WIDTH{1'b1}};

  // ---------------------------------------------------------------------------
  // Payload reads
  // ---------------------------------------------------------------------------
  reg [           SLOTS-1:0] slot_full_q;
  reg [SLOT_INDEX_WIDTH-1:0] fill_slot_q;
  reg [SLOT_INDEX_WIDTH-1:0] allocate_slot;

  // A held event can keep its slot while later events are dropped around it,
  // so slots free out of order and the lowest free one is taken.
  always @(*) begin
    casez (slot_full_q)
      4'b???0: allocate_slot = 2'd0;
      4'b??01: allocate_slot = 2'd1;
      4'b?011: allocate_slot = 2'd2;
      default: allocate_slot = 2'd3;
    endcase
  end
  reg [SLOT_WIDTH-1:0] fill_bank_q;
  reg [ENTRY_WIDTH-1:0] fill_position_q;

  wire [SLOT_INDEX_WIDTH-1:0] fill_slot = sort_start ? allocate_slot : fill_slot_q;
  wire [      SLOT_WIDTH-1:0] fill_bank = sort_start ? sort_descriptor[DESC_SLOT4_LSB+:SLOT_WIDTH]
                                                     : fill_bank_q;
  wire [ENTRY_WIDTH-1:0] fill_position = sort_start ? {ENTRY_WIDTH{1'b0}} : fill_position_q;
  wire fill_neutral = sort_index[INDEX_WIDTH-1];
  wire [COUNT_WIDTH-1:0] start_count = sort_count[COUNT_WIDTH-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_slot_q     <= {SLOT_INDEX_WIDTH{1'b0}};
      fill_bank_q     <= {SLOT_WIDTH{1'b0}};
      fill_position_q <= {ENTRY_WIDTH{1'b0}};
    end else begin
      fill_slot_q     <= fill_slot;
      fill_bank_q     <= fill_bank;
      fill_position_q <= fill_position + 1'b1;
    end
  end

  assign out_charged_read_enable  = sort_index_valid & ~fill_neutral;
  assign out_charged_read_address = sort_index[TRACK_INDEX_WIDTH-1:0];
  assign out_charged_read_bank    = fill_bank;
  assign out_neutral_read_enable  = sort_index_valid & fill_neutral;
  assign out_neutral_read_address = sort_index[TRACK_INDEX_WIDTH-1:0];
  assign out_neutral_read_bank    = fill_bank[0];

  // ---------------------------------------------------------------------------
  // Candidate words
  // ---------------------------------------------------------------------------
  reg payload_valid_s1;
  reg payload_neutral_s1;
  reg [INDEX_WIDTH-1:0] payload_index_s1;
  reg [BUFFER_ADDRESS_WIDTH-1:0] payload_address_s1;

  reg buffer_write_enable_s2;
  reg [BUFFER_ADDRESS_WIDTH-1:0] buffer_write_address_s2;
  reg [WORD_WIDTH-1:0] buffer_write_data_s2;

  wire [PAYLOAD_WIDTH-1:0] payload_s1 = payload_neutral_s1 ? puppi_neutral_payload_read_data
                                                           : pv_charged_read_data;
  wire [WORD_WIDTH-1:0] candidate_word_s1 = {
    {(WORD_WIDTH - OUT_CANDIDATE_INDEX_LSB - INDEX_WIDTH) {1'b0}},
    payload_index_s1,
    payload_s1[PAYLOAD_TYPE_LSB+:TYPE_WIDTH],
    payload_s1[PAYLOAD_WEIGHT_LSB+:WEIGHT_WIDTH],
    payload_s1[PAYLOAD_PHI_LSB+:COORD_WIDTH],
    payload_s1[PAYLOAD_ETA_LSB+:COORD_WIDTH],
    payload_s1[PAYLOAD_PT_LSB+:PT_WIDTH]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_valid_s1       <= 1'b0;
      buffer_write_enable_s2 <= 1'b0;
    end else begin
      payload_valid_s1       <= sort_index_valid;
      buffer_write_enable_s2 <= payload_valid_s1;
    end
  end

  always @(posedge clk) begin
    payload_neutral_s1      <= fill_neutral;
    payload_index_s1        <= sort_index;
    payload_address_s1      <= {fill_slot, fill_position};
    buffer_write_address_s2 <= payload_address_s1;
    buffer_write_data_s2    <= candidate_word_s1;
  end

  // ---------------------------------------------------------------------------
  // Event slots
  // ---------------------------------------------------------------------------
  reg [EVENT_ID_WIDTH-1:0] slot_id_q[0:SLOTS-1];
  reg [MODE_WIDTH-1:0] slot_mode_q[0:SLOTS-1];
  reg [SLOTS-1:0] slot_bank_q;
  reg [FLAG_WIDTH-1:0] slot_flags_q[0:SLOTS-1];
  reg [COUNT_WIDTH-1:0] slot_count_q[0:SLOTS-1];
  reg [TIMER_WIDTH-1:0] slot_timer_q[0:SLOTS-1];

  reg [SLOT_INDEX_WIDTH-1:0] order_slot_q[0:SLOTS-1];
  reg [SLOT_INDEX_WIDTH-1:0] order_write_q;
  reg [SLOT_INDEX_WIDTH-1:0] order_read_q;
  reg [SLOT_INDEX_WIDTH:0] order_level_q;
  wire [SLOT_INDEX_WIDTH-1:0] head_slot_q = order_slot_q[order_read_q];
  reg [SLOT_INDEX_WIDTH-1:0] emit_slot_q;
  reg emit_bank_q;
  reg [COUNT_WIDTH-1:0] emit_left_q;
  reg [ENTRY_WIDTH-1:0] emit_position_q;
  reg [DROPS_WIDTH-1:0] drop_count_q;
  reg [STALL_WIDTH-1:0] stall_count_q;

  // ---------------------------------------------------------------------------
  // Drop rule
  // ---------------------------------------------------------------------------
  wire [SLACK_WIDTH-1:0] slack_bank0 = csr_config_bank0[CFG_SLACK_LSB+:SLACK_WIDTH];
  wire [SLACK_WIDTH-1:0] slack_bank1 = csr_config_bank1[CFG_SLACK_LSB+:SLACK_WIDTH];

  wire head_waiting = (order_level_q != 0);
  wire [TIMER_WIDTH-1:0] head_timer = slot_timer_q[head_slot_q];
  wire head_bank = slot_bank_q[head_slot_q];
  wire [COUNT_WIDTH-1:0] head_count = slot_count_q[head_slot_q];
  wire [SLACK_WIDTH-1:0] head_slack = head_bank ? slack_bank1 : slack_bank0;
  wire [SLACK_WIDTH-1:0] emit_slack = emit_bank_q ? slack_bank1 : slack_bank0;

  wire head_due = head_waiting & ~head_timer[TIMER_WIDTH-1];
  wire head_in_time = head_timer[TIMER_WIDTH-2:0] <= {1'b0, head_slack};
  wire head_at_deadline = head_timer[TIMER_WIDTH-2:0] >= {1'b0, head_slack};

  wire word_accept = out_tvalid & out_tready;
  wire last_accept = word_accept & out_tlast;
  wire link_free = ~out_tvalid | (out_tready & out_tlast);

  // A late event whose slot is reached in the cycle of a last handshake is
  // dropped one cycle later, so that two retires never meet in one cycle.
  wire commit = head_due & head_in_time & link_free;
  wire drop = head_due & head_at_deadline & ~commit & ~last_accept;

  reg [OUT_HEADER_COUNT_WIDTH-1:0] header_count;

  always @(*) begin
    header_count                  = {OUT_HEADER_COUNT_WIDTH{1'b0}};
    header_count[COUNT_WIDTH-1:0] = head_count;
  end

  wire [WORD_WIDTH-1:0] header_word = {
    1'b1,
    {(WORD_WIDTH - 1 - OUT_HEADER_DROPS_LSB - DROPS_WIDTH) {1'b0}},
    drop_count_q,
    slot_flags_q[head_slot_q],
    header_count,
    head_bank,
    slot_mode_q[head_slot_q],
    slot_id_q[head_slot_q]
  };

  // ---------------------------------------------------------------------------
  // Slot bookkeeping
  // ---------------------------------------------------------------------------
  integer slot;

  wire order_pop = commit | drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q   <= {SLOTS{1'b0}};
      order_write_q <= {SLOT_INDEX_WIDTH{1'b0}};
      order_read_q  <= {SLOT_INDEX_WIDTH{1'b0}};
      order_level_q <= {(SLOT_INDEX_WIDTH + 1) {1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        order_slot_q[slot] <= {SLOT_INDEX_WIDTH{1'b0}};
        slot_timer_q[slot] <= {TIMER_WIDTH{1'b0}};
      end
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (slot_timer_q[slot] != TIMER_LIMIT) begin
          slot_timer_q[slot] <= slot_timer_q[slot] + 1'b1;
        end
      end
      if (last_accept) begin
        slot_full_q[emit_slot_q] <= 1'b0;
      end
      if (drop) begin
        slot_full_q[head_slot_q] <= 1'b0;
      end
      if (order_pop) begin
        order_read_q <= order_read_q + 1'b1;
      end
      order_level_q <= order_level_q + {{SLOT_INDEX_WIDTH{1'b0}}, sort_start}
                     - {{SLOT_INDEX_WIDTH{1'b0}}, order_pop};
      if (sort_start) begin
        slot_full_q[allocate_slot] <= 1'b1;
        slot_timer_q[allocate_slot]  <= {{(TIMER_WIDTH - COUNT_WIDTH) {1'b0}}, start_count}
                                      - TIMER_LOAD;
        order_slot_q[order_write_q] <= allocate_slot;
        order_write_q <= order_write_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sort_start) begin
      slot_id_q[allocate_slot]    <= sort_descriptor[DESC_ID_LSB+:EVENT_ID_WIDTH];
      slot_mode_q[allocate_slot]  <= sort_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
      slot_bank_q[allocate_slot]  <= sort_descriptor[DESC_BANK_BIT];
      slot_flags_q[allocate_slot] <= sort_descriptor[DESC_FLAGS_LSB+:FLAG_WIDTH];
      slot_count_q[allocate_slot] <= start_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Emission
  // ---------------------------------------------------------------------------
  wire next_accept = word_accept & ~out_tlast;
  wire buffer_read_enable = (commit & (head_count != 0)) | (next_accept & (emit_left_q > 1));
  wire [BUFFER_ADDRESS_WIDTH-1:0] buffer_read_address = commit ? {head_slot_q, {ENTRY_WIDTH{1'b0}}}
                                                               : {emit_slot_q, emit_position_q};
  wire [WORD_WIDTH-1:0] buffer_read_data;

  fu_ram_1r1w #(
      .DEPTH        (BUFFER_DEPTH),
      .WIDTH        (WORD_WIDTH),
      .ADDRESS_WIDTH(BUFFER_ADDRESS_WIDTH)
  ) u_buffer (
      .clk          (clk),
      .write_enable (buffer_write_enable_s2),
      .write_address(buffer_write_address_s2),
      .write_data   (buffer_write_data_s2),
      .read_enable  (buffer_read_enable),
      .read_address (buffer_read_address),
      .read_data    (buffer_read_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tvalid      <= 1'b0;
      out_tlast       <= 1'b0;
      emit_slot_q     <= {SLOT_INDEX_WIDTH{1'b0}};
      emit_bank_q     <= 1'b0;
      emit_left_q     <= {COUNT_WIDTH{1'b0}};
      emit_position_q <= {ENTRY_WIDTH{1'b0}};
    end else if (commit) begin
      out_tvalid      <= 1'b1;
      out_tlast       <= (head_count == 0);
      emit_slot_q     <= head_slot_q;
      emit_bank_q     <= head_bank;
      emit_left_q     <= head_count;
      emit_position_q <= {{(ENTRY_WIDTH - 1) {1'b0}}, 1'b1};
    end else if (last_accept) begin
      out_tvalid <= 1'b0;
      out_tlast  <= 1'b0;
    end else if (next_accept) begin
      out_tlast   <= (emit_left_q == 1);
      emit_left_q <= emit_left_q - 1'b1;
      if (emit_left_q > 1) begin
        emit_position_q <= emit_position_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      out_tdata <= header_word;
    end else if (next_accept) begin
      out_tdata <= buffer_read_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Retire, drop count and status
  // ---------------------------------------------------------------------------
  wire stall = out_tvalid & ~out_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_retire      <= 1'b0;
      out_retire_bank <= 1'b0;
      out_emitted     <= 1'b0;
      out_dropped     <= 1'b0;
      out_status_set  <= {STATUS_WIDTH{1'b0}};
      drop_count_q    <= {DROPS_WIDTH{1'b0}};
      stall_count_q   <= {STALL_WIDTH{1'b0}};
    end else begin
      out_retire                          <= last_accept | drop;
      out_retire_bank                     <= drop ? head_bank : emit_bank_q;
      out_emitted                         <= last_accept;
      out_dropped                         <= drop;
      out_status_set                      <= {STATUS_WIDTH{1'b0}};
      out_status_set[STATUS_OUTPUT_DROP]  <= drop;
      out_status_set[STATUS_OUTPUT_STALL] <= stall & (stall_count_q == {1'b0, emit_slack});
      if (commit) begin
        drop_count_q <= {DROPS_WIDTH{1'b0}};
      end else if (drop & (drop_count_q != DROPS_LIMIT)) begin
        drop_count_q <= drop_count_q + 1'b1;
      end
      if (commit) begin
        stall_count_q <= {STALL_WIDTH{1'b0}};
      end else if (stall & (stall_count_q != STALL_LIMIT)) begin
        stall_count_q <= stall_count_q + 1'b1;
      end
    end
  end

  wire unused_bits = &{
    1'b0,
    sort_descriptor,
    sort_count,
    csr_config_bank0,
    csr_config_bank1,
    buffer_read_data[WORD_WIDTH-1:WORD_WIDTH-1]
  };

endmodule
