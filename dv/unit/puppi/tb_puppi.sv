// =============================================================================
// tb_puppi.sv
// Self-checking unit testbench of the PUPPI weights
// =============================================================================
// Stimulus and expected results come from gen_puppi.py, which calls the Python
// reference model. Inputs change on the falling edge and outputs are sampled
// on the rising edge. Offsets are cycles after the event's close strobe T0.
// Counters and flags shared with the sequence use blocking assignments.
// The sizes are 32-bit and the schedule counts longint, so comparisons cast them.
/* verilator lint_off BLKSEQ */
module tb_puppi #(
    parameter int TRACKS     = 30,
    parameter int HADRONIC   = 20,
    parameter int EM         = 15,
    parameter int PAIR_UNITS = 16
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_csr_map.vh"
  `include "fu_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam string TB_NAME = "tb_puppi";
  localparam bit REPORT_PHASE = 1'b1;
  localparam NEUTRALS = HADRONIC + EM;
  localparam SLOTS = 2 * PAIR_UNITS;
  localparam NUMBER_WIDTH = $clog2(SLOTS);
  localparam NEUTRAL_INDEX_WIDTH = $clog2(NEUTRALS);
  localparam NEUTRAL_STORE = 1 << CLUSTER_INDEX_WIDTH;
  localparam REFERENCE_DEPTH = 32;
  localparam MAX_EVENTS = 80;
  localparam RANDOM_WIDTH = 128;
  localparam KEY_WIDTH = PT_WIDTH + 1;
  localparam CHECK_PAYLOAD_BIT = PAYLOAD_WIDTH;
  localparam REPORT_LIMIT = 30;

  // The reference list is written as fu_pv writes it, one entry per cycle
  // from pv_start. The neutral list is written in the esum scan window before
  // esum_done. Payloads are read back in the cycles fu_out reads them.
  localparam REFERENCE_WRITE_OFFSET = PV_START_OFFSET;
  localparam NEUTRAL_WRITE_OFFSET = ESUM_DONE_OFFSET - 40;
  localparam PAYLOAD_READ_OFFSET = SORT_START_OFFSET + 1;
  localparam longint LAST_KEY_OFFSET = longint'(PUPPI_SECOND_BLOCK) + longint'(PAIR_UNITS) - 64'd1;
  localparam longint PUPPI_DONE_OFFSET = longint'(puppi_done_offset(PAIR_UNITS));
  localparam longint STATUS_WINDOW_END = PUPPI_DONE_OFFSET + 4;
  localparam FIRST_EVENT_LEAD = 4;
  localparam longint DRAIN_CYCLES = longint'(PAYLOAD_READ_OFFSET) + longint'(SLOTS) + 64'd20;
  localparam WATCHDOG_MARGIN = 200;

  // ---------------------------------------------------------------------------
  // Clock, reset and device under test
  // ---------------------------------------------------------------------------
  logic                              clk;
  logic                              rst_n;
  logic [             CFG_WIDTH-1:0] csr_config_bank0;
  logic [             CFG_WIDTH-1:0] csr_config_bank1;
  logic [          WEIGHT_WIDTH-1:0] csr_logistic_read_data;
  logic                              esum_done;
  logic [            DESC_WIDTH-1:0] esum_descriptor;
  logic [   CLUSTER_INDEX_WIDTH-1:0] esum_neutral_count;
  logic [              NEUTRALS-1:0] esum_neutral_keep;
  logic [              NEUTRALS-1:0] esum_neutral_reference;
  logic [  NEUTRAL_RECORD_WIDTH-1:0] esum_neutral_read_data;
  logic [  NEUTRAL_RECORD_WIDTH-1:0] esum_forward_read_data;
  logic                              pv_done;
  logic [   CLUSTER_INDEX_WIDTH-1:0] pv_reference_count;
  logic [REFERENCE_RECORD_WIDTH-1:0] pv_reference_read_data;
  logic                              out_neutral_read_enable;
  logic [     TRACK_INDEX_WIDTH-1:0] out_neutral_read_address;
  logic                              out_neutral_read_bank;
  wire                               puppi_neutral_read_enable;
  wire  [   CLUSTER_INDEX_WIDTH-1:0] puppi_neutral_read_address;
  wire                               puppi_neutral_read_bank;
  wire                               puppi_forward_read_enable;
  wire  [   CLUSTER_INDEX_WIDTH-1:0] puppi_forward_read_address;
  wire                               puppi_forward_read_bank;
  wire                               puppi_reference_read_enable;
  wire  [     TRACK_INDEX_WIDTH-1:0] puppi_reference_read_address;
  wire  [            SLOT_WIDTH-1:0] puppi_reference_read_bank;
  wire                               puppi_logistic_read_enable;
  wire                               puppi_logistic_read_bank;
  wire  [LOGISTIC_ADDRESS_WIDTH-1:0] puppi_logistic_read_address;
  wire                               puppi_start;
  wire                               puppi_key_strobe;
  wire                               puppi_key_valid;
  wire  [              PT_WIDTH-1:0] puppi_key_pt;
  wire  [           INDEX_WIDTH-1:0] puppi_key_index;
  wire                               puppi_done;
  wire  [            DESC_WIDTH-1:0] puppi_descriptor;
  wire  [         PAYLOAD_WIDTH-1:0] puppi_neutral_payload_read_data;
  wire  [          STATUS_WIDTH-1:0] puppi_status_set;

  fu_puppi #(
      .TRACKS    (TRACKS),
      .NEUTRALS  (NEUTRALS),
      .PAIR_UNITS(PAIR_UNITS)
  ) u_puppi (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .csr_config_bank0               (csr_config_bank0),
      .csr_config_bank1               (csr_config_bank1),
      .csr_logistic_read_data         (csr_logistic_read_data),
      .esum_done                      (esum_done),
      .esum_descriptor                (esum_descriptor),
      .esum_neutral_count             (esum_neutral_count),
      .esum_neutral_keep              (esum_neutral_keep),
      .esum_neutral_reference         (esum_neutral_reference),
      .esum_neutral_read_data         (esum_neutral_read_data),
      .esum_forward_read_data         (esum_forward_read_data),
      .pv_done                        (pv_done),
      .pv_reference_count             (pv_reference_count),
      .pv_reference_read_data         (pv_reference_read_data),
      .out_neutral_read_enable        (out_neutral_read_enable),
      .out_neutral_read_address       (out_neutral_read_address),
      .out_neutral_read_bank          (out_neutral_read_bank),
      .puppi_neutral_read_enable      (puppi_neutral_read_enable),
      .puppi_neutral_read_address     (puppi_neutral_read_address),
      .puppi_neutral_read_bank        (puppi_neutral_read_bank),
      .puppi_forward_read_enable      (puppi_forward_read_enable),
      .puppi_forward_read_address     (puppi_forward_read_address),
      .puppi_forward_read_bank        (puppi_forward_read_bank),
      .puppi_reference_read_enable    (puppi_reference_read_enable),
      .puppi_reference_read_address   (puppi_reference_read_address),
      .puppi_reference_read_bank      (puppi_reference_read_bank),
      .puppi_logistic_read_enable     (puppi_logistic_read_enable),
      .puppi_logistic_read_bank       (puppi_logistic_read_bank),
      .puppi_logistic_read_address    (puppi_logistic_read_address),
      .puppi_start                    (puppi_start),
      .puppi_key_strobe               (puppi_key_strobe),
      .puppi_key_valid                (puppi_key_valid),
      .puppi_key_pt                   (puppi_key_pt),
      .puppi_key_index                (puppi_key_index),
      .puppi_done                     (puppi_done),
      .puppi_descriptor               (puppi_descriptor),
      .puppi_neutral_payload_read_data(puppi_neutral_payload_read_data),
      .puppi_status_set               (puppi_status_set)
  );

  `include "fu_unit_tb_common.svh"

  // ---------------------------------------------------------------------------
  // Case data
  // ---------------------------------------------------------------------------
  logic [          WEIGHT_WIDTH-1:0] logistic_table     [         2] [LOGISTIC_TABLE_DEPTH];
  logic [            DESC_WIDTH-1:0] event_descriptor   [MAX_EVENTS];
  logic [   CLUSTER_INDEX_WIDTH-1:0] event_length       [MAX_EVENTS];
  logic [              NEUTRALS-1:0] event_keep         [MAX_EVENTS];
  logic [              NEUTRALS-1:0] event_reference    [MAX_EVENTS];
  logic [   CLUSTER_INDEX_WIDTH-1:0] event_ref_count    [MAX_EVENTS];
  logic [  NEUTRAL_RECORD_WIDTH-1:0] event_neutrals     [MAX_EVENTS] [            NEUTRALS];
  logic [REFERENCE_RECORD_WIDTH-1:0] event_references   [MAX_EVENTS] [     REFERENCE_DEPTH];
  logic [             KEY_WIDTH-1:0] event_keys         [MAX_EVENTS] [               SLOTS];
  logic [           PAYLOAD_WIDTH:0] event_payloads     [MAX_EVENTS] [               SLOTS];
  bit                                event_saturated    [MAX_EVENTS];
  bit                                event_finished     [MAX_EVENTS];
  bit                                event_status_seen  [MAX_EVENTS];
  int                                event_payload_reads[MAX_EVENTS];

  // ---------------------------------------------------------------------------
  // Strobes, held event inputs and payload reads
  // ---------------------------------------------------------------------------
  // Only part of each random draw is used.
  /* verilator lint_off UNUSEDSIGNAL */
  always @(negedge clk) begin
    logic [RANDOM_WIDTH-1:0] noise;
    noise = random_bits();
    esum_done                <= 1'b0;
    pv_done                  <= 1'b0;
    out_neutral_read_enable  <= 1'b0;
    out_neutral_read_address <= noise[TRACK_INDEX_WIDTH-1:0];
    out_neutral_read_bank    <= noise[8];
    if (phase_active) begin
      for (int number = 0; number < event_count; number++) begin
        longint read_slot;
        if (offset_of(number, PV_DONE_OFFSET) == 0) begin
          pv_done            <= 1'b1;
          pv_reference_count <= event_ref_count[number];
        end
        if (offset_of(number, ESUM_DONE_OFFSET) == 0) begin
          esum_done              <= 1'b1;
          esum_descriptor        <= event_descriptor[number];
          esum_neutral_count     <= event_length[number];
          esum_neutral_keep      <= event_keep[number];
          esum_neutral_reference <= event_reference[number];
        end
        read_slot = offset_of(number, PAYLOAD_READ_OFFSET);
        if (read_slot >= 0 && read_slot < longint'(SLOTS)) begin
          out_neutral_read_enable  <= 1'b1;
          out_neutral_read_address <= TRACK_INDEX_WIDTH'((read_slot * 13 + 5) % SLOTS);
          out_neutral_read_bank    <= event_descriptor[number][DESC_SLOT4_LSB];
        end
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Behavioural stores, one cycle read latency
  // ---------------------------------------------------------------------------
  logic [  NEUTRAL_RECORD_WIDTH-1:0] neutral_list  [2][  NEUTRAL_STORE];
  logic [REFERENCE_RECORD_WIDTH-1:0] reference_list[3][REFERENCE_DEPTH];

  always @(posedge clk) begin
    if (phase_active) begin
      for (int number = 0; number < event_count; number++) begin
        longint position;
        position = offset_of(number, REFERENCE_WRITE_OFFSET);
        if (position >= 0 && position < REFERENCE_DEPTH)
          reference_list[event_descriptor[number][DESC_SLOT3_LSB+:SLOT_WIDTH]][5'(position)] <=
              event_references[number][5'(position)];
        position = offset_of(number, NEUTRAL_WRITE_OFFSET);
        if (position >= 0 && position < longint'(NEUTRALS))
          neutral_list[event_descriptor[number][DESC_SLOT4_LSB]][6'(position)] <=
              event_neutrals[number][NEUTRAL_INDEX_WIDTH'(position)];
      end
    end
    if (puppi_neutral_read_enable)
      esum_neutral_read_data <= neutral_list[puppi_neutral_read_bank][puppi_neutral_read_address];
    if (puppi_forward_read_enable)
      esum_forward_read_data <= neutral_list[puppi_forward_read_bank][puppi_forward_read_address];
    if (puppi_reference_read_enable)
      pv_reference_read_data <= reference_list[puppi_reference_read_bank][puppi_reference_read_address];
    if (puppi_logistic_read_enable)
      csr_logistic_read_data <= logistic_table[puppi_logistic_read_bank][puppi_logistic_read_address];
  end

  // ---------------------------------------------------------------------------
  // Key stream, descriptor and status
  // ---------------------------------------------------------------------------
  int key_event;
  longint key_base;

  always @(posedge clk) begin
    if (phase_active) begin
      longint key_offset;
      int slot;
      bit in_slot;

      if (puppi_start) begin
        if (key_event >= 0 && cycle - key_base <= LAST_KEY_OFFSET)
          report_error("puppi_start inside a key stream");
        if (next_event >= event_count) report_error("puppi_start with no event outstanding");
        else begin
          if (cycle != close_cycle[next_event] + PUPPI_START_OFFSET)
            report_error($sformatf(
                         "event %0d: puppi_start at T0 + %0d, expected T0 + %0d",
                         next_event,
                         cycle - close_cycle[next_event],
                         PUPPI_START_OFFSET
                         ));
          event_started[next_event] = 1'b1;
          key_event = next_event;
          key_base = cycle;
          next_event++;
        end
      end

      in_slot = 1'b0;
      slot = 0;
      key_offset = (key_event >= 0) ? cycle - key_base : -1;
      if (key_offset >= 0 && key_offset < longint'(PAIR_UNITS)) begin
        in_slot = 1'b1;
        slot = int'(key_offset);
      end else if (key_offset >= PUPPI_SECOND_BLOCK && key_offset < PUPPI_SECOND_BLOCK + longint'(PAIR_UNITS)) begin
        in_slot = 1'b1;
        slot = PAIR_UNITS + int'(key_offset) - PUPPI_SECOND_BLOCK;
      end

      if (in_slot) begin
        logic [KEY_WIDTH-1:0] expected;
        expected = event_keys[key_event][slot];
        count_check();
        if (puppi_key_strobe !== 1'b1 || puppi_key_index !== INDEX_WIDTH'(32 + slot))
          report_error($sformatf(
                       "event %0d slot %0d: strobe %0d index %0d seen, index %0d expected",
                       key_event,
                       slot,
                       puppi_key_strobe,
                       puppi_key_index,
                       32 + slot
                       ));
        if (puppi_key_valid !== expected[PT_WIDTH] || (expected[PT_WIDTH] && puppi_key_pt !== expected[PT_WIDTH-1:0]))
          report_error($sformatf(
                       "event %0d slot %0d: key valid %0d pt %0d expected, valid %0d pt %0d seen",
                       key_event,
                       slot,
                       expected[PT_WIDTH],
                       expected[PT_WIDTH-1:0],
                       puppi_key_valid,
                       puppi_key_pt
                       ));
      end else if (puppi_key_strobe || puppi_key_valid) begin
        report_error(
            $sformatf(
            "key strobe %0d valid %0d outside the key slots", puppi_key_strobe, puppi_key_valid));
      end

      if (puppi_done) begin
        if (key_event < 0 || key_offset != LAST_KEY_OFFSET)
          report_error("puppi_done outside the last key slot");
        else begin
          logic [DESC_WIDTH-1:0] expected_descriptor;
          expected_descriptor = event_descriptor[key_event];
          expected_descriptor[DESC_FLAGS_LSB+FLAG_PUPPI_SATURATE] = event_saturated[key_event];
          if (cycle != close_cycle[key_event] + PUPPI_DONE_OFFSET)
            report_error($sformatf(
                         "event %0d: puppi_done at T0 + %0d, expected T0 + %0d",
                         key_event,
                         cycle - close_cycle[key_event],
                         PUPPI_DONE_OFFSET
                         ));
          if (puppi_descriptor !== expected_descriptor)
            report_error($sformatf(
                         "event %0d: descriptor expected %h seen %h",
                         key_event,
                         expected_descriptor,
                         puppi_descriptor
                         ));
          event_finished[key_event] = 1'b1;
        end
      end

      claim_status(puppi_status_set, FLAG_PUPPI_SATURATE, "PUPPI_SATURATE", "saturated",
                   ESUM_DONE_OFFSET, STATUS_WINDOW_END, event_saturated, event_status_seen);
    end
  end

  // ---------------------------------------------------------------------------
  // Neutral payload read-back
  // ---------------------------------------------------------------------------
  int payload_event;
  logic [TRACK_INDEX_WIDTH-1:0] payload_address;

  always @(posedge clk) begin
    if (payload_event >= 0) begin
      logic [PAYLOAD_WIDTH:0] expected;
      expected = event_payloads[payload_event][NUMBER_WIDTH'(payload_address)];
      event_payload_reads[payload_event]++;
      if (expected[CHECK_PAYLOAD_BIT]) begin
        count_check();
        if (puppi_neutral_payload_read_data !== expected[PAYLOAD_WIDTH-1:0])
          report_error($sformatf(
                       "event %0d neutral %0d: payload expected %h seen %h",
                       payload_event,
                       payload_address,
                       expected[PAYLOAD_WIDTH-1:0],
                       puppi_neutral_payload_read_data
                       ));
      end
    end
    payload_event = -1;
    if (phase_active && out_neutral_read_enable) begin
      for (int number = 0; number < event_count; number++) begin
        longint read_slot;
        read_slot = offset_of(number, PAYLOAD_READ_OFFSET);
        if (read_slot >= 0 && read_slot < longint'(SLOTS)) payload_event = number;
      end
      payload_address = out_neutral_read_address;
    end
  end

  // ---------------------------------------------------------------------------
  // Case file
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic read_phase(input int file);
    logic [CASE_VALUE_WIDTH-1:0] value;
    read_config_banks(file, csr_config_bank0, csr_config_bank1);
    for (int bank = 0; bank < 2; bank++)
      for (int entry = 0; entry < LOGISTIC_TABLE_DEPTH; entry++) begin
        value = read_value(file);
        logistic_table[bank][entry] = value[WEIGHT_WIDTH-1:0];
      end
    value = read_value(file);
    event_count = int'(value[31:0]);
    if (event_count > MAX_EVENTS)
      $fatal(1, "tb_puppi: phase holds more than %0d events", MAX_EVENTS);
    for (int number = 0; number < event_count; number++) begin
      value = read_value(file);
      gap_cycles[number] = int'(value[31:0]);
      value = read_value(file);
      event_descriptor[number] = value[DESC_WIDTH-1:0];
      value = read_value(file);
      event_length[number] = value[CLUSTER_INDEX_WIDTH-1:0];
      value = read_value(file);
      event_keep[number] = value[NEUTRALS-1:0];
      value = read_value(file);
      event_reference[number] = value[NEUTRALS-1:0];
      value = read_value(file);
      event_ref_count[number] = value[CLUSTER_INDEX_WIDTH-1:0];
      for (int position = 0; position < NEUTRALS; position++) begin
        value = read_value(file);
        event_neutrals[number][position] = value[NEUTRAL_RECORD_WIDTH-1:0];
      end
      for (int position = 0; position < REFERENCE_DEPTH; position++) begin
        value = read_value(file);
        event_references[number][position] = value[REFERENCE_RECORD_WIDTH-1:0];
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        value = read_value(file);
        event_keys[number][slot] = value[KEY_WIDTH-1:0];
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        value = read_value(file);
        event_payloads[number][slot] = value[PAYLOAD_WIDTH:0];
      end
      value = read_value(file);
      event_saturated[number] = value[0];
      event_started[number] = 1'b0;
      event_finished[number] = 1'b0;
      event_status_seen[number] = 1'b0;
      event_payload_reads[number] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string                              case_path;
    int                                 file;
    int unsigned                        seed;
    int                                 phases;
    logic        [    RANDOM_WIDTH-1:0] noise;
    logic        [CASE_VALUE_WIDTH-1:0] value;

    clear_run_state();
    key_event        = -1;
    key_base         = 0;
    payload_event    = -1;
    payload_address  = '0;
    rst_n            = 1'b0;
    csr_config_bank0 = '0;
    csr_config_bank1 = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    noise                  = random_bits();
    esum_descriptor        = noise[DESC_WIDTH-1:0];
    esum_neutral_count     = noise[80+:CLUSTER_INDEX_WIDTH];
    esum_neutral_keep      = noise[90+:NEUTRALS];
    esum_neutral_reference = noise[90+:NEUTRALS] & noise[20+:NEUTRALS];
    pv_reference_count     = noise[72+:CLUSTER_INDEX_WIDTH];
    esum_neutral_read_data = '0;
    esum_forward_read_data = '0;
    pv_reference_read_data = '0;
    csr_logistic_read_data = '0;

    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "tb_puppi: +case=<file> is required");
    file = $fopen(case_path, "r");
    if (file == 0) $fatal(1, "tb_puppi: cannot open %s", case_path);
    value  = read_value(file);
    phases = int'(value[31:0]);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    watchdog_limit = 1000;

    for (phase_index = 0; phase_index < phases; phase_index++) begin
      @(negedge clk);
      read_phase(file);
      key_event = -1;
      run_events();
      check_started("puppi_start");
      for (int number = 0; number < event_count; number++) begin
        if (!event_finished[number])
          report_error($sformatf("event %0d: no puppi_done seen", number));
        if (event_payload_reads[number] != SLOTS)
          report_error($sformatf(
                       "event %0d: %0d payload reads made", number, event_payload_reads[number]));
      end
      check_status_seen("PUPPI_SATURATE", event_saturated, event_status_seen);
      end_phase();
    end
    $fclose(file);

    finish_run(-1, "checks");
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
