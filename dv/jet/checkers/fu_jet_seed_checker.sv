// =============================================================================
// fu_jet_seed_checker.sv
// Bound assertions for the seed order tree and seed rule
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_seed_checker #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    clk,
    rst_n,
    in_event_start,
    in_event_descriptor,
    seed_read_enable,
    seed_read_position,
    seed_done,
    seed_descriptor,
    seed_count,
    seed_eta,
    seed_phi,
    merge_running_q,
    merge_phase_q,
    result_capture,
    output_load,
    done_wait_q,
    event_counts,
    read_open,
    leaf_valid,
    leaf_real,
    leaf_pop,
    root_valid,
    root_real,
    stream_take,
    stream_index_q,
    qualify_e2,
    made_e3,
    made_e4,
    inside_e2,
    ahead_one_e2,
    ahead_two_e2,
    seed_make,
    seed_total_q,
    slot_shift,
    limit_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam POSITION_BUS_WIDTH = REGIONS * JET_POSITION_WIDTH;
  localparam SEED_ETA_WIDTH = JET_SEEDS * JET_ETA_WIDTH;
  localparam SEED_PHI_WIDTH = JET_SEEDS * JET_PHI_WIDTH;
  localparam COUNTS_WIDTH = REGIONS * JET_KEPT_COUNT_WIDTH;
  localparam DONE_PHASE = JET_SEED_DONE_OFFSET - JET_EVENT_START_OFFSET;
  localparam FIRST_CANDIDATE_PHASE = DONE_PHASE - JET_EVENT_INTERVAL;
  localparam LAST_DECISION_PHASE = FIRST_CANDIDATE_PHASE + JET_SEED_EXAMINE + JET_CONE_LATENCY;
  localparam PHASE_WIDTH = 6;
  localparam integer STEADY_LAST = FIRST_CANDIDATE_PHASE + JET_SEED_EXAMINE;
  localparam integer DECISION_LAST = LAST_DECISION_PHASE;
  localparam integer FIRST_CANDIDATE = FIRST_CANDIDATE_PHASE;
  localparam integer KEPT_LIMIT = KEPT;
  localparam integer KEPT_TOTAL_LIMIT = REGIONS * KEPT;
  localparam [PHASE_WIDTH-1:0] FIRST_PHASE = FIRST_CANDIDATE[PHASE_WIDTH-1:0];
  localparam [PHASE_WIDTH-1:0] STEADY_LAST_PHASE = STEADY_LAST[PHASE_WIDTH-1:0];
  localparam [PHASE_WIDTH-1:0] DECISION_LAST_PHASE = DECISION_LAST[PHASE_WIDTH-1:0];
  localparam [JET_KEPT_COUNT_WIDTH-1:0] KEPT_COUNT = KEPT_LIMIT[JET_KEPT_COUNT_WIDTH-1:0];
  localparam [JET_KEPT_TOTAL_WIDTH-1:0] KEPT_TOTAL_MAXIMUM = KEPT_TOTAL_LIMIT[JET_KEPT_TOTAL_WIDTH-1:0];
  localparam OUTPUT_WIDTH = JET_DESC_WIDTH + JET_SEED_INDEX_WIDTH + SEED_ETA_WIDTH + SEED_PHI_WIDTH;

  input logic clk;
  input logic rst_n;
  input logic in_event_start;
  input logic [JET_DESC_WIDTH-1:0] in_event_descriptor;
  input logic [REGIONS-1:0] seed_read_enable;
  input logic [POSITION_BUS_WIDTH-1:0] seed_read_position;
  input logic seed_done;
  input logic [JET_DESC_WIDTH-1:0] seed_descriptor;
  input logic [JET_SEED_INDEX_WIDTH-1:0] seed_count;
  input logic [SEED_ETA_WIDTH-1:0] seed_eta;
  input logic [SEED_PHI_WIDTH-1:0] seed_phi;
  input logic merge_running_q;
  input logic [PHASE_WIDTH-1:0] merge_phase_q;
  input logic result_capture;
  input logic output_load;
  input logic [3:0] done_wait_q;
  input logic [COUNTS_WIDTH-1:0] event_counts;
  input logic read_open;
  input logic [REGIONS-1:0] leaf_valid;
  input logic [REGIONS-1:0] leaf_real;
  input logic [REGIONS-1:0] leaf_pop;
  input logic root_valid;
  input logic root_real;
  input logic stream_take;
  input logic [PHASE_WIDTH-1:0] stream_index_q;
  input logic qualify_e2;
  input logic made_e3;
  input logic made_e4;
  input logic [JET_SEEDS-1:0] inside_e2;
  input logic [JET_SEEDS-1:0] ahead_one_e2;
  input logic [JET_SEEDS-1:0] ahead_two_e2;
  input logic seed_make;
  input logic [JET_SEED_INDEX_WIDTH-1:0] seed_total_q;
  input logic slot_shift;
  input logic limit_q;

  // ---------------------------------------------------------------------------
  // Event strobes
  // ---------------------------------------------------------------------------
  integer                  start_gap;
  logic                    start_seen;
  logic                    done_seen;
  logic   [DONE_PHASE-1:0] start_history;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_gap     <= 0;
      start_seen    <= 1'b0;
      done_seen     <= 1'b0;
      start_history <= '0;
    end else begin
      start_gap     <= in_event_start ? 1 : start_gap + 1;
      start_history <= {start_history[DONE_PHASE-2:0], in_event_start};
      if (in_event_start) start_seen <= 1'b1;
      if (seed_done) done_seen <= 1'b1;
    end
  end

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_event_start && start_seen |-> start_gap >= JET_EVENT_INTERVAL);

  a_done_offset :
  assert property (@(posedge clk) disable iff (!rst_n) in_event_start |-> ##DONE_PHASE seed_done);

  a_done_cause :
  assert property (@(posedge clk) disable iff (!rst_n) seed_done |-> start_history[DONE_PHASE-1]);

  // The unit reads the event's fields from the descriptor port until it sets
  // the results aside, so the descriptor must hold from the start until then.
  logic [JET_DESC_WIDTH-1:0] descriptor_q;

  always @(posedge clk) begin
    descriptor_q <= in_event_descriptor;
  end

  a_descriptor_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_running_q && !in_event_start |-> in_event_descriptor == descriptor_q);

  // ---------------------------------------------------------------------------
  // Seed buffers
  // ---------------------------------------------------------------------------
  // The outputs are the buffer the cluster unit reads and change only with
  // seed_done. The working slots are not written from the moment the
  // results are set aside until the outputs have taken them.
  wire  [OUTPUT_WIDTH-1:0] outputs = {seed_descriptor, seed_count, seed_eta, seed_phi};
  logic [OUTPUT_WIDTH-1:0] outputs_q;

  always @(posedge clk) begin
    outputs_q <= outputs;
  end

  a_outputs_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_seen && !seed_done |-> outputs == outputs_q);

  a_slots_quiet_while_copied :
  assert property (@(posedge clk) disable iff (!rst_n) done_wait_q != 0 |-> !slot_shift && !seed_make);

  a_output_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) output_load |=> !output_load);

  a_result_before_next_start :
  assert property (@(posedge clk) disable iff (!rst_n) result_capture |-> !in_event_start);

  a_seed_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_total_q <= JET_SEEDS && (!done_seen || seed_count <= JET_SEEDS));

  a_kept_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_done |-> seed_descriptor[JET_DESC_KEPT_LSB+:JET_KEPT_TOTAL_WIDTH] <= KEPT_TOTAL_MAXIMUM);

  // ---------------------------------------------------------------------------
  // Reads and counts
  // ---------------------------------------------------------------------------
  genvar region;
  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_region
      wire [JET_KEPT_COUNT_WIDTH-1:0] count = event_counts[region*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH];
      wire [JET_POSITION_WIDTH-1:0] position =
          seed_read_position[region*JET_POSITION_WIDTH+:JET_POSITION_WIDTH];

      a_read_in_window :
      assert property (@(posedge clk) disable iff (!rst_n)
          seed_read_enable[region] |-> read_open && {1'b0, position} < count);

      a_count_range :
      assert property (@(posedge clk) disable iff (!rst_n) merge_running_q |-> count <= KEPT_COUNT);

      a_pop_valid_leaf :
      assert property (@(posedge clk) disable iff (!rst_n) leaf_pop[region] |-> leaf_valid[region]);

      a_leaf_real_valid :
      assert property (@(posedge clk) disable iff (!rst_n) leaf_real[region] |-> leaf_valid[region]);
    end
  endgenerate

  logic [COUNTS_WIDTH-1:0] event_counts_q;
  logic                    counts_settled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts_settled <= 1'b0;
    end else begin
      counts_settled <= merge_running_q && !in_event_start;
    end
  end

  always @(posedge clk) begin
    event_counts_q <= event_counts;
  end

  a_counts_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      counts_settled && merge_running_q && !in_event_start |-> event_counts == event_counts_q);

  // ---------------------------------------------------------------------------
  // Candidate stream
  // ---------------------------------------------------------------------------
  // From the first candidate the root yields one every cycle until candidate
  // SEED_EXAMINE, which the decisions need before the results are set aside.
  a_stream_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_take && stream_index_q == '0 |-> merge_phase_q == FIRST_PHASE);

  a_stream_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_running_q && merge_phase_q >= FIRST_PHASE && merge_phase_q <= STEADY_LAST_PHASE
      |-> stream_take);

  a_stream_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_take |-> stream_index_q == merge_phase_q - FIRST_PHASE);

  a_stream_end_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_take && !root_real |=> !stream_take || !root_real);

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) stream_take |-> root_valid);

  a_decisions_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_make |-> merge_running_q && merge_phase_q <= DECISION_LAST_PHASE);

  logic [JET_SEED_INDEX_WIDTH-1:0] seed_total_after;

  always @(posedge clk) begin
    seed_total_after <= seed_total_q + 1'b1;
  end

  a_seed_makes_slot :
  assert property (@(posedge clk) disable iff (!rst_n) seed_make |=> seed_total_q == seed_total_after);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_event_start && start_seen && start_gap == JET_EVENT_INTERVAL);

  c_ten_seeds :
  cover property (@(posedge clk) disable iff (!rst_n) seed_done && seed_count == JET_SEEDS);

  c_seed_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      seed_done && seed_descriptor[JET_DESC_FLAGS_LSB+JET_FLAG_SEED_LIMIT]);

  c_covered_by_one_ahead :
  cover property (@(posedge clk) disable iff (!rst_n)
      qualify_e2 && made_e3 && (|(inside_e2 & ahead_one_e2)));

  c_covered_by_two_ahead :
  cover property (@(posedge clk) disable iff (!rst_n)
      qualify_e2 && made_e4 && (|(inside_e2 & ahead_two_e2)));

  c_limit_flag :
  cover property (@(posedge clk) disable iff (!rst_n) result_capture && limit_q);

endmodule

// =============================================================================
// Merge node
// =============================================================================
/* verilator lint_off DECLFILENAME */
// The order rule holds per node: while both input streams have come in
// non-increasing pT since the clear, so has the output stream. Every real
// candidate popped from an input is popped from the output exactly once.
module fu_jet_seed_node_checker #(
    parameter CANDIDATE_WIDTH = 39,
    parameter KEY_WIDTH       = 16,
    parameter REGISTERED      = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       node_clear,
    input logic                       left_valid,
    input logic                       left_real,
    input logic [CANDIDATE_WIDTH-1:0] left_candidate,
    input logic                       left_pop,
    input logic                       right_valid,
    input logic                       right_real,
    input logic [CANDIDATE_WIDTH-1:0] right_candidate,
    input logic                       right_pop,
    input logic                       node_pop,
    input logic                       node_valid,
    input logic                       node_real,
    input logic [CANDIDATE_WIDTH-1:0] node_candidate
);
  /* verilator lint_on DECLFILENAME */

  wire [KEY_WIDTH-1:0] left_key = left_candidate[KEY_WIDTH-1:0];
  wire [KEY_WIDTH-1:0] right_key = right_candidate[KEY_WIDTH-1:0];
  wire [KEY_WIDTH-1:0] node_key = node_candidate[KEY_WIDTH-1:0];
  wire input_pop = left_pop | right_pop;
  wire left_taken = left_pop & left_real;
  wire right_taken = right_pop & right_real;
  wire node_taken = node_pop & node_real;

  // ---------------------------------------------------------------------------
  // Stream history since the clear
  // ---------------------------------------------------------------------------
  logic left_ordered;
  logic right_ordered;
  logic left_seen;
  logic right_seen;
  logic node_seen;
  logic [KEY_WIDTH-1:0] left_last;
  logic [KEY_WIDTH-1:0] right_last;
  logic [KEY_WIDTH-1:0] node_last;
  logic left_ended;
  logic right_ended;
  logic node_ended;
  integer taken_in;
  integer taken_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_ordered  <= 1'b1;
      right_ordered <= 1'b1;
      left_seen     <= 1'b0;
      right_seen    <= 1'b0;
      node_seen     <= 1'b0;
      left_ended    <= 1'b0;
      right_ended   <= 1'b0;
      node_ended    <= 1'b0;
      taken_in      <= 0;
      taken_out     <= 0;
    end else if (node_clear) begin
      left_ordered  <= 1'b1;
      right_ordered <= 1'b1;
      left_seen     <= 1'b0;
      right_seen    <= 1'b0;
      node_seen     <= 1'b0;
      left_ended    <= 1'b0;
      right_ended   <= 1'b0;
      node_ended    <= 1'b0;
      taken_in      <= 0;
      taken_out     <= 0;
    end else begin
      if (left_taken) begin
        left_seen <= 1'b1;
        left_last <= left_key;
        if (left_seen && left_key > left_last) left_ordered <= 1'b0;
      end
      if (right_taken) begin
        right_seen <= 1'b1;
        right_last <= right_key;
        if (right_seen && right_key > right_last) right_ordered <= 1'b0;
      end
      if (node_taken) begin
        node_seen <= 1'b1;
        node_last <= node_key;
      end
      if (left_pop && !left_real) left_ended <= 1'b1;
      if (right_pop && !right_real) right_ended <= 1'b1;
      if (node_pop && node_valid && !node_real) node_ended <= 1'b1;
      taken_in  <= taken_in + (left_taken ? 1 : 0) + (right_taken ? 1 : 0);
      taken_out <= taken_out + (node_taken ? 1 : 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Order
  // ---------------------------------------------------------------------------
  a_output_order :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear)
      node_taken && node_seen && left_ordered && right_ordered
      && !(left_taken && left_seen && left_key > left_last)
      && !(right_taken && right_seen && right_key > right_last) |-> node_key <= node_last);

  a_head_rule_left :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear)
      left_taken |-> right_valid && (!right_real || left_key >= right_key));

  a_head_rule_right :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear)
      right_pop |-> left_valid && (!left_real || (right_real && right_key > left_key)));

  a_left_end_final :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear) left_ended |-> !left_taken);

  a_right_end_final :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear) right_ended |-> !right_taken);

  a_node_end_final :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear) node_ended |-> !node_taken);

  // ---------------------------------------------------------------------------
  // Nothing lost or duplicated
  // ---------------------------------------------------------------------------
  a_pop_one_side :
  assert property (@(posedge clk) disable iff (!rst_n) !(left_pop && right_pop));

  a_left_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) left_pop |-> left_valid);

  a_right_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) right_pop |-> right_valid);

  a_node_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) node_pop |-> node_valid);

  generate
    if (REGISTERED != 0) begin : g_registered
      logic                       loaded_real;
      logic [CANDIDATE_WIDTH-1:0] loaded_candidate;
      logic                       held_real;
      logic [CANDIDATE_WIDTH-1:0] held_candidate;

      always @(posedge clk) begin
        loaded_real      <= left_pop ? left_real : right_real;
        loaded_candidate <= left_pop ? left_candidate : right_candidate;
        held_real        <= node_real;
        held_candidate   <= node_candidate;
      end

      a_conservation :
      assert property (@(posedge clk) disable iff (!rst_n || node_clear)
          taken_in == taken_out + ((node_valid && node_real) ? 1 : 0));

      a_no_overwrite :
      assert property (@(posedge clk) disable iff (!rst_n) node_valid && !node_pop |-> !input_pop);

      a_load_taken :
      assert property (@(posedge clk) disable iff (!rst_n)
          input_pop && !node_clear |=> node_valid && node_real == loaded_real
          && (!node_real || node_candidate == loaded_candidate));

      a_pop_leaves :
      assert property (@(posedge clk) disable iff (!rst_n)
          node_pop && !input_pop && !node_clear |=> !node_valid);

      a_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          node_valid && !node_pop && !node_clear |=> node_valid && node_real == held_real
          && node_candidate == held_candidate);
    end else begin : g_direct
      a_conservation :
      assert property (@(posedge clk) disable iff (!rst_n || node_clear) taken_in == taken_out);

      a_pass_through :
      assert property (@(posedge clk) disable iff (!rst_n)
          node_pop |-> input_pop && node_candidate == (left_pop ? left_candidate : right_candidate)
          && node_real == (left_pop ? left_real : right_real));
    end
  endgenerate

  c_node_tie :
  cover property (@(posedge clk) disable iff (!rst_n)
      left_taken && right_valid && right_real && left_key == right_key);

endmodule

bind fu_jet_seed fu_jet_seed_checker #(
    .REGIONS(REGIONS),
    .KEPT   (KEPT)
) u_checker (.*);

bind fu_jet_seed_node fu_jet_seed_node_checker #(
    .CANDIDATE_WIDTH(CANDIDATE_WIDTH),
    .KEY_WIDTH      (KEY_WIDTH),
    .REGISTERED     (REGISTERED)
) u_checker (.*);
