// =============================================================================
// fu_jet_out_checker.sv
// Bound assertions for the result frame
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_out_checker #(
    parameter REGIONS = `FU_JET_REGIONS
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             sums_done,
    // Only the event ID, flags and kept total reach the frame
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [       JET_DESC_WIDTH-1:0] sums_descriptor,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ JET_SEED_INDEX_WIDTH-1:0] sums_jet_count,
    input wire [         PT_BUS_WIDTH-1:0] sums_jet_pt,
    input wire [        ETA_BUS_WIDTH-1:0] sums_jet_eta,
    input wire [        PHI_BUS_WIDTH-1:0] sums_jet_phi,
    input wire [CONSTITUENT_BUS_WIDTH-1:0] sums_jet_constituents,
    input wire [       SEED_BUS_WIDTH-1:0] sums_jet_seed,
    input wire [         JET_PT_WIDTH-1:0] sums_met,
    input wire [        JET_PHI_WIDTH-1:0] sums_met_phi,
    input wire [         JET_PT_WIDTH-1:0] sums_scalar_sum,
    input wire [         JET_PT_WIDTH-1:0] sums_mht,
    input wire [        JET_PHI_WIDTH-1:0] sums_mht_phi,
    input wire [         JET_PT_WIDTH-1:0] sums_ht,
    input wire [       JET_WORD_WIDTH-1:0] jet_tdata,
    input wire                             jet_tvalid,
    input wire                             jet_tlast,
    input wire                             out_event_done,
    input wire [   JET_EVENT_ID_WIDTH-1:0] out_event_id,
    input wire [       JET_FLAG_WIDTH-1:0] out_event_flags,
    input wire [ JET_SEED_INDEX_WIDTH-1:0] out_event_jets,
    input wire [         JET_PT_WIDTH-1:0] out_event_met,
    input wire [        JET_PHI_WIDTH-1:0] out_event_met_phi,
    input wire [         JET_PT_WIDTH-1:0] out_event_ht
);

  localparam KEPT = `FU_JET_KEPT;

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PT_BUS_WIDTH = JET_SEEDS * JET_PT_WIDTH;
  localparam ETA_BUS_WIDTH = JET_SEEDS * JET_ETA_WIDTH;
  localparam PHI_BUS_WIDTH = JET_SEEDS * JET_PHI_WIDTH;
  localparam CONSTITUENT_BUS_WIDTH = JET_SEEDS * JET_CONSTITUENT_WIDTH;
  localparam SEED_BUS_WIDTH = JET_SEEDS * JET_SEED_INDEX_WIDTH;
  localparam LAST_DELAY = JET_LATENCY - JET_SUMS_DONE_OFFSET;
  localparam FIXED_WORDS = 3;
  localparam MAXIMUM_WORDS = FIXED_WORDS + JET_SEEDS;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // An asynchronous reset that is low from the start of a simulation has no
  // falling edge, so the registers take it at the first clock edge. The check
  // starts one edge later.
  reg reset_at_last_edge;

  initial reset_at_last_edge = 1'b0;

  always @(posedge clk) begin
    reset_at_last_edge <= !rst_n;
  end

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_at_last_edge |-> !jet_tvalid && !jet_tlast && !out_event_done);

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  reg     valid_before;
  reg     last_before;
  integer frame_words;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_before <= 1'b0;
      last_before  <= 1'b0;
      frame_words  <= 0;
    end else begin
      valid_before <= jet_tvalid;
      last_before  <= jet_tlast;
      if (jet_tvalid) begin
        frame_words <= jet_tlast ? 0 : frame_words + 1;
      end
    end
  end

  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_tvalid && (!valid_before || last_before) |-> jet_tdata[JET_HEADER_BIT]);

  a_header_only_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_tvalid && valid_before && !last_before |-> !jet_tdata[JET_HEADER_BIT]);

  a_last_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) jet_tlast |-> jet_tvalid);

  a_valid_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) valid_before && !last_before |-> jet_tvalid);

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_tlast |-> frame_words + 1 >= FIXED_WORDS && frame_words + 1 <= MAXIMUM_WORDS
                    && frame_words + 1 == FIXED_WORDS + int'(sums_jet_count));

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  integer sums_age;
  reg     sums_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_age  <= 0;
      sums_seen <= 1'b0;
    end else begin
      sums_age <= sums_done ? 1 : sums_age + 1;
      if (sums_done) begin
        sums_seen <= 1'b1;
      end
    end
  end

  wire    [31:0] first_age = LAST_DELAY - FIXED_WORDS + 1 - int'(sums_jet_count);
  wire           frame_cycle = sums_seen && sums_age >= int'(first_age) && sums_age <= LAST_DELAY;
  integer        word_index;

  always @(*) begin
    word_index = sums_age - int'(first_age);
  end

  a_last_offset :
  assert property (@(posedge clk) disable iff (!rst_n) jet_tlast == (sums_seen && sums_age == LAST_DELAY));

  a_valid_only_after_sums :
  assert property (@(posedge clk) disable iff (!rst_n) jet_tvalid == frame_cycle);

  a_event_done :
  assert property (@(posedge clk) disable iff (!rst_n) out_event_done == jet_tlast);

  // A frame leaves before the next sums_done.
  a_sums_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) sums_done && sums_seen |-> sums_age > LAST_DELAY);

  // The sums results are read from sums_done to the last word and must hold
  // for that long.
  a_sums_hold_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_seen && !sums_done && sums_age <= LAST_DELAY |-> $stable(
      sums_descriptor
  ) && $stable(
      sums_jet_count
  ) && $stable(
      sums_jet_pt
  ) && $stable(
      sums_jet_eta
  ) && $stable(
      sums_jet_phi
  ) && $stable(
      sums_jet_constituents
  ) && $stable(
      sums_jet_seed
  ) && $stable(
      sums_met
  ) && $stable(
      sums_met_phi
  ) && $stable(
      sums_scalar_sum
  ) && $stable(
      sums_mht
  ) && $stable(
      sums_mht_phi
  ) && $stable(
      sums_ht
  ));

  // ---------------------------------------------------------------------------
  // Words
  // ---------------------------------------------------------------------------
  function automatic [JET_WORD_WIDTH-1:0] expected_word(input integer index);
    reg [JET_WORD_WIDTH-1:0] word;
    integer slot;
    word = '0;
    if (index == 0) begin
      word[JET_HEADER_BIT] = 1'b1;
      word[JET_OUT_KEPT_LSB+:JET_KEPT_TOTAL_WIDTH] = sums_descriptor[JET_DESC_KEPT_LSB+:JET_KEPT_TOTAL_WIDTH];
      word[JET_OUT_FLAGS_LSB+:JET_FLAG_WIDTH] = sums_descriptor[JET_DESC_FLAGS_LSB+:JET_FLAG_WIDTH];
      word[JET_OUT_JETS_LSB+:JET_SEED_INDEX_WIDTH] = sums_jet_count;
      word[JET_OUT_ID_LSB+:JET_EVENT_ID_WIDTH] = sums_descriptor[JET_DESC_ID_LSB+:JET_EVENT_ID_WIDTH];
    end else if (index == 1) begin
      word[JET_OUT_MAGNITUDE_LSB+:JET_PT_WIDTH] = sums_met;
      word[JET_OUT_ANGLE_LSB+:JET_PHI_WIDTH] = sums_met_phi;
      word[JET_OUT_SCALAR_LSB+:JET_PT_WIDTH] = sums_scalar_sum;
    end else if (index == 2) begin
      word[JET_OUT_MAGNITUDE_LSB+:JET_PT_WIDTH] = sums_mht;
      word[JET_OUT_ANGLE_LSB+:JET_PHI_WIDTH] = sums_mht_phi;
      word[JET_OUT_SCALAR_LSB+:JET_PT_WIDTH] = sums_ht;
    end else begin
      slot = index - FIXED_WORDS;
      word[JET_OUT_PT_LSB+:JET_PT_WIDTH] = sums_jet_pt[slot*JET_PT_WIDTH+:JET_PT_WIDTH];
      word[JET_OUT_ETA_LSB+:JET_ETA_WIDTH] = sums_jet_eta[slot*JET_ETA_WIDTH+:JET_ETA_WIDTH];
      word[JET_OUT_PHI_LSB+:JET_PHI_WIDTH] = sums_jet_phi[slot*JET_PHI_WIDTH+:JET_PHI_WIDTH];
      word[JET_OUT_CONSTITUENTS_LSB+:JET_CONSTITUENT_WIDTH] =
          sums_jet_constituents[slot*JET_CONSTITUENT_WIDTH+:JET_CONSTITUENT_WIDTH];
      word[JET_OUT_SEED_LSB+:JET_SEED_INDEX_WIDTH] = sums_jet_seed[slot*JET_SEED_INDEX_WIDTH+:JET_SEED_INDEX_WIDTH];
    end
    expected_word = word;
  endfunction

  a_frame_word :
  assert property (@(posedge clk) disable iff (!rst_n) frame_cycle |-> jet_tdata == expected_word(
      word_index
  ))
  else
    $error(
        "fu_jet_out %m: word %0d is %h, expected %h",
        word_index,
        jet_tdata,
        expected_word(
            word_index
        )
    );

  a_idle_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !jet_tvalid |-> jet_tdata == '0);

  a_event_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_event_done |-> out_event_id == sums_descriptor[JET_DESC_ID_LSB+:JET_EVENT_ID_WIDTH]
                         && out_event_flags == sums_descriptor[JET_DESC_FLAGS_LSB+:JET_FLAG_WIDTH]
                         && out_event_jets == sums_jet_count && out_event_met == sums_met
                         && out_event_met_phi == sums_met_phi && out_event_ht == sums_ht);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_shortest_frame :
  cover property (@(posedge clk) disable iff (!rst_n) jet_tlast && frame_words == FIXED_WORDS - 1);

  c_longest_frame :
  cover property (@(posedge clk) disable iff (!rst_n) jet_tlast && frame_words == MAXIMUM_WORDS - 1);

endmodule

bind fu_jet_out fu_jet_out_checker #(.REGIONS(REGIONS)) u_checker (.*);
