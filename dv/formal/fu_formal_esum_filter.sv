// =============================================================================
// fu_formal_esum_filter.sv
// Formal harness for link results into track sum updates
// =============================================================================

module fu_formal_esum_filter #(
    parameter TRACKS     = 30,
    parameter HADRONIC   = 20,
    parameter EM         = 15,
    parameter PAIR_UNITS = 16
) (
    input wire        clk,
    input wire        rst_n,
    input wire        link_start,
    input wire [70:0] link_descriptor,
    input wire        link_result_valid,
    input wire [ 4:0] link_result_index,
    input wire [50:0] link_result_record,
    input wire        link_result_cluster_valid,
    input wire [ 5:0] link_result_cluster,
    input wire        link_result_em,
    input wire        link_result_muon
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EM_BASE = 20;
  localparam CLUSTERS = EM_BASE + EM;
  localparam NEUTRALS = HADRONIC + EM;
  localparam AGE_WIDTH = 7;
  localparam [AGE_WIDTH-1:0] AGE_LIMIT = {AGE_WIDTH{1'b1}};

  // Scan timing of fu_esum, in cycles after link_start
  localparam DONE_DELAY = ESUM_DONE_OFFSET - LINK_START_OFFSET;
  localparam WRITEBACK_DELAY = TRACKS + 3;
  localparam OVERLAP_DELAY = DONE_DELAY - EVENT_INTERVAL + 2;
  localparam SCAN_DELAY = (WRITEBACK_DELAY > OVERLAP_DELAY) ? WRITEBACK_DELAY : OVERLAP_DELAY;
  localparam SCAN_LAST = SCAN_DELAY + NEUTRALS - 1;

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
  // Events from the linker
  // ---------------------------------------------------------------------------
  // Events start at least one interval apart, and fu_in steps the SLOT4 field
  // once per event, so neighbouring events take different sum banks. Results
  // are free in every cycle, outside the window of an event included.
  reg  [ AGE_WIDTH-1:0] event_age;
  reg  [ AGE_WIDTH-1:0] previous_age;
  reg                   event_bank;
  reg                   previous_bank;
  reg  [MODE_WIDTH-1:0] event_mode;

  wire                  start_bank = link_descriptor[DESC_SLOT4_LSB];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_age    <= AGE_LIMIT;
      previous_age <= AGE_LIMIT;
    end else begin
      if (link_start) begin
        event_age <= 1;
      end else if (event_age != AGE_LIMIT) begin
        event_age <= event_age + 1'b1;
      end
      if (link_start) begin
        previous_age <= (event_age == AGE_LIMIT) ? AGE_LIMIT : event_age + 1'b1;
      end else if (previous_age != AGE_LIMIT) begin
        previous_age <= previous_age + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (link_start) begin
      event_bank    <= start_bank;
      event_mode    <= link_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
      previous_bank <= event_bank;
    end
  end

  always @(*) begin
    assume (!link_start || (rst_n && event_age >= EVENT_INTERVAL));
    assume (!link_start || event_age == AGE_LIMIT || start_bank != event_bank);
    assume (!(link_result_valid && link_result_cluster_valid)
        || link_result_cluster < HADRONIC
        || (link_result_cluster >= EM_BASE && link_result_cluster < CLUSTERS));
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire                esum_hadronic_read_enable;
  wire [         5:0] esum_hadronic_read_address;
  wire [         1:0] esum_hadronic_read_bank;
  wire                esum_em_read_enable;
  wire [         5:0] esum_em_read_address;
  wire [         1:0] esum_em_read_bank;
  wire                esum_gain_read_enable;
  wire                esum_gain_read_bank;
  wire [         5:0] esum_gain_read_address;
  wire                esum_done;
  wire [        70:0] esum_descriptor;
  wire [         5:0] esum_neutral_count;
  wire [NEUTRALS-1:0] esum_neutral_keep;
  wire [NEUTRALS-1:0] esum_neutral_reference;
  wire [        43:0] esum_neutral_read_data;
  wire [        43:0] esum_forward_read_data;
  wire [        10:0] esum_status_set;

  fu_esum #(
      .TRACKS    (TRACKS),
      .HADRONIC  (HADRONIC),
      .EM        (EM),
      .PAIR_UNITS(PAIR_UNITS)
  ) u_esum (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .csr_config_bank0          ({CFG_WIDTH{1'b0}}),
      .csr_config_bank1          ({CFG_WIDTH{1'b0}}),
      .csr_gain_read_data        ({GAIN_WIDTH{1'b0}}),
      .link_start                (link_start),
      .link_descriptor           (link_descriptor),
      .link_result_valid         (link_result_valid),
      .link_result_index         (link_result_index),
      .link_result_record        (link_result_record),
      .link_result_cluster_valid (link_result_cluster_valid),
      .link_result_cluster       (link_result_cluster),
      .link_result_em            (link_result_em),
      .link_result_muon          (link_result_muon),
      .in_hadronic_read_data     ({CLUSTER_RECORD_WIDTH{1'b0}}),
      .in_em_read_data           ({CLUSTER_RECORD_WIDTH{1'b0}}),
      .puppi_neutral_read_enable (1'b0),
      .puppi_neutral_read_address(6'd0),
      .puppi_neutral_read_bank   (1'b0),
      .puppi_forward_read_enable (1'b0),
      .puppi_forward_read_address(6'd0),
      .puppi_forward_read_bank   (1'b0),
      .esum_hadronic_read_enable (esum_hadronic_read_enable),
      .esum_hadronic_read_address(esum_hadronic_read_address),
      .esum_hadronic_read_bank   (esum_hadronic_read_bank),
      .esum_em_read_enable       (esum_em_read_enable),
      .esum_em_read_address      (esum_em_read_address),
      .esum_em_read_bank         (esum_em_read_bank),
      .esum_gain_read_enable     (esum_gain_read_enable),
      .esum_gain_read_bank       (esum_gain_read_bank),
      .esum_gain_read_address    (esum_gain_read_address),
      .esum_done                 (esum_done),
      .esum_descriptor           (esum_descriptor),
      .esum_neutral_count        (esum_neutral_count),
      .esum_neutral_keep         (esum_neutral_keep),
      .esum_neutral_reference    (esum_neutral_reference),
      .esum_neutral_read_data    (esum_neutral_read_data),
      .esum_forward_read_data    (esum_forward_read_data),
      .esum_status_set           (esum_status_set)
  );

  // ---------------------------------------------------------------------------
  // Updates by the datasheet
  // ---------------------------------------------------------------------------
  // A result adds to its cluster's sum when it falls in the first TRACKS
  // cycles of a barrel or endcap event, its track is present and linked to
  // a cluster, and no muon is linked to it.
  wire in_window = link_start | (event_age < TRACKS);
  wire [MODE_WIDTH-1:0] window_mode = link_start ? link_descriptor[DESC_MODE_LSB+:MODE_WIDTH]
                                                 : event_mode;
  wire window_bank = link_start ? start_bank : event_bank;
  wire window_sums = (window_mode == MODE_BARREL) | (window_mode == MODE_ENDCAP);
  wire adds = in_window & window_sums & link_result_valid & link_result_cluster_valid
            & ~link_result_muon;

  reg expected_valid;
  reg expected_bank;
  reg [CLUSTER_INDEX_WIDTH-1:0] expected_cluster;
  reg [PT_WIDTH-1:0] expected_pt;
  reg update_q1;
  reg update_q2;
  reg update_bank_q1;
  reg update_bank_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid <= 1'b0;
      update_q1      <= 1'b0;
      update_q2      <= 1'b0;
    end else begin
      expected_valid <= adds;
      update_q1      <= expected_valid;
      update_q2      <= update_q1;
    end
  end

  always @(posedge clk) begin
    expected_bank    <= window_bank;
    expected_cluster <= link_result_cluster;
    expected_pt      <= link_result_record[TRACK_RECORD_PT_LSB+:PT_WIDTH];
    update_bank_q1   <= expected_bank;
    update_bank_q2   <= update_bank_q1;
  end

  // ---------------------------------------------------------------------------
  // Update stream as the accumulator sees it
  // ---------------------------------------------------------------------------
  wire update = u_esum.accumulate_valid_r;
  wire update_bank = u_esum.accumulate_bank_r;
  wire [CLUSTER_INDEX_WIDTH-1:0] update_cluster = u_esum.accumulate_cluster_r;
  wire [PT_WIDTH-1:0] update_pt = u_esum.accumulate_pt_r;
  wire scan_read = u_esum.scan_read_x0;
  wire scan_bank = u_esum.scan_descriptor[DESC_SLOT4_LSB];
  wire [CLUSTER_INDEX_WIDTH-1:0] scan_cluster = u_esum.scan_cluster_x0;

  // The two cycles before take the expected updates, which the first two
  // properties equate with the updates the accumulator sees.
  wire clear_busy = (update & (update_bank == start_bank))
                  | (update_q1 & (update_bank_q1 == start_bank))
                  | (update_q2 & (update_bank_q2 == start_bank));
  wire read_busy = (update & (update_bank == scan_bank))
                 | (update_q1 & (update_bank_q1 == scan_bank))
                 | (update_q2 & (update_bank_q2 == scan_bank));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!first_cycle && rst_n) begin
      a_update_exactly : assert (update == expected_valid);
      a_update_fields :
      assert (!expected_valid
          || (update_bank == expected_bank
              && update_cluster == expected_cluster
              && update_pt == expected_pt));
      a_update_in_range : assert (!update || update_cluster < CLUSTERS);
      a_clear_quiet : assert (!link_start || !clear_busy);
      a_scan_quiet : assert (!scan_read || !read_busy);
      a_scan_in_range : assert (!scan_read || scan_cluster < CLUSTERS);
      a_scan_before_handover : assert (!u_esum.handover || !u_esum.scan_active);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // The scan of an event may run past the start of the next one, so its
  // counter follows the age of either of the two newest events.
  wire scan_current = (u_esum.scan_count == event_age) & (scan_bank == event_bank);
  wire scan_previous = (u_esum.scan_count == previous_age) & (scan_bank == previous_bank);
  wire current_scanning = (event_age >= SCAN_DELAY) & (event_age <= DONE_DELAY);
  wire previous_scanning = (previous_age >= SCAN_DELAY) & (previous_age <= DONE_DELAY);
  wire [AGE_WIDTH-1:0] scan_position = u_esum.scan_count - SCAN_DELAY;
  wire scan_in_hadronic = scan_position < HADRONIC;
  wire [CLUSTER_INDEX_WIDTH-1:0] scan_expected_local = scan_in_hadronic ? scan_position
                                                                        : scan_position - HADRONIC;
  wire [CLUSTER_INDEX_WIDTH-1:0] scan_expected_cluster = scan_in_hadronic ? scan_position
                                 : EM_BASE + scan_position - HADRONIC;

  always @(*) begin
    if (!first_cycle && rst_n) begin
      i_age_order : assert (previous_age == AGE_LIMIT || previous_age > event_age);
      i_age_apart :
      assert (previous_age == AGE_LIMIT || event_age == AGE_LIMIT
          || previous_age >= event_age + EVENT_INTERVAL);
      i_previous_bank : assert (previous_age == AGE_LIMIT || previous_bank != event_bank);
      i_accumulate_active :
      assert (u_esum.accumulate_active == (event_age != 0 && event_age < SCAN_DELAY));
      i_accumulate_count :
      assert (!u_esum.accumulate_active || u_esum.accumulate_count == event_age);
      i_accumulate_descriptor :
      assert (event_age == AGE_LIMIT
          || (u_esum.accumulate_descriptor[DESC_MODE_LSB+:MODE_WIDTH] == event_mode
              && u_esum.accumulate_descriptor[DESC_SLOT4_LSB] == event_bank));
      i_scan_active : assert (u_esum.scan_active == (current_scanning || previous_scanning));
      i_scan_count :
      assert (!u_esum.scan_active
          || (current_scanning && scan_current) || (previous_scanning && scan_previous));
      i_scan_position :
      assert (!u_esum.scan_active || u_esum.scan_count > SCAN_LAST
          || (u_esum.scan_in_em == !scan_in_hadronic
              && u_esum.scan_local == scan_expected_local
              && u_esum.scan_cluster == scan_expected_cluster));
      i_update_window : assert (!expected_valid || (event_age != 0 && event_age <= TRACKS));
      i_update_window_q1 : assert (!update_q1 || (event_age > 1 && event_age <= TRACKS + 1));
      i_update_window_q2 : assert (!update_q2 || (event_age > 2 && event_age <= TRACKS + 2));
      i_update_bank : assert (!expected_valid || expected_bank == event_bank);
      i_update_bank_q1 : assert (!update_q1 || update_bank_q1 == event_bank);
      i_update_bank_q2 : assert (!update_q2 || update_bank_q2 == event_bank);
    end
  end

  // ---------------------------------------------------------------------------
  // Reached by the proof's traces
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!first_cycle && rst_n) begin
      c_last_result : cover (update && event_age == TRACKS);
      c_scan_after_next_start : cover (scan_read && scan_previous && event_age < SCAN_DELAY);
    end
  end

  wire unused_bits = &{
    1'b0,
    esum_hadronic_read_enable,
    esum_hadronic_read_address,
    esum_hadronic_read_bank,
    esum_em_read_enable,
    esum_em_read_address,
    esum_em_read_bank,
    esum_gain_read_enable,
    esum_gain_read_bank,
    esum_gain_read_address,
    esum_done,
    esum_descriptor,
    esum_neutral_count,
    esum_neutral_keep,
    esum_neutral_reference,
    esum_neutral_read_data,
    esum_forward_read_data,
    esum_status_set
  };

endmodule
