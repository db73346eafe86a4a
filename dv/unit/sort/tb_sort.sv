// =============================================================================
// tb_sort.sv
// Self-checking unit testbench of the candidate sorter
// =============================================================================
// Stimulus and expected results come from gen_sort.py, which calls the Python
// reference model. Inputs change on the falling edge and outputs are sampled
// on the rising edge. Offsets are cycles after the event's close strobe T0.
// The descriptors are driven only in their strobe cycles, with random values
// in every other cycle, unless +hold_descriptors is given.
// Counters and flags shared with the sequence use blocking assignments.
// Sizes given with -G are 32-bit integers, and the schedule counts are longint.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
module tb_sort #(
    parameter TRACKS     = 30,
    parameter PAIR_UNITS = 16,
    parameter CANDIDATES = 32
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_csr_map.vh"
  `include "fu_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam string TB_NAME = "tb_sort";
  localparam bit REPORT_PHASE = 1'b0;
  localparam SLOTS = 2 * PAIR_UNITS;
  localparam TRACK_SELECT_WIDTH = $clog2(TRACKS);
  localparam SLOT_SELECT_WIDTH = $clog2(SLOTS);
  localparam POSITION_SELECT_WIDTH = $clog2(CANDIDATES);
  localparam PUPPI_DONE_OFFSET = puppi_done_offset(PAIR_UNITS);
  localparam MAX_EVENTS = 100;
  localparam RANDOM_WIDTH = 128;
  localparam KEY_WIDTH = PT_WIDTH + 1;
  localparam REPORT_LIMIT = 30;
  localparam LAST_KEY_OFFSET = PUPPI_SECOND_BLOCK + PAIR_UNITS - 1;
  localparam STATUS_WINDOW_START = PUPPI_START_OFFSET;
  localparam STATUS_WINDOW_END = SORT_START_OFFSET + CANDIDATES;
  localparam FIRST_EVENT_LEAD = 4;
  localparam DRAIN_CYCLES = SORT_START_OFFSET + CANDIDATES + 20;
  localparam WATCHDOG_MARGIN = 200;

  // ---------------------------------------------------------------------------
  // Clock, reset and device under test
  // ---------------------------------------------------------------------------
  logic                    clk;
  logic                    rst_n;
  logic                    pv_start;
  logic [  DESC_WIDTH-1:0] pv_descriptor;
  logic                    pv_key_valid;
  logic [    PT_WIDTH-1:0] pv_key_pt;
  logic [ INDEX_WIDTH-1:0] pv_key_index;
  logic                    puppi_start;
  logic                    puppi_key_strobe;
  logic                    puppi_key_valid;
  logic [    PT_WIDTH-1:0] puppi_key_pt;
  logic [ INDEX_WIDTH-1:0] puppi_key_index;
  logic                    puppi_done;
  logic [  DESC_WIDTH-1:0] puppi_descriptor;
  wire                     sort_start;
  wire  [  DESC_WIDTH-1:0] sort_descriptor;
  wire  [ INDEX_WIDTH-1:0] sort_count;
  wire                     sort_index_valid;
  wire  [ INDEX_WIDTH-1:0] sort_index;
  wire  [STATUS_WIDTH-1:0] sort_status_set;

  fu_sort #(
      .TRACKS    (TRACKS),
      .PAIR_UNITS(PAIR_UNITS),
      .CANDIDATES(CANDIDATES)
  ) u_sort (
      .clk             (clk),
      .rst_n           (rst_n),
      .pv_start        (pv_start),
      .pv_descriptor   (pv_descriptor),
      .pv_key_valid    (pv_key_valid),
      .pv_key_pt       (pv_key_pt),
      .pv_key_index    (pv_key_index),
      .puppi_start     (puppi_start),
      .puppi_key_strobe(puppi_key_strobe),
      .puppi_key_valid (puppi_key_valid),
      .puppi_key_pt    (puppi_key_pt),
      .puppi_key_index (puppi_key_index),
      .puppi_done      (puppi_done),
      .puppi_descriptor(puppi_descriptor),
      .sort_start      (sort_start),
      .sort_descriptor (sort_descriptor),
      .sort_count      (sort_count),
      .sort_index_valid(sort_index_valid),
      .sort_index      (sort_index),
      .sort_status_set (sort_status_set)
  );

  `include "fu_unit_tb_common.svh"

  // ---------------------------------------------------------------------------
  // Case data
  // ---------------------------------------------------------------------------
  logic [ DESC_WIDTH-1:0] event_pv_descriptor   [MAX_EVENTS];
  logic [ DESC_WIDTH-1:0] event_puppi_descriptor[MAX_EVENTS];
  logic [  KEY_WIDTH-1:0] event_charged         [MAX_EVENTS] [    TRACKS];
  logic [  KEY_WIDTH-1:0] event_neutral         [MAX_EVENTS] [     SLOTS];
  logic [INDEX_WIDTH-1:0] event_sort_count      [MAX_EVENTS];
  bit                     event_truncated       [MAX_EVENTS];
  logic [INDEX_WIDTH-1:0] event_indices         [MAX_EVENTS] [CANDIDATES];
  bit                     event_status_seen     [MAX_EVENTS];
  bit                     hold_descriptors;

  // ---------------------------------------------------------------------------
  // Charged and neutral key streams
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  always @(negedge clk) begin
    logic [RANDOM_WIDTH-1:0] noise;
    noise = random_bits();
    pv_start         <= 1'b0;
    pv_key_valid     <= 1'b0;
    pv_key_pt        <= noise[PT_WIDTH-1:0];
    pv_key_index     <= noise[16+:INDEX_WIDTH];
    puppi_start      <= 1'b0;
    puppi_key_strobe <= 1'b0;
    puppi_key_valid  <= 1'b0;
    puppi_key_pt     <= noise[24+:PT_WIDTH];
    puppi_key_index  <= noise[40+:INDEX_WIDTH];
    puppi_done       <= 1'b0;
    if (!hold_descriptors) begin
      pv_descriptor    <= noise[48+:DESC_WIDTH];
      puppi_descriptor <= {noise[0+:DESC_WIDTH-40], noise[80+:40]};
    end
    if (phase_active) begin
      for (int number = 0; number < event_count; number++) begin
        longint slot;
        slot = offset_of(number, PV_START_OFFSET);
        if (slot == 0) begin
          pv_start      <= 1'b1;
          pv_descriptor <= event_pv_descriptor[number];
        end
        if (slot >= 0 && slot < TRACKS) begin
          pv_key_valid <= event_charged[number][TRACK_SELECT_WIDTH'(slot)][PT_WIDTH];
          pv_key_pt    <= event_charged[number][TRACK_SELECT_WIDTH'(slot)][PT_WIDTH-1:0];
          pv_key_index <= INDEX_WIDTH'(slot);
        end
        slot = offset_of(number, PUPPI_START_OFFSET);
        if (slot == 0) puppi_start <= 1'b1;
        if (slot >= PUPPI_SECOND_BLOCK) slot = slot - PUPPI_SECOND_BLOCK + PAIR_UNITS;
        else if (slot >= PAIR_UNITS) slot = -1;
        if (slot >= 0 && slot < SLOTS) begin
          puppi_key_strobe <= 1'b1;
          puppi_key_valid  <= event_neutral[number][SLOT_SELECT_WIDTH'(slot)][PT_WIDTH];
          puppi_key_pt     <= event_neutral[number][SLOT_SELECT_WIDTH'(slot)][PT_WIDTH-1:0];
          puppi_key_index  <= INDEX_WIDTH'(32 + slot);
        end
        if (offset_of(number, longint'(PUPPI_DONE_OFFSET)) == 0) begin
          puppi_done       <= 1'b1;
          puppi_descriptor <= event_puppi_descriptor[number];
        end
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Sorted index stream, count, descriptor and status
  // ---------------------------------------------------------------------------
  int     stream_event;
  longint stream_base;

  always @(posedge clk) begin
    if (phase_active) begin
      longint position;

      if (sort_start) begin
        if (stream_event >= 0 && cycle - stream_base < CANDIDATES)
          report_error("sort_start inside an index stream");
        if (next_event >= event_count) report_error("sort_start with no event outstanding");
        else begin
          logic [DESC_WIDTH-1:0] expected_descriptor;
          expected_descriptor = event_puppi_descriptor[next_event];
          expected_descriptor[DESC_FLAGS_LSB+FLAG_CANDIDATE_TRUNC] = event_truncated[next_event];
          if (cycle != close_cycle[next_event] + SORT_START_OFFSET)
            report_error($sformatf(
                         "event %0d: sort_start at T0 + %0d, expected T0 + %0d",
                         next_event,
                         cycle - close_cycle[next_event],
                         SORT_START_OFFSET
                         ));
          if (sort_count !== event_sort_count[next_event])
            report_error($sformatf(
                         "event %0d: sort_count expected %0d seen %0d",
                         next_event,
                         event_sort_count[next_event],
                         sort_count
                         ));
          if (sort_descriptor !== expected_descriptor)
            report_error($sformatf(
                         "event %0d: descriptor expected %h seen %h",
                         next_event,
                         expected_descriptor,
                         sort_descriptor
                         ));
          event_started[next_event] = 1'b1;
          stream_event = next_event;
          stream_base = cycle;
          next_event++;
        end
      end

      position = (stream_event >= 0) ? cycle - stream_base : -1;
      if (position >= 0 && position < CANDIDATES) begin
        bit expected_valid;
        expected_valid = position < longint'(event_sort_count[stream_event]);
        checks++;
        if (sort_index_valid !== expected_valid)
          report_error($sformatf(
                       "event %0d position %0d: index valid expected %0d seen %0d",
                       stream_event,
                       position,
                       expected_valid,
                       sort_index_valid
                       ));
        else if (expected_valid && sort_index !== event_indices[stream_event][POSITION_SELECT_WIDTH'(position)])
          report_error($sformatf(
                       "event %0d position %0d: index expected %0d seen %0d",
                       stream_event,
                       position,
                       event_indices[stream_event][POSITION_SELECT_WIDTH'(position)],
                       sort_index
                       ));
      end else if (sort_index_valid) begin
        report_error("sort_index_valid outside an index stream");
      end

      claim_status(sort_status_set, FLAG_CANDIDATE_TRUNC, "CANDIDATE_TRUNC", "truncated",
                   STATUS_WINDOW_START, STATUS_WINDOW_END, event_truncated, event_status_seen);
    end
  end

  // ---------------------------------------------------------------------------
  // Case file
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic read_case(input int file);
    logic [CASE_VALUE_WIDTH-1:0] value;
    value = read_value(file);
    event_count = int'(value[31:0]);
    if (event_count > MAX_EVENTS) $fatal(1, "tb_sort: case holds more than %0d events", MAX_EVENTS);
    for (int number = 0; number < event_count; number++) begin
      value = read_value(file);
      gap_cycles[number] = int'(value[31:0]);
      value = read_value(file);
      event_pv_descriptor[number] = value[DESC_WIDTH-1:0];
      value = read_value(file);
      event_puppi_descriptor[number] = value[DESC_WIDTH-1:0];
      for (int slot = 0; slot < TRACKS; slot++) begin
        value = read_value(file);
        event_charged[number][slot] = value[KEY_WIDTH-1:0];
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        value = read_value(file);
        event_neutral[number][slot] = value[KEY_WIDTH-1:0];
      end
      value = read_value(file);
      event_sort_count[number] = value[INDEX_WIDTH-1:0];
      value = read_value(file);
      event_truncated[number] = value[0];
      for (int position = 0; position < CANDIDATES; position++) begin
        value = read_value(file);
        event_indices[number][position] = value[INDEX_WIDTH-1:0];
      end
      event_started[number] = 1'b0;
      event_status_seen[number] = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string       case_path;
    int          file;
    int unsigned seed;

    clear_run_state();
    stream_event     = -1;
    stream_base      = 0;
    rst_n            = 1'b0;
    hold_descriptors = $test$plusargs("hold_descriptors");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    pv_descriptor    = '0;
    puppi_descriptor = '0;

    if (PUPPI_START_OFFSET + LAST_KEY_OFFSET != PUPPI_DONE_OFFSET)
      $fatal(1, "tb_sort: puppi_done offset does not fall on the last key slot");
    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "tb_sort: +case=<file> is required");
    file = $fopen(case_path, "r");
    if (file == 0) $fatal(1, "tb_sort: cannot open %s", case_path);
    read_case(file);
    $fclose(file);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    run_events();
    check_started("sort_start");
    check_status_seen("CANDIDATE_TRUNC", event_truncated, event_status_seen);
    end_phase();

    finish_run(total_events * CANDIDATES, "position checks");
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
