// =============================================================================
// fu_sort.v
// Candidate key sorter and merge-truncate to the top list
// =============================================================================
`include "fu_defaults.vh"

module fu_sort #(
    parameter TRACKS     = `FU_TRACKS,
    parameter PAIR_UNITS = `FU_PAIR_UNITS,
    parameter CANDIDATES = `FU_CANDIDATES
) (
    input wire clk,
    input wire rst_n,

    input wire                   pv_start,
    input wire [ DESC_WIDTH-1:0] pv_descriptor,
    input wire                   pv_key_valid,
    input wire [   PT_WIDTH-1:0] pv_key_pt,
    input wire [INDEX_WIDTH-1:0] pv_key_index,

    input wire                   puppi_start,
    input wire                   puppi_key_strobe,
    input wire                   puppi_key_valid,
    input wire [   PT_WIDTH-1:0] puppi_key_pt,
    input wire [INDEX_WIDTH-1:0] puppi_key_index,
    input wire                   puppi_done,
    input wire [ DESC_WIDTH-1:0] puppi_descriptor,

    output reg                    sort_start,
    output reg [  DESC_WIDTH-1:0] sort_descriptor,
    output reg [ INDEX_WIDTH-1:0] sort_count,
    output reg                    sort_index_valid,
    output reg [ INDEX_WIDTH-1:0] sort_index,
    output reg [STATUS_WIDTH-1:0] sort_status_set
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes and program offsets
  // ---------------------------------------------------------------------------
  // A key is {valid, pT, inverted index}, so one unsigned compare orders by pT,
  // then lower index, and every absent key is zero and sorts last.
  localparam KEY_WIDTH = 1 + PT_WIDTH + INDEX_WIDTH;

  // Bits that hold every value up to and including the argument, at least one
  function integer value_width;
    input integer value;
    begin
      value_width = 1;
      while ((1 << value_width) <= value) begin
        value_width = value_width + 1;
      end
    end
  endfunction

  // A block holds one neutral block of PAIR_UNITS keys or half of the tracks.
  function integer block_size;
    input integer tracks;
    input integer pair_units;
    begin
      block_size = 2;
      while ((block_size < pair_units) | (2 * block_size < tracks)) begin
        block_size = 2 * block_size;
      end
    end
  endfunction

  localparam BLOCK_SIZE = block_size(TRACKS, PAIR_UNITS);
  localparam BLOCK_LOG = value_width(BLOCK_SIZE) - 1;
  localparam BLOCK_BUS_WIDTH = BLOCK_SIZE * KEY_WIDTH;
  localparam SORT_STAGES = BLOCK_LOG * (BLOCK_LOG + 1) / 2;
  localparam STAGE_WIDTH = value_width(SORT_STAGES - 1);
  localparam PHASE_WIDTH = 7;

  // Sizes a schedule count; the counts are far below the phase range.
  function [PHASE_WIDTH-1:0] phase_count;
    /* verilator lint_off UNUSEDSIGNAL */
    input integer value;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      phase_count = value[PHASE_WIDTH-1:0];
    end
  endfunction

  localparam [PHASE_WIDTH-1:0] TRACK_SLOTS = phase_count(TRACKS);
  localparam [PHASE_WIDTH-1:0] BLOCK_PHASES = phase_count(BLOCK_SIZE);
  localparam [PHASE_WIDTH-1:0] STAGE_PHASES = phase_count(SORT_STAGES);
  localparam [PHASE_WIDTH-1:0] CHARGED_PHASES = phase_count(2 * BLOCK_SIZE);
  localparam TOTAL_WIDTH = INDEX_WIDTH + 1;
  localparam CHARGED_SLOTS = 2 * BLOCK_SIZE;
  localparam CHARGED_ENTRY_WIDTH = BLOCK_LOG + 1;
  localparam CHARGED_STORE_WIDTH = SLOT_WIDTH + CHARGED_ENTRY_WIDTH;
  localparam CHARGED_STORE_DEPTH = 4 * CHARGED_SLOTS;
  localparam NEUTRAL_ENTRY_WIDTH = BLOCK_LOG;
  localparam NEUTRAL_STORE_WIDTH = 1 + NEUTRAL_ENTRY_WIDTH;
  localparam NEUTRAL_STORE_DEPTH = 2 * BLOCK_SIZE;
  localparam READY_DEPTH = 4;
  localparam READY_POINTER_WIDTH = 2;
  localparam LIST_FIFO_DEPTH = 2;

  // Charged program, cycles after pv_start
  localparam [PHASE_WIDTH-1:0] CHARGED_LOAD0 = BLOCK_PHASES;
  localparam [PHASE_WIDTH-1:0] CHARGED_SORT0 = CHARGED_LOAD0 + 1;
  localparam [PHASE_WIDTH-1:0] CHARGED_LOAD1 = CHARGED_PHASES;
  localparam [PHASE_WIDTH-1:0] CHARGED_SORT1 = CHARGED_LOAD1 + 1;
  localparam [PHASE_WIDTH-1:0] CHARGED_MERGE = CHARGED_SORT1 + STAGE_PHASES;

  // Neutral program, cycles after puppi_start
  localparam [PHASE_WIDTH-1:0] NEUTRAL_SORT0 = BLOCK_PHASES;
  localparam [PHASE_WIDTH-1:0] NEUTRAL_DRAIN = NEUTRAL_SORT0 + STAGE_PHASES;
  localparam [PHASE_WIDTH-1:0] NEUTRAL_SORT1 = PUPPI_SECOND_BLOCK + BLOCK_PHASES;
  localparam [PHASE_WIDTH-1:0] NEUTRAL_COPY = NEUTRAL_SORT1 + STAGE_PHASES;
  localparam SORT_DISTANCE = SORT_START_OFFSET - PUPPI_START_OFFSET;
  localparam [PHASE_WIDTH-1:0] SORT_LEAD = SORT_DISTANCE[PHASE_WIDTH-1:0];
  localparam [PHASE_WIDTH-1:0] MERGE_BEGIN = NEUTRAL_COPY - 2;

  // Final merge program, cycles after MERGE_BEGIN. The list node needs one
  // cycle of its own output in the list buffer before the top node selects.
  localparam [PHASE_WIDTH-1:0] MERGE_NEUTRAL = NEUTRAL_COPY + 1 - MERGE_BEGIN;
  localparam [PHASE_WIDTH-1:0] MERGE_FETCH_CHARGED = SORT_LEAD - 4 - MERGE_BEGIN;
  localparam [PHASE_WIDTH-1:0] MERGE_SELECT = SORT_LEAD - 1 - MERGE_BEGIN;
  localparam [PHASE_WIDTH-1:0] MERGE_END = MERGE_SELECT + phase_count(CANDIDATES);

  localparam [PHASE_WIDTH-1:0] PHASE_IDLE = {PHASE_WIDTH{1'b1}};
  localparam [TOTAL_WIDTH-1:0] CANDIDATE_TOTAL = phase_count(CANDIDATES);
  localparam [INDEX_WIDTH-1:0] CANDIDATE_LIMIT = CANDIDATE_TOTAL[INDEX_WIDTH-1:0];

  // A read-ahead stream is popped at most CANDIDATES + 2 times and reads three
  // entries ahead, so its position must not wrap before CANDIDATES + 5.
  localparam REACH_WIDTH = value_width(CANDIDATES + 5);
  localparam NEUTRAL_POSITION_WIDTH = (NEUTRAL_ENTRY_WIDTH + 2 > REACH_WIDTH)
                                    ? NEUTRAL_ENTRY_WIDTH + 2 : REACH_WIDTH;
  localparam CHARGED_POSITION_WIDTH = (CHARGED_ENTRY_WIDTH + 2 > REACH_WIDTH)
                                    ? CHARGED_ENTRY_WIDTH + 2 : REACH_WIDTH;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  localparam CHARGED_DONE_CYCLE = 4 * BLOCK_SIZE + 1 + SORT_STAGES;
  localparam NEUTRAL_COPY_CYCLE = PUPPI_SECOND_BLOCK + BLOCK_SIZE + SORT_STAGES;

  // The charged merge must leave the block before the next event's first
  // load, and the list must be ready before the event's puppi_start.
  localparam CHARGED_FITS = (CHARGED_DONE_CYCLE <= EVENT_INTERVAL + BLOCK_SIZE)
                          & (PV_START_OFFSET + CHARGED_DONE_CYCLE < PUPPI_START_OFFSET);
  // Neutral block 0 must be sorted and drained before block 1 arrives.
  localparam NEUTRAL_FITS = (BLOCK_SIZE + SORT_STAGES <= PUPPI_SECOND_BLOCK);
  // The list node must push once before the top node selects, and the final
  // merge must stop before the next event's merge begins.
  localparam MERGE_FITS = (NEUTRAL_COPY_CYCLE + 2 < SORT_DISTANCE - 1)
                        & (SORT_DISTANCE + 1 - NEUTRAL_COPY_CYCLE + CANDIDATES < EVENT_INTERVAL);

  generate
    // Verilog-2005 has no $error, so a missing module stops elaboration
    if (!CHARGED_FITS) begin : g_charged_check
      fu_sort_error_charged_blocks_exceed_interval u_error ();
    end
    if (!NEUTRAL_FITS) begin : g_neutral_check
      fu_sort_error_neutral_blocks_exceed_schedule u_error ();
    end
    if (!MERGE_FITS) begin : g_merge_check
      fu_sort_error_candidates_exceed_merge u_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Charged program counters
  // ---------------------------------------------------------------------------
  reg [PHASE_WIDTH-1:0] charged_phase_q;
  reg [PHASE_WIDTH-1:0] charged_merge_phase_q;
  wire [PHASE_WIDTH-1:0] charged_phase = pv_start ? {PHASE_WIDTH{1'b0}} : charged_phase_q;
  wire charged_merge_begin = (charged_phase == CHARGED_MERGE);
  wire [PHASE_WIDTH-1:0] charged_merge_phase = charged_merge_begin ? {PHASE_WIDTH{1'b0}}
                                                                   : charged_merge_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_phase_q       <= PHASE_IDLE;
      charged_merge_phase_q <= PHASE_IDLE;
    end else begin
      if (charged_phase != PHASE_IDLE) begin
        charged_phase_q <= charged_phase + 1'b1;
      end
      if (charged_merge_phase != PHASE_IDLE) begin
        charged_merge_phase_q <= charged_merge_phase + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Charged key intake
  // ---------------------------------------------------------------------------
  wire charged_key_taken = pv_key_valid & (charged_phase < TRACK_SLOTS);
  wire [KEY_WIDTH-1:0] charged_key = charged_key_taken ? {1'b1, pv_key_pt, ~pv_key_index}
                                                       : {KEY_WIDTH{1'b0}};

  reg [BLOCK_BUS_WIDTH-1:0] charged_load_q;
  reg [SLOT_WIDTH-1:0] charged_slot_q;
  reg [FLAG_WIDTH-1:0] charged_flags_q;
  reg [TOTAL_WIDTH-1:0] charged_count_q;

  always @(posedge clk) begin
    charged_load_q <= {charged_key, charged_load_q[BLOCK_BUS_WIDTH-1:KEY_WIDTH]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_slot_q  <= {SLOT_WIDTH{1'b0}};
      charged_flags_q <= {FLAG_WIDTH{1'b0}};
      charged_count_q <= {TOTAL_WIDTH{1'b0}};
    end else if (pv_start) begin
      charged_slot_q  <= pv_descriptor[DESC_SLOT4_LSB+:SLOT_WIDTH];
      charged_flags_q <= pv_descriptor[DESC_FLAGS_LSB+:FLAG_WIDTH];
      charged_count_q <= {{(TOTAL_WIDTH - 1) {1'b0}}, charged_key_taken};
    end else if (charged_key_taken) begin
      charged_count_q <= charged_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Charged block sort
  // ---------------------------------------------------------------------------
  wire charged_load = (charged_phase == CHARGED_LOAD0) | (charged_phase == CHARGED_LOAD1);
  wire                       charged_sort0 = (charged_phase >= CHARGED_SORT0)
                                           & (charged_phase < CHARGED_SORT0 + STAGE_PHASES);
  wire                       charged_sort1 = (charged_phase >= CHARGED_SORT1)
                                           & (charged_phase < CHARGED_SORT1 + STAGE_PHASES);
  wire [PHASE_WIDTH-1:0]     charged_stage_phase = charged_sort0
                                                 ? charged_phase - CHARGED_SORT0
                                                 : charged_phase - CHARGED_SORT1;
  wire [BLOCK_BUS_WIDTH-1:0] charged_work_keys;
  wire charged_work_pop;

  fu_sort_block #(
      .KEY_WIDTH (KEY_WIDTH),
      .BLOCK_SIZE(BLOCK_SIZE)
  ) u_charged_block (
      .clk            (clk),
      .block_shift    (charged_work_pop),
      .block_shift_key({KEY_WIDTH{1'b0}}),
      .block_load     (charged_load),
      .block_load_keys(charged_load_q),
      .block_sort     (charged_sort0 | charged_sort1),
      .block_stage    (charged_stage_phase[STAGE_WIDTH-1:0]),
      .block_keys     (charged_work_keys)
  );

  reg  [BLOCK_BUS_WIDTH-1:0] charged_hold_q;
  wire                       charged_hold_pop;

  always @(posedge clk) begin
    if (charged_phase == CHARGED_LOAD1) begin
      charged_hold_q <= charged_work_keys;
    end else if (charged_hold_pop) begin
      charged_hold_q <= {{KEY_WIDTH{1'b0}}, charged_hold_q[BLOCK_BUS_WIDTH-1:KEY_WIDTH]};
    end
  end

  // ---------------------------------------------------------------------------
  // Charged merge into the ordered key store
  // ---------------------------------------------------------------------------
  wire                 charged_merge_run = (charged_merge_phase < CHARGED_PHASES);
  wire [KEY_WIDTH-1:0] charged_hold_head = charged_hold_q[KEY_WIDTH-1:0];
  wire [KEY_WIDTH-1:0] charged_work_head = charged_work_keys[KEY_WIDTH-1:0];
  wire                 charged_hold_wins = charged_hold_head > charged_work_head;

  assign charged_hold_pop = charged_merge_run & charged_hold_wins;
  assign charged_work_pop = charged_merge_run & ~charged_hold_wins;

  reg                           charged_write_enable_q;
  reg [CHARGED_STORE_WIDTH-1:0] charged_write_address_q;
  reg [          KEY_WIDTH-1:0] charged_write_key_q;
  reg [         SLOT_WIDTH-1:0] charged_merge_slot_q;
  reg [         FLAG_WIDTH-1:0] charged_merge_flags_q;
  reg [        TOTAL_WIDTH-1:0] charged_merge_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_write_enable_q <= 1'b0;
      charged_merge_slot_q   <= {SLOT_WIDTH{1'b0}};
      charged_merge_flags_q  <= {FLAG_WIDTH{1'b0}};
      charged_merge_count_q  <= {TOTAL_WIDTH{1'b0}};
    end else begin
      charged_write_enable_q <= charged_merge_run;
      if (charged_merge_begin) begin
        charged_merge_slot_q  <= charged_slot_q;
        charged_merge_flags_q <= charged_flags_q;
        charged_merge_count_q <= charged_count_q;
      end
    end
  end

  wire [SLOT_WIDTH-1:0] charged_write_slot = charged_merge_begin ? charged_slot_q
                                                                 : charged_merge_slot_q;

  always @(posedge clk) begin
    charged_write_address_q <= {charged_write_slot, charged_merge_phase[CHARGED_ENTRY_WIDTH-1:0]};
    charged_write_key_q     <= charged_hold_wins ? charged_hold_head : charged_work_head;
  end

  wire charged_list_done = (charged_merge_phase == CHARGED_PHASES);

  // ---------------------------------------------------------------------------
  // Ready charged lists
  // ---------------------------------------------------------------------------
  // A charged list waits here from its merge to the puppi_start of its event,
  // which carries no bank of its own before puppi_done. Both programs of an
  // event start from its link_start, so its list is done by T0 + 116, well
  // before its puppi_start at T0 + 172, and the queue needs no level. The bound
  // checker asserts that every puppi_start finds its list here.
  reg [SLOT_WIDTH-1:0] ready_slot_q[0:READY_DEPTH-1];
  reg [FLAG_WIDTH-1:0] ready_flags_q[0:READY_DEPTH-1];
  reg [TOTAL_WIDTH-1:0] ready_count_q[0:READY_DEPTH-1];
  reg [READY_POINTER_WIDTH-1:0] ready_write_q;
  reg [READY_POINTER_WIDTH-1:0] ready_read_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_write_q <= {READY_POINTER_WIDTH{1'b0}};
      ready_read_q  <= {READY_POINTER_WIDTH{1'b0}};
    end else begin
      if (charged_list_done) begin
        ready_write_q <= ready_write_q + 1'b1;
      end
      if (puppi_start) begin
        ready_read_q <= ready_read_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (charged_list_done) begin
      ready_slot_q[ready_write_q]  <= charged_merge_slot_q;
      ready_flags_q[ready_write_q] <= charged_merge_flags_q;
      ready_count_q[ready_write_q] <= charged_merge_count_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Neutral program counters
  // ---------------------------------------------------------------------------
  reg  [PHASE_WIDTH-1:0] neutral_phase_q;
  reg  [PHASE_WIDTH-1:0] merge_phase_q;
  wire [PHASE_WIDTH-1:0] neutral_phase = puppi_start ? {PHASE_WIDTH{1'b0}} : neutral_phase_q;
  wire                   merge_begin = (neutral_phase == MERGE_BEGIN);
  wire [PHASE_WIDTH-1:0] merge_phase = merge_begin ? {PHASE_WIDTH{1'b0}} : merge_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neutral_phase_q <= PHASE_IDLE;
      merge_phase_q   <= PHASE_IDLE;
    end else begin
      if (neutral_phase != PHASE_IDLE) begin
        neutral_phase_q <= neutral_phase + 1'b1;
      end
      if (merge_phase != PHASE_IDLE) begin
        merge_phase_q <= merge_phase + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Neutral key intake
  // ---------------------------------------------------------------------------
  wire neutral_key_taken = puppi_key_strobe & puppi_key_valid & (neutral_phase < NEUTRAL_SORT1);
  wire [KEY_WIDTH-1:0] neutral_key = neutral_key_taken ? {1'b1, puppi_key_pt, ~puppi_key_index}
                                                       : {KEY_WIDTH{1'b0}};

  reg [SLOT_WIDTH-1:0] neutral_slot_q;
  reg [FLAG_WIDTH-1:0] neutral_charged_flags_q;
  reg [TOTAL_WIDTH-1:0] neutral_charged_count_q;
  reg [TOTAL_WIDTH-1:0] neutral_count_q;
  reg [DESC_WIDTH-1:0] neutral_descriptor_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neutral_slot_q          <= {SLOT_WIDTH{1'b0}};
      neutral_charged_flags_q <= {FLAG_WIDTH{1'b0}};
      neutral_charged_count_q <= {TOTAL_WIDTH{1'b0}};
      neutral_count_q         <= {TOTAL_WIDTH{1'b0}};
    end else if (puppi_start) begin
      neutral_slot_q          <= ready_slot_q[ready_read_q];
      neutral_charged_flags_q <= ready_flags_q[ready_read_q];
      neutral_charged_count_q <= ready_count_q[ready_read_q];
      neutral_count_q         <= {{(TOTAL_WIDTH - 1) {1'b0}}, neutral_key_taken};
    end else if (neutral_key_taken) begin
      neutral_count_q <= neutral_count_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (puppi_done) begin
      neutral_descriptor_q <= puppi_descriptor;
    end
  end

  // ---------------------------------------------------------------------------
  // Neutral block sort
  // ---------------------------------------------------------------------------
  // The block shifts in every cycle outside its two sort windows. Block 0 leaves
  // at the head into the key store while block 1 enters at the tail.
  wire                       neutral_sort0 = (neutral_phase >= NEUTRAL_SORT0)
                                           & (neutral_phase < NEUTRAL_SORT0 + STAGE_PHASES);
  wire                       neutral_sort1 = (neutral_phase >= NEUTRAL_SORT1)
                                           & (neutral_phase < NEUTRAL_SORT1 + STAGE_PHASES);
  wire [PHASE_WIDTH-1:0]     neutral_stage_phase = neutral_sort0
                                                 ? neutral_phase - NEUTRAL_SORT0
                                                 : neutral_phase - NEUTRAL_SORT1;
  wire [BLOCK_BUS_WIDTH-1:0] neutral_work_keys;

  fu_sort_block #(
      .KEY_WIDTH (KEY_WIDTH),
      .BLOCK_SIZE(BLOCK_SIZE)
  ) u_neutral_block (
      .clk            (clk),
      .block_shift    (~(neutral_sort0 | neutral_sort1)),
      .block_shift_key(neutral_key),
      .block_load     (1'b0),
      .block_load_keys({BLOCK_BUS_WIDTH{1'b0}}),
      .block_sort     (neutral_sort0 | neutral_sort1),
      .block_stage    (neutral_stage_phase[STAGE_WIDTH-1:0]),
      .block_keys     (neutral_work_keys)
  );

  wire                   neutral_drain = (neutral_phase >= NEUTRAL_DRAIN)
                                       & (neutral_phase < NEUTRAL_DRAIN + BLOCK_PHASES);
  wire [PHASE_WIDTH-1:0] neutral_drain_phase = neutral_phase - NEUTRAL_DRAIN;

  // ---------------------------------------------------------------------------
  // Neutral block keys
  // ---------------------------------------------------------------------------
  wire [NEUTRAL_STORE_WIDTH-1:0] neutral_write_address = {
    neutral_slot_q[0], neutral_drain_phase[NEUTRAL_ENTRY_WIDTH-1:0]
  };
  wire neutral_fetch_read_enable;
  wire [NEUTRAL_STORE_WIDTH-1:0] neutral_fetch_read_address;
  wire [KEY_WIDTH-1:0] neutral_fetch_read_data;

  fu_ram_1r1w #(
      .DEPTH        (NEUTRAL_STORE_DEPTH),
      .WIDTH        (KEY_WIDTH),
      .ADDRESS_WIDTH(NEUTRAL_STORE_WIDTH)
  ) u_neutral_keys (
      .clk          (clk),
      .write_enable (neutral_drain),
      .write_address(neutral_write_address),
      .write_data   (neutral_work_keys[KEY_WIDTH-1:0]),
      .read_enable  (neutral_fetch_read_enable),
      .read_address (neutral_fetch_read_address),
      .read_data    (neutral_fetch_read_data)
  );

  reg  [BLOCK_BUS_WIDTH-1:0] neutral_hold_q;
  wire                       neutral_hold_pop;

  always @(posedge clk) begin
    if (neutral_phase == NEUTRAL_COPY) begin
      neutral_hold_q <= neutral_work_keys;
    end else if (neutral_hold_pop) begin
      neutral_hold_q <= {{KEY_WIDTH{1'b0}}, neutral_hold_q[BLOCK_BUS_WIDTH-1:KEY_WIDTH]};
    end
  end

  // ---------------------------------------------------------------------------
  // Event totals
  // ---------------------------------------------------------------------------
  wire [TOTAL_WIDTH-1:0] total_count = neutral_charged_count_q + neutral_count_q;
  wire                   total_truncated = (total_count > CANDIDATE_TOTAL);
  reg                    truncated_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      truncated_q     <= 1'b0;
      sort_count      <= {INDEX_WIDTH{1'b0}};
      sort_descriptor <= {DESC_WIDTH{1'b0}};
    end else if (neutral_phase == NEUTRAL_SORT1) begin
      truncated_q <= total_truncated;
      sort_count <= total_truncated ? CANDIDATE_LIMIT : total_count[INDEX_WIDTH-1:0];
      // NO_VERTEX is decided in fu_pv and reaches the sorter on the charged side only
      sort_descriptor <= neutral_descriptor_q;
      sort_descriptor[DESC_FLAGS_LSB+:FLAG_WIDTH] <=
          neutral_descriptor_q[DESC_FLAGS_LSB+:FLAG_WIDTH] | neutral_charged_flags_q
          | ({{(FLAG_WIDTH - 1) {1'b0}}, total_truncated} << FLAG_CANDIDATE_TRUNC);
    end
  end

  // ---------------------------------------------------------------------------
  // Final merge sources
  // ---------------------------------------------------------------------------
  reg [SLOT_WIDTH-1:0] merge_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_slot_q <= {SLOT_WIDTH{1'b0}};
    end else if (merge_begin) begin
      merge_slot_q <= neutral_slot_q;
    end
  end

  wire                 merge_stop = (merge_phase == MERGE_END);
  wire                 neutral_fetch_pop;
  wire [KEY_WIDTH-1:0] neutral_fetch_head;
  wire                 neutral_fetch_running;

  fu_sort_fetch #(
      .KEY_WIDTH     (KEY_WIDTH),
      .LIST_SIZE     (BLOCK_SIZE),
      .ENTRY_WIDTH   (NEUTRAL_ENTRY_WIDTH),
      .BANK_WIDTH    (1),
      .POSITION_WIDTH(NEUTRAL_POSITION_WIDTH)
  ) u_neutral_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .fetch_start       (merge_begin),
      .fetch_stop        (merge_stop),
      .fetch_bank        (neutral_slot_q[0]),
      .fetch_pop         (neutral_fetch_pop),
      .fetch_head        (neutral_fetch_head),
      .fetch_running     (neutral_fetch_running),
      .fetch_read_enable (neutral_fetch_read_enable),
      .fetch_read_address(neutral_fetch_read_address),
      .fetch_read_data   (neutral_fetch_read_data)
  );

  wire                           charged_fetch_pop;
  wire [          KEY_WIDTH-1:0] charged_fetch_head;
  wire                           charged_fetch_running;
  wire                           charged_fetch_read_enable;
  wire [CHARGED_STORE_WIDTH-1:0] charged_fetch_read_address;
  wire [          KEY_WIDTH-1:0] charged_fetch_read_data;

  fu_sort_fetch #(
      .KEY_WIDTH     (KEY_WIDTH),
      .LIST_SIZE     (CHARGED_SLOTS),
      .ENTRY_WIDTH   (CHARGED_ENTRY_WIDTH),
      .BANK_WIDTH    (SLOT_WIDTH),
      .POSITION_WIDTH(CHARGED_POSITION_WIDTH)
  ) u_charged_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .fetch_start       (merge_phase == MERGE_FETCH_CHARGED),
      .fetch_stop        (merge_stop),
      .fetch_bank        (merge_slot_q),
      .fetch_pop         (charged_fetch_pop),
      .fetch_head        (charged_fetch_head),
      .fetch_running     (charged_fetch_running),
      .fetch_read_enable (charged_fetch_read_enable),
      .fetch_read_address(charged_fetch_read_address),
      .fetch_read_data   (charged_fetch_read_data)
  );

  fu_ram_1r1w #(
      .DEPTH        (CHARGED_STORE_DEPTH),
      .WIDTH        (KEY_WIDTH),
      .ADDRESS_WIDTH(CHARGED_STORE_WIDTH)
  ) u_charged_keys (
      .clk          (clk),
      .write_enable (charged_write_enable_q),
      .write_address(charged_write_address_q),
      .write_data   (charged_write_key_q),
      .read_enable  (charged_fetch_read_enable),
      .read_address (charged_fetch_read_address),
      .read_data    (charged_fetch_read_data)
  );

  // ---------------------------------------------------------------------------
  // Neutral list node
  // ---------------------------------------------------------------------------
  // The node decides on the registered level of the list buffer, so a pop by
  // the top node in the same cycle never has to reach back into it.
  reg [KEY_WIDTH-1:0] list_key_q[0:LIST_FIFO_DEPTH-1];
  reg [1:0] list_level_q;

  wire list_node_run = (merge_phase >= MERGE_NEUTRAL) & (merge_phase < MERGE_END);
  wire [KEY_WIDTH-1:0] neutral_hold_head = neutral_hold_q[KEY_WIDTH-1:0];
  wire list_fetch_wins = neutral_fetch_head > neutral_hold_head;
  wire list_push = list_node_run & (list_level_q < LIST_FIFO_DEPTH);
  wire [KEY_WIDTH-1:0] list_push_key = list_fetch_wins ? neutral_fetch_head : neutral_hold_head;

  assign neutral_fetch_pop = list_push & list_fetch_wins;
  assign neutral_hold_pop  = list_push & ~list_fetch_wins;

  // ---------------------------------------------------------------------------
  // Top node
  // ---------------------------------------------------------------------------
  wire top_node_run = (merge_phase >= MERGE_SELECT) & (merge_phase < MERGE_END);
  wire [KEY_WIDTH-1:0] top_charged_head = charged_fetch_head;
  wire [KEY_WIDTH-1:0] top_list_head = list_key_q[0];
  wire top_list_wins = top_list_head > top_charged_head;
  wire [KEY_WIDTH-1:0] top_key = top_list_wins ? top_list_head : top_charged_head;
  wire list_pop = top_node_run & top_list_wins;

  assign charged_fetch_pop = top_node_run & ~top_list_wins;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_level_q <= 2'd0;
    end else if (merge_begin) begin
      list_level_q <= 2'd0;
    end else begin
      list_level_q <= list_level_q + {1'b0, list_push} - {1'b0, list_pop};
    end
  end

  always @(posedge clk) begin
    if (list_pop) begin
      list_key_q[0] <= list_push ? list_push_key : list_key_q[1];
    end else if (list_push) begin
      list_key_q[list_level_q[0]] <= list_push_key;
    end
  end

  // ---------------------------------------------------------------------------
  // Sorted index stream
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_start       <= 1'b0;
      sort_index_valid <= 1'b0;
      sort_index       <= {INDEX_WIDTH{1'b0}};
      sort_status_set  <= {STATUS_WIDTH{1'b0}};
    end else begin
      sort_start <= (merge_phase == MERGE_SELECT);
      sort_index_valid <= top_node_run & top_key[KEY_WIDTH-1];
      sort_index       <= (top_node_run & top_key[KEY_WIDTH-1]) ? ~top_key[INDEX_WIDTH-1:0]
                                                                : {INDEX_WIDTH{1'b0}};
      sort_status_set <= {STATUS_WIDTH{1'b0}};
      sort_status_set[FLAG_CANDIDATE_TRUNC] <= (merge_phase == MERGE_SELECT) & truncated_q;
    end
  end

  wire unused_bits = &{
    1'b0,
    neutral_fetch_running,
    charged_fetch_running,
    pv_descriptor,
    charged_stage_phase,
    neutral_stage_phase,
    neutral_drain_phase
  };

endmodule
