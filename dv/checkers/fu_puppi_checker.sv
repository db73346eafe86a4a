// =============================================================================
// fu_puppi_checker.sv
// PUPPI schedule, key and store assertions
// =============================================================================
`include "fu_defaults.vh"

module fu_puppi_checker #(
    parameter TRACKS       = `FU_TRACKS,
    parameter NEUTRALS     = `FU_HADRONIC + `FU_EM,
    parameter PAIR_UNITS   = `FU_PAIR_UNITS,
    // Width of a kept neutral number, as fu_puppi sizes it
    parameter NUMBER_WIDTH = $clog2(2 * PAIR_UNITS)
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    esum_done,
    input wire [            70:0] esum_descriptor,
    input wire [             5:0] esum_neutral_count,
    input wire [    NEUTRALS-1:0] esum_neutral_keep,
    input wire [    NEUTRALS-1:0] esum_neutral_reference,
    input wire                    pv_done,
    input wire                    puppi_neutral_read_enable,
    input wire [             5:0] puppi_neutral_read_address,
    input wire                    puppi_forward_read_enable,
    input wire [             5:0] puppi_forward_read_address,
    input wire                    puppi_reference_read_enable,
    input wire [             4:0] puppi_reference_read_address,
    input wire                    puppi_logistic_read_enable,
    // Only the mode bits of the address are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [             9:0] puppi_logistic_read_address,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    puppi_start,
    input wire                    puppi_key_strobe,
    input wire                    puppi_key_valid,
    input wire [             5:0] puppi_key_index,
    input wire                    puppi_done,
    input wire [            70:0] puppi_descriptor,
    input wire [            10:0] puppi_status_set,
    input wire                    front_load,
    input wire                    front_active,
    input wire                    drain_load,
    input wire                    drain_active,
    input wire                    load_valid_r2,
    input wire [NUMBER_WIDTH-1:0] load_number_r2,
    input wire                    record_read_enable,
    input wire [NUMBER_WIDTH-1:0] record_read_address
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam START_DELAY = PUPPI_START_OFFSET - ESUM_DONE_OFFSET;
  localparam PUPPI_DONE_OFFSET = puppi_done_offset(PAIR_UNITS);
  localparam DONE_DELAY = PUPPI_DONE_OFFSET - ESUM_DONE_OFFSET;
  localparam SLOTS = 2 * PAIR_UNITS;
  localparam [5:0] FIRST_INDEX = 32;
  localparam SECOND_VALUE = 32 + PAIR_UNITS;
  localparam [5:0] SECOND_INDEX = SECOND_VALUE[5:0];
  localparam LAST_VALUE = 32 + SLOTS - 1;
  localparam [5:0] LAST_INDEX = LAST_VALUE[5:0];
  localparam [70:0] SATURATE_DESCRIPTOR = 71'd1 << (DESC_FLAGS_LSB + FLAG_PUPPI_SATURATE);
  localparam [10:0] SATURATE_STATUS = 11'd1 << FLAG_PUPPI_SATURATE;
  localparam REFERENCE_LIMIT = 30;
  localparam [5:0] POSITION_LIMIT = NEUTRALS[5:0];
  localparam [4:0] TRACK_LIMIT = TRACKS[4:0];

  // ---------------------------------------------------------------------------
  // Event spacing and inputs
  // ---------------------------------------------------------------------------
  integer done_gap;
  reg     done_seen;
  reg     pv_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_gap  <= 0;
      done_seen <= 1'b0;
      pv_seen   <= 1'b0;
    end else begin
      if (esum_done) begin
        done_gap  <= 1;
        done_seen <= 1'b1;
      end else if (done_gap < EVENT_INTERVAL) begin
        done_gap <= done_gap + 1;
      end
      if (pv_done) begin
        pv_seen <= 1'b1;
      end
    end
  end

  property done_spacing;
    @(posedge clk) disable iff (!rst_n) esum_done |-> (!done_seen || done_gap >= EVENT_INTERVAL);
  endproperty
  assert property (done_spacing);

  property reference_count_ready;
    @(posedge clk) disable iff (!rst_n) esum_done |-> pv_seen;
  endproperty
  assert property (reference_count_ready);

  property keep_in_range;
    @(posedge clk) disable iff (!rst_n) esum_done |-> ($countones(
        esum_neutral_keep
    ) <= SLOTS) && ((esum_neutral_keep >> esum_neutral_count) == {NEUTRALS{1'b0}});
  endproperty
  assert property (keep_in_range);

  property references_are_kept;
    @(posedge clk) disable iff (!rst_n) esum_done |-> ($countones(
        esum_neutral_reference
    ) <= REFERENCE_LIMIT) && ((esum_neutral_reference & ~esum_neutral_keep) == {NEUTRALS{1'b0}});
  endproperty
  assert property (references_are_kept);

  // ---------------------------------------------------------------------------
  // Strobe offsets
  // ---------------------------------------------------------------------------
  // The schedule offsets are long fixed delays, checked with $past and ##
  /* verilator lint_off TICKCOUNT */
  property start_after_done;
    @(posedge clk) disable iff (!rst_n) esum_done |-> ##START_DELAY puppi_start;
  endproperty
  assert property (start_after_done);

  property start_has_event;
    @(posedge clk) disable iff (!rst_n) puppi_start |-> $past(
        esum_done, START_DELAY
    );
  endproperty
  assert property (start_has_event);

  property finish_after_done;
    @(posedge clk) disable iff (!rst_n) esum_done |-> ##DONE_DELAY puppi_done;
  endproperty
  assert property (finish_after_done);

  property finish_has_event;
    @(posedge clk) disable iff (!rst_n) puppi_done |-> $past(
        esum_done, DONE_DELAY
    );
  endproperty
  assert property (finish_has_event);

  property second_block_offset;
    @(posedge clk) disable iff (!rst_n)
      (puppi_key_strobe && (puppi_key_index == SECOND_INDEX)) |-> $past(
        puppi_start, PUPPI_SECOND_BLOCK
    );
  endproperty
  assert property (second_block_offset);

  /* verilator lint_on TICKCOUNT */

  // ---------------------------------------------------------------------------
  // Key slots
  // ---------------------------------------------------------------------------
  integer strobe_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_count <= 0;
    end else if (puppi_start) begin
      strobe_count <= 1;
    end else if (puppi_key_strobe) begin
      strobe_count <= strobe_count + 1;
    end
  end

  property valid_in_slot;
    @(posedge clk) disable iff (!rst_n) puppi_key_valid |-> puppi_key_strobe;
  endproperty
  assert property (valid_in_slot);

  property neutral_index;
    @(posedge clk) disable iff (!rst_n) puppi_key_strobe |-> puppi_key_index[5];
  endproperty
  assert property (neutral_index);

  property start_slot;
    @(posedge clk) disable iff (!rst_n)
      puppi_start |-> puppi_key_strobe && (puppi_key_index == FIRST_INDEX);
  endproperty
  assert property (start_slot);

  property finish_slot;
    @(posedge clk) disable iff (!rst_n)
      puppi_done |-> puppi_key_strobe && (puppi_key_index == LAST_INDEX) && (strobe_count == SLOTS - 1);
  endproperty
  assert property (finish_slot);

  // ---------------------------------------------------------------------------
  // Descriptor and status
  // ---------------------------------------------------------------------------
  /* verilator lint_off TICKCOUNT */
  property descriptor_passes;
    @(posedge clk) disable iff (!rst_n)
      puppi_done |-> ((puppi_descriptor | SATURATE_DESCRIPTOR)
                      == ($past(
        esum_descriptor, DONE_DELAY
    ) | SATURATE_DESCRIPTOR));
  endproperty
  assert property (descriptor_passes);
  /* verilator lint_on TICKCOUNT */

  property status_with_done;
    @(posedge clk) disable iff (!rst_n)
      (puppi_status_set != 11'd0) |-> puppi_done && (puppi_status_set == SATURATE_STATUS)
                                      && ((puppi_descriptor & SATURATE_DESCRIPTOR) != 71'd0);
  endproperty
  assert property (status_with_done);

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  property neutral_read_in_list;
    @(posedge clk) disable iff (!rst_n)
      puppi_neutral_read_enable |-> (puppi_neutral_read_address < POSITION_LIMIT);
  endproperty
  assert property (neutral_read_in_list);

  property forward_read_in_list;
    @(posedge clk) disable iff (!rst_n)
      puppi_forward_read_enable |-> (puppi_forward_read_address < POSITION_LIMIT);
  endproperty
  assert property (forward_read_in_list);

  property reference_read_in_list;
    @(posedge clk) disable iff (!rst_n)
      puppi_reference_read_enable |-> (puppi_reference_read_address < TRACK_LIMIT);
  endproperty
  assert property (reference_read_in_list);

  property one_reference_source;
    @(posedge clk) disable iff (!rst_n) !(puppi_reference_read_enable && puppi_forward_read_enable);
  endproperty
  assert property (one_reference_source);

  property logistic_mode_used;
    @(posedge clk) disable iff (!rst_n)
      puppi_logistic_read_enable |-> (puppi_logistic_read_address[9:8] != MODE_RESERVED);
  endproperty
  assert property (logistic_mode_used);

  // ---------------------------------------------------------------------------
  // Array and store ownership
  // ---------------------------------------------------------------------------
  property array_free_at_load;
    @(posedge clk) disable iff (!rst_n) front_load |-> !front_active;
  endproperty
  assert property (array_free_at_load);

  property drain_free_at_load;
    @(posedge clk) disable iff (!rst_n) drain_load |-> !drain_active;
  endproperty
  assert property (drain_free_at_load);

  property record_ports_apart;
    @(posedge clk) disable iff (!rst_n)
      !(load_valid_r2 && record_read_enable && (load_number_r2 == record_read_address));
  endproperty
  assert property (record_ports_apart);

endmodule

bind fu_puppi fu_puppi_checker #(
    .TRACKS      (TRACKS),
    .NEUTRALS    (NEUTRALS),
    .PAIR_UNITS  (PAIR_UNITS),
    .NUMBER_WIDTH(NUMBER_WIDTH)
) u_checker (.*);
