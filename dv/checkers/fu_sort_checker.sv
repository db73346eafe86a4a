// =============================================================================
// fu_sort_checker.sv
// Bound assertions for the candidate sorter
// =============================================================================
`include "fu_defaults.vh"

module fu_sort_checker #(
    parameter TRACKS              = `FU_TRACKS,
    parameter PAIR_UNITS          = `FU_PAIR_UNITS,
    parameter CANDIDATES          = `FU_CANDIDATES,
    parameter BLOCK_SIZE          = 16,
    parameter KEY_WIDTH           = 23,
    parameter NEUTRAL_STORE_WIDTH = 5,
    parameter CHARGED_STORE_WIDTH = 7
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           pv_start,
    input wire                           puppi_start,
    input wire                           puppi_key_strobe,
    input wire                           puppi_done,
    input wire [                   70:0] puppi_descriptor,
    input wire                           sort_start,
    input wire [                    5:0] sort_count,
    input wire                           sort_index_valid,
    input wire [                    5:0] sort_index,
    input wire                           top_node_run,
    input wire [          KEY_WIDTH-1:0] top_key,
    input wire                           neutral_drain,
    input wire [                    1:0] neutral_slot_q,
    input wire [NEUTRAL_STORE_WIDTH-1:0] neutral_write_address,
    input wire                           merge_stop,
    input wire [                    1:0] merge_slot_q,
    input wire                           charged_write_enable_q,
    input wire [CHARGED_STORE_WIDTH-1:0] charged_write_address_q,
    input wire                           list_push,
    input wire                           list_pop,
    input wire [                    1:0] list_level_q,
    input wire                           charged_list_done,
    input wire                           neutral_fetch_read_enable,
    input wire [NEUTRAL_STORE_WIDTH-1:0] neutral_fetch_read_address,
    input wire                           charged_fetch_read_enable,
    input wire [CHARGED_STORE_WIDTH-1:0] charged_fetch_read_address
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PUPPI_DONE_OFFSET = puppi_done_offset(PAIR_UNITS);
  localparam SORT_DELAY = SORT_START_OFFSET - PUPPI_START_OFFSET;
  localparam DONE_DELAY = PUPPI_DONE_OFFSET - PUPPI_START_OFFSET;
  localparam NEUTRAL_BANK_BIT = NEUTRAL_STORE_WIDTH - 1;
  localparam CHARGED_ENTRY_WIDTH = CHARGED_STORE_WIDTH - SLOT_WIDTH;

  // ---------------------------------------------------------------------------
  // Strobe spacing and offsets
  // ---------------------------------------------------------------------------
  integer pv_gap;
  integer puppi_gap;
  integer puppi_slot;
  reg     pv_seen;
  reg     puppi_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pv_gap     <= 0;
      puppi_gap  <= 0;
      puppi_slot <= 1000;
      pv_seen    <= 1'b0;
      puppi_seen <= 1'b0;
    end else begin
      pv_gap     <= pv_start ? 1 : pv_gap + 1;
      puppi_gap  <= puppi_start ? 1 : puppi_gap + 1;
      puppi_slot <= puppi_start ? 1 : (puppi_slot < 1000 ? puppi_slot + 1 : puppi_slot);
      if (pv_start) begin
        pv_seen <= 1'b1;
      end
      if (puppi_start) begin
        puppi_seen <= 1'b1;
      end
    end
  end

  wire [31:0] slot_now = puppi_start ? 0 : puppi_slot;
  wire key_slot = (slot_now < BLOCK_SIZE)
              | ((slot_now >= PUPPI_SECOND_BLOCK) & (slot_now < PUPPI_SECOND_BLOCK + BLOCK_SIZE));

  a_pv_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_start && pv_seen |-> pv_gap >= EVENT_INTERVAL);

  a_puppi_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      puppi_start && puppi_seen |-> puppi_gap >= EVENT_INTERVAL);

  a_puppi_done_offset :
  assert property (@(posedge clk) disable iff (!rst_n) puppi_start |-> ##DONE_DELAY puppi_done);

  a_strobe_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) puppi_key_strobe |-> key_slot);

  a_sort_start_offset :
  assert property (@(posedge clk) disable iff (!rst_n) puppi_start |-> ##SORT_DELAY sort_start);

  a_sort_start_only_scheduled :
  assert property (@(posedge clk) disable iff (!rst_n) sort_start |-> $past(
      puppi_start, SORT_DELAY
  ));

  // ---------------------------------------------------------------------------
  // Index stream
  // ---------------------------------------------------------------------------
  integer stream_position;
  integer stream_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_position <= CANDIDATES;
      stream_count    <= 0;
    end else if (sort_start) begin
      stream_position <= 1;
      stream_count    <= sort_count;
    end else if (stream_position < CANDIDATES) begin
      stream_position <= stream_position + 1;
    end
  end

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) sort_start |-> sort_count <= CANDIDATES);

  a_first_index_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_start |-> sort_index_valid == (sort_count != 0));

  a_index_valid_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sort_start && stream_position < CANDIDATES
      |-> sort_index_valid == (stream_position < stream_count));

  a_index_quiet_after_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sort_start && stream_position >= CANDIDATES |-> !sort_index_valid);

  a_index_never_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_index_valid |-> sort_index < TRACKS || sort_index >= 32);

  // ---------------------------------------------------------------------------
  // Merge order
  // ---------------------------------------------------------------------------
  reg [KEY_WIDTH-1:0] previous_key;
  reg                 previous_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_run <= 1'b0;
      previous_key <= {KEY_WIDTH{1'b0}};
    end else begin
      previous_run <= top_node_run;
      previous_key <= top_key;
    end
  end

  a_merge_strictly_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      top_node_run && previous_run && top_key[KEY_WIDTH-1]
      |-> previous_key[KEY_WIDTH-1] && previous_key > top_key);

  a_list_buffer_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) list_pop |-> list_level_q != 0);

  a_list_buffer_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) list_push |-> list_level_q < 2);

  // ---------------------------------------------------------------------------
  // Key store banks
  // ---------------------------------------------------------------------------
  // A bank is held from the first write of its event to the end of that
  // event's final merge.
  reg  [1:0] neutral_bank_busy;
  reg  [3:0] charged_bank_busy;
  reg        neutral_drain_previous;
  reg        charged_write_previous;

  wire       neutral_drain_first = neutral_drain & ~neutral_drain_previous;
  wire       charged_write_first = charged_write_enable_q & ~charged_write_previous;
  wire [1:0] charged_write_bank = charged_write_address_q[CHARGED_ENTRY_WIDTH+:SLOT_WIDTH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neutral_bank_busy      <= 2'b00;
      charged_bank_busy      <= 4'b0000;
      neutral_drain_previous <= 1'b0;
      charged_write_previous <= 1'b0;
    end else begin
      neutral_drain_previous <= neutral_drain;
      charged_write_previous <= charged_write_enable_q;
      if (merge_stop) begin
        neutral_bank_busy[merge_slot_q[0]] <= 1'b0;
        charged_bank_busy[merge_slot_q]    <= 1'b0;
      end
      if (neutral_drain_first) begin
        neutral_bank_busy[neutral_write_address[NEUTRAL_BANK_BIT]] <= 1'b1;
      end
      if (charged_write_first) begin
        charged_bank_busy[charged_write_bank] <= 1'b1;
      end
    end
  end

  a_neutral_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      neutral_drain_first |-> !neutral_bank_busy[neutral_write_address[NEUTRAL_BANK_BIT]]);

  a_neutral_bank_held_by_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      neutral_drain && !neutral_drain_first |-> neutral_bank_busy[neutral_write_address[NEUTRAL_BANK_BIT]]);

  a_charged_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      charged_write_first |-> !charged_bank_busy[charged_write_bank]);

  a_neutral_read_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      neutral_fetch_read_enable |-> neutral_bank_busy[neutral_fetch_read_address[NEUTRAL_BANK_BIT]]);

  a_charged_read_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      charged_fetch_read_enable |-> charged_bank_busy[charged_fetch_read_address[CHARGED_ENTRY_WIDTH+:SLOT_WIDTH]]);

  // ---------------------------------------------------------------------------
  // Charged lists waiting for their neutrals
  // ---------------------------------------------------------------------------
  // The sorter's queue keeps no level, so the checker counts the lists that
  // are done and not yet taken by a puppi_start.
  integer ready_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_level <= 0;
    end else begin
      ready_level <= ready_level + (charged_list_done ? 1 : 0) - (puppi_start ? 1 : 0);
    end
  end

  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) charged_list_done |-> ready_level < 4);

  a_charged_before_neutral :
  assert property (@(posedge clk) disable iff (!rst_n) puppi_start |-> ready_level > 0);

  a_descriptor_slot_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      puppi_done |-> puppi_descriptor[DESC_SLOT4_LSB+:SLOT_WIDTH] == neutral_slot_q);

  a_neutral_bank_is_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      neutral_drain |-> neutral_write_address[NEUTRAL_BANK_BIT] == neutral_slot_q[0]);

endmodule

bind fu_sort fu_sort_checker #(
    .TRACKS             (TRACKS),
    .PAIR_UNITS         (PAIR_UNITS),
    .CANDIDATES         (CANDIDATES),
    .BLOCK_SIZE         (BLOCK_SIZE),
    .KEY_WIDTH          (KEY_WIDTH),
    .NEUTRAL_STORE_WIDTH(NEUTRAL_STORE_WIDTH),
    .CHARGED_STORE_WIDTH(CHARGED_STORE_WIDTH)
) u_checker (.*);
