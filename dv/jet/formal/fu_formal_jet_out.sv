// =============================================================================
// fu_formal_jet_out.sv
// Formal harness for the result frame schedule
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_formal_jet_out #(
    parameter REGIONS = 2
) (
    input wire                                       clk,
    input wire                                       rst_n,
    input wire                                       sums_done,
    input wire [                 JET_DESC_WIDTH-1:0] sums_descriptor,
    input wire [           JET_SEED_INDEX_WIDTH-1:0] sums_jet_count,
    input wire [         JET_SEEDS*JET_PT_WIDTH-1:0] sums_jet_pt,
    input wire [        JET_SEEDS*JET_ETA_WIDTH-1:0] sums_jet_eta,
    input wire [        JET_SEEDS*JET_PHI_WIDTH-1:0] sums_jet_phi,
    input wire [JET_SEEDS*JET_CONSTITUENT_WIDTH-1:0] sums_jet_constituents,
    input wire [ JET_SEEDS*JET_SEED_INDEX_WIDTH-1:0] sums_jet_seed,
    input wire [                   JET_PT_WIDTH-1:0] sums_met,
    input wire [                  JET_PHI_WIDTH-1:0] sums_met_phi,
    input wire [                   JET_PT_WIDTH-1:0] sums_scalar_sum,
    input wire [                   JET_PT_WIDTH-1:0] sums_mht,
    input wire [                  JET_PHI_WIDTH-1:0] sums_mht_phi,
    input wire [                   JET_PT_WIDTH-1:0] sums_ht
);

  localparam KEPT = `FU_JET_KEPT;

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AGE_WIDTH = 7;
  localparam [AGE_WIDTH-1:0] AGE_LIMIT = {AGE_WIDTH{1'b1}};
  localparam [AGE_WIDTH-1:0] AGE_ONE = 1;
  localparam [AGE_WIDTH-1:0] SPACING = JET_EVENT_INTERVAL;
  localparam [AGE_WIDTH-1:0] LAST_AGE = JET_LATENCY - JET_SUMS_DONE_OFFSET;
  localparam [AGE_WIDTH-1:0] FIXED_WORDS = 3;
  localparam [JET_SEED_INDEX_WIDTH-1:0] JETS_LIMIT = JET_SEEDS;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire [      JET_WORD_WIDTH-1:0] jet_tdata;
  wire                            jet_tvalid;
  wire                            jet_tlast;
  wire                            out_event_done;
  wire [  JET_EVENT_ID_WIDTH-1:0] out_event_id;
  wire [      JET_FLAG_WIDTH-1:0] out_event_flags;
  wire [JET_SEED_INDEX_WIDTH-1:0] out_event_jets;
  wire [        JET_PT_WIDTH-1:0] out_event_met;
  wire [       JET_PHI_WIDTH-1:0] out_event_met_phi;
  wire [        JET_PT_WIDTH-1:0] out_event_ht;

  fu_jet_out #(
      .REGIONS(REGIONS)
  ) u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sums_done            (sums_done),
      .sums_descriptor      (sums_descriptor),
      .sums_jet_count       (sums_jet_count),
      .sums_jet_pt          (sums_jet_pt),
      .sums_jet_eta         (sums_jet_eta),
      .sums_jet_phi         (sums_jet_phi),
      .sums_jet_constituents(sums_jet_constituents),
      .sums_jet_seed        (sums_jet_seed),
      .sums_met             (sums_met),
      .sums_met_phi         (sums_met_phi),
      .sums_scalar_sum      (sums_scalar_sum),
      .sums_mht             (sums_mht),
      .sums_mht_phi         (sums_mht_phi),
      .sums_ht              (sums_ht),
      .jet_tdata            (jet_tdata),
      .jet_tvalid           (jet_tvalid),
      .jet_tlast            (jet_tlast),
      .out_event_done       (out_event_done),
      .out_event_id         (out_event_id),
      .out_event_flags      (out_event_flags),
      .out_event_jets       (out_event_jets),
      .out_event_met        (out_event_met),
      .out_event_met_phi    (out_event_met_phi),
      .out_event_ht         (out_event_ht)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Results of fu_jet_sums
  // ---------------------------------------------------------------------------
  // sums_done comes at least 63 cycles after the one before, and the jet
  // count is at most 10 in its cycle and holds from there through the last
  // word of the frame. The count is free at any other time. The first
  // sums_done after reset may come in any cycle.
  reg [           AGE_WIDTH-1:0] done_age;
  reg                            done_seen;
  reg [JET_SEED_INDEX_WIDTH-1:0] jet_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_age  <= AGE_LIMIT;
      done_seen <= 1'b0;
    end else begin
      if (sums_done) begin
        done_age  <= AGE_ONE;
        done_seen <= 1'b1;
      end else if (done_age != AGE_LIMIT) begin
        done_age <= done_age + AGE_ONE;
      end
    end
  end

  always @(posedge clk) begin
    jet_count_q <= sums_jet_count;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (!first_cycle && rst_n) begin
      assume (!sums_done || done_age >= SPACING);
      assume (!sums_done || sums_jet_count <= JETS_LIMIT);
      if (!sums_done && done_seen && done_age <= LAST_AGE) begin
        assume (sums_jet_count == jet_count_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected frame
  // ---------------------------------------------------------------------------
  // The last word leaves LAST_AGE cycles after sums_done, and the frame of
  // 3 + J words ends there.
  wire [AGE_WIDTH-1:0] frame_words = FIXED_WORDS + {{AGE_WIDTH - JET_SEED_INDEX_WIDTH{1'b0}},
      sums_jet_count};
  wire [AGE_WIDTH-1:0] header_age = LAST_AGE + AGE_ONE - frame_words;
  wire expected_valid = done_seen && done_age >= header_age && done_age <= LAST_AGE;
  wire expected_header = done_seen && done_age == header_age;
  wire expected_last = done_seen && done_age == LAST_AGE;

  // Words since the header, for the frame length
  reg valid_q;
  reg last_q;
  reg [AGE_WIDTH-1:0] word_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= 1'b0;
      last_q     <= 1'b0;
      word_count <= {AGE_WIDTH{1'b0}};
    end else begin
      valid_q <= jet_tvalid;
      last_q  <= jet_tlast;
      if (jet_tvalid) begin
        word_count <= jet_tlast ? {AGE_WIDTH{1'b0}} : word_count + AGE_ONE;
      end
    end
  end

  wire header_bit = jet_tdata[JET_HEADER_BIT];
  wire [JET_SEED_INDEX_WIDTH-1:0] header_jets = jet_tdata[JET_OUT_JETS_LSB+:JET_SEED_INDEX_WIDTH];

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!first_cycle && rst_n) begin
      a_valid_window : assert (jet_tvalid == expected_valid);
      a_last_cycle : assert (jet_tlast == expected_last);
      a_last_valid : assert (!jet_tlast || jet_tvalid);
      a_done_with_last : assert (out_event_done == jet_tlast);
      a_contiguous : assert (!(valid_q && !last_q) || jet_tvalid);
      a_header_first :
      assert (!(jet_tvalid && (!valid_q || last_q)) || (header_bit && expected_header));
      a_header_only_first : assert (!(jet_tvalid && valid_q && !last_q) || !header_bit);
      a_header_jets : assert (!(jet_tvalid && header_bit) || header_jets == sums_jet_count);
      a_frame_length : assert (!jet_tlast || word_count + AGE_ONE == frame_words);
      a_no_frame_without_done : assert (done_seen || !jet_tvalid);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  reg second_frame;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_frame <= 1'b0;
    end else if (jet_tlast) begin
      second_frame <= 1'b1;
    end
  end

  always @(*) begin
    if (!first_cycle && rst_n) begin
      c_empty_frame : cover (jet_tlast && sums_jet_count == 0);
      c_full_frame : cover (jet_tlast && sums_jet_count == JETS_LIMIT);
      c_second_frame : cover (jet_tlast && second_frame && sums_jet_count == 4'd5);
    end
  end

endmodule
