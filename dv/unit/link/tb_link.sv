// =============================================================================
// tb_link.sv
// Self-checking unit testbench of the linker
// =============================================================================
// Stimulus and expected results come from gen_link.py, which calls the Python
// reference model. Inputs change on the falling edge and outputs are sampled
// on the rising edge, so cycle N below is the period that ends with edge N+1.
// Counters and flags shared with the sequence use blocking assignments.
/* verilator lint_off BLKSEQ */
module tb_link #(
    parameter int TRACKS     = 30,
    parameter int HADRONIC   = 20,
    parameter int EM         = 15,
    parameter int MUONS      = 4,
    parameter int LINK_LANES = 20
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_csr_map.vh"
  `include "fu_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam string TB_NAME = "tb_link";
  localparam bit REPORT_PHASE = 1'b1;
  localparam LANE_BUS_WIDTH = (HADRONIC + EM + MUONS) * LANE_RECORD_WIDTH;
  localparam STORE_DEPTH = 32;
  localparam MAX_EVENTS = 160;
  localparam EXPECT_WIDTH = 10;
  localparam RANDOM_WIDTH = 1024;
  localparam REPORT_LIMIT = 30;

  // The track store of an event is written from C + 64 of the event two
  // before it, the earliest cycle fu_in can write it under the input contract.
  localparam TRACK_WRITE_LEAD = 66;
  localparam FIRST_EVENT_LEAD = TRACK_WRITE_LEAD + 8;
  localparam longint DRAIN_CYCLES = longint'(LINK_START_OFFSET) + longint'(TRACKS) + 64'd40;
  localparam WATCHDOG_MARGIN = 200;

  // ---------------------------------------------------------------------------
  // Clock, reset and device under test
  // ---------------------------------------------------------------------------
  logic                           clk;
  logic                           rst_n;
  logic [          CFG_WIDTH-1:0] csr_config_bank0;
  logic [          CFG_WIDTH-1:0] csr_config_bank1;
  logic                           in_close;
  logic [         DESC_WIDTH-1:0] in_descriptor;
  logic [     LANE_BUS_WIDTH-1:0] in_lane_records;
  logic [ TRACK_RECORD_WIDTH-1:0] in_track_read_data;
  wire                            link_track_read_enable;
  wire  [  TRACK_INDEX_WIDTH-1:0] link_track_read_address;
  wire                            link_track_read_bank;
  wire                            link_start;
  wire  [         DESC_WIDTH-1:0] link_descriptor;
  wire                            link_result_valid;
  wire  [  TRACK_INDEX_WIDTH-1:0] link_result_index;
  wire  [ TRACK_RECORD_WIDTH-1:0] link_result_record;
  wire                            link_result_cluster_valid;
  wire  [CLUSTER_INDEX_WIDTH-1:0] link_result_cluster;
  wire                            link_result_em;
  wire                            link_result_muon;

  fu_link #(
      .TRACKS    (TRACKS),
      .HADRONIC  (HADRONIC),
      .EM        (EM),
      .MUONS     (MUONS),
      .LINK_LANES(LINK_LANES)
  ) u_link (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .csr_config_bank0         (csr_config_bank0),
      .csr_config_bank1         (csr_config_bank1),
      .in_close                 (in_close),
      .in_descriptor            (in_descriptor),
      .in_lane_records          (in_lane_records),
      .in_track_read_data       (in_track_read_data),
      .link_track_read_enable   (link_track_read_enable),
      .link_track_read_address  (link_track_read_address),
      .link_track_read_bank     (link_track_read_bank),
      .link_start               (link_start),
      .link_descriptor          (link_descriptor),
      .link_result_valid        (link_result_valid),
      .link_result_index        (link_result_index),
      .link_result_record       (link_result_record),
      .link_result_cluster_valid(link_result_cluster_valid),
      .link_result_cluster      (link_result_cluster),
      .link_result_em           (link_result_em),
      .link_result_muon         (link_result_muon)
  );

  `include "fu_unit_tb_common.svh"

  // ---------------------------------------------------------------------------
  // Case data
  // ---------------------------------------------------------------------------
  logic [        DESC_WIDTH-1:0] event_descriptor[MAX_EVENTS];
  logic [    LANE_BUS_WIDTH-1:0] event_lanes     [MAX_EVENTS];
  logic [TRACK_RECORD_WIDTH-1:0] event_tracks    [MAX_EVENTS] [STORE_DEPTH];
  logic [      EXPECT_WIDTH-1:0] event_expect    [MAX_EVENTS] [     TRACKS];

  // ---------------------------------------------------------------------------
  // Close strobe, descriptor and lane records
  // ---------------------------------------------------------------------------
  // Only part of each random draw is used.
  /* verilator lint_off UNUSEDSIGNAL */
  always @(negedge clk) begin
    logic [RANDOM_WIDTH-1:0] noise;
    noise = random_bits();
    in_close        <= 1'b0;
    in_descriptor   <= noise[DESC_WIDTH-1:0];
    in_lane_records <= noise[LANE_BUS_WIDTH-1:0];
    if (phase_active) begin
      for (int number = 0; number < event_count; number++) begin
        if (close_cycle[number] == cycle) begin
          in_close        <= 1'b1;
          in_descriptor   <= event_descriptor[number];
          in_lane_records <= event_lanes[number];
        end
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Behavioural track store, two banks, one cycle read latency
  // ---------------------------------------------------------------------------
  logic [TRACK_RECORD_WIDTH-1:0] track_store[2][STORE_DEPTH];

  always @(posedge clk) begin
    if (phase_active) begin
      for (int number = 0; number < event_count; number++) begin
        longint offset;
        offset = cycle - (close_cycle[number] - TRACK_WRITE_LEAD);
        if (offset >= 0 && offset < STORE_DEPTH)
          track_store[event_descriptor[number][DESC_SLOT4_LSB]][5'(offset)] <= event_tracks[number][5'(offset)];
      end
    end
    if (link_track_read_enable)
      in_track_read_data <= track_store[link_track_read_bank][link_track_read_address];
  end

  // ---------------------------------------------------------------------------
  // Result stream
  // ---------------------------------------------------------------------------
  int result_event;
  int result_slot;

  always @(posedge clk) begin
    if (phase_active) begin
      if (result_event >= 0) begin
        logic [EXPECT_WIDTH-1:0] expected;
        expected = event_expect[result_event][result_slot];
        checks++;
        if (link_result_valid !== expected[0])
          report_error($sformatf(
                       "event %0d slot %0d: valid expected %0d seen %0d",
                       result_event,
                       result_slot,
                       expected[0],
                       link_result_valid
                       ));
        else if (expected[0]) begin
          if (link_result_index !== TRACK_INDEX_WIDTH'(result_slot))
            report_error(
                $sformatf(
                "event %0d slot %0d: index seen %0d", result_event, result_slot, link_result_index
                ));
          if (link_result_record !== event_tracks[result_event][result_slot])
            report_error($sformatf(
                         "event %0d slot %0d: record expected %h seen %h",
                         result_event,
                         result_slot,
                         event_tracks[result_event][result_slot],
                         link_result_record
                         ));
          if (link_result_cluster_valid !== expected[1]
              || (expected[1] && link_result_cluster !== expected[7:2])
              || link_result_em !== expected[8] || link_result_muon !== expected[9])
            report_error($sformatf(
                         "event %0d slot %0d: cluster (valid %0d index %0d em %0d) muon %0d expected, (valid %0d index %0d em %0d) muon %0d seen",
                         result_event,
                         result_slot,
                         expected[1],
                         expected[7:2],
                         expected[8],
                         expected[9],
                         link_result_cluster_valid,
                         link_result_cluster,
                         link_result_em,
                         link_result_muon
                         ));
        end
        if (result_slot == TRACKS - 1) result_event <= -1;
        else result_slot <= result_slot + 1;
      end
      if (link_start) begin
        if (result_event >= 0 && result_slot != TRACKS - 1)
          report_error("link_start inside a result stream");
        if (next_event >= event_count) report_error("link_start with no event outstanding");
        else begin
          if (cycle != close_cycle[next_event] + LINK_START_OFFSET)
            report_error($sformatf(
                         "event %0d: link_start at T0 + %0d, expected T0 + %0d",
                         next_event,
                         cycle - close_cycle[next_event],
                         LINK_START_OFFSET
                         ));
          if (link_descriptor !== event_descriptor[next_event])
            report_error($sformatf(
                         "event %0d: descriptor expected %h seen %h",
                         next_event,
                         event_descriptor[next_event],
                         link_descriptor
                         ));
          event_started[next_event] = 1'b1;
          result_event <= next_event;
          result_slot  <= 1;
          next_event   <= next_event + 1;
          result_check_start(next_event);
        end
      end
    end
  end

  // The first slot is checked in the link_start cycle itself.
  task automatic result_check_start(input int number);
    logic [EXPECT_WIDTH-1:0] expected;
    expected = event_expect[number][0];
    checks++;
    if (link_result_valid !== expected[0])
      report_error(
          $sformatf(
          "event %0d slot 0: valid expected %0d seen %0d", number, expected[0], link_result_valid));
    else if (expected[0]) begin
      if (link_result_index !== '0)
        report_error($sformatf("event %0d slot 0: index seen %0d", number, link_result_index));
      if (link_result_record !== event_tracks[number][0])
        report_error($sformatf(
                     "event %0d slot 0: record expected %h seen %h",
                     number,
                     event_tracks[number][0],
                     link_result_record
                     ));
      if (link_result_cluster_valid !== expected[1] || (expected[1] && link_result_cluster !== expected[7:2])
          || link_result_em !== expected[8] || link_result_muon !== expected[9])
        report_error($sformatf(
                     "event %0d slot 0: cluster (valid %0d index %0d em %0d) muon %0d expected, (valid %0d index %0d em %0d) muon %0d seen",
                     number,
                     expected[1],
                     expected[7:2],
                     expected[8],
                     expected[9],
                     link_result_cluster_valid,
                     link_result_cluster,
                     link_result_em,
                     link_result_muon
                     ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Case file
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic read_phase(input int file);
    logic [CASE_VALUE_WIDTH-1:0] value;
    read_config_banks(file, csr_config_bank0, csr_config_bank1);
    value = read_value(file);
    event_count = int'(value[31:0]);
    if (event_count > MAX_EVENTS)
      $fatal(1, "tb_link: phase holds more than %0d events", MAX_EVENTS);
    for (int number = 0; number < event_count; number++) begin
      value = read_value(file);
      gap_cycles[number] = int'(value[31:0]);
      value = read_value(file);
      event_descriptor[number] = value[DESC_WIDTH-1:0];
      value = read_value(file);
      event_lanes[number] = value[LANE_BUS_WIDTH-1:0];
      for (int slot = 0; slot < STORE_DEPTH; slot++) begin
        value = read_value(file);
        event_tracks[number][slot] = value[TRACK_RECORD_WIDTH-1:0];
      end
      for (int slot = 0; slot < TRACKS; slot++) begin
        value = read_value(file);
        event_expect[number][slot] = value[EXPECT_WIDTH-1:0];
      end
      event_started[number] = 1'b0;
    end
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  initial begin
    string                              case_path;
    int                                 file;
    int unsigned                        seed;
    int                                 phases;
    logic        [CASE_VALUE_WIDTH-1:0] value;

    clear_run_state();
    result_event       = -1;
    result_slot        = 0;
    rst_n              = 1'b0;
    csr_config_bank0   = '0;
    csr_config_bank1   = '0;
    in_track_read_data = '0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "tb_link: +case=<file> is required");
    file = $fopen(case_path, "r");
    if (file == 0) $fatal(1, "tb_link: cannot open %s", case_path);
    value  = read_value(file);
    phases = int'(value[31:0]);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    watchdog_limit = 1000;

    for (phase_index = 0; phase_index < phases; phase_index++) begin
      @(negedge clk);
      read_phase(file);
      run_events();
      check_started("link_start");
      end_phase();
    end
    $fclose(file);

    finish_run(total_events * TRACKS, "slot checks");
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
