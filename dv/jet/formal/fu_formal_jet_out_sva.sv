// =============================================================================
// fu_formal_jet_out_sva.sv
// Result frame proof as concurrent assertions
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_formal_jet_out_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        sums_done,
    input wire [ 3:0] sums_jet_count,
    input wire [63:0] jet_tdata,
    input wire        jet_tvalid,
    input wire        jet_tlast,
    input wire        out_event_done
);

  // The field file needs the sizes, which no result word field depends on
  localparam REGIONS = `FU_JET_REGIONS;
  localparam KEPT = `FU_JET_KEPT;

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AGE_WIDTH = 7;
  localparam [AGE_WIDTH-1:0] AGE_LIMIT = {AGE_WIDTH{1'b1}};
  localparam [AGE_WIDTH-1:0] AGE_ONE = 1;
  localparam [AGE_WIDTH-1:0] SPACING = JET_EVENT_INTERVAL;
  localparam LAST_DELAY = JET_LATENCY - JET_SUMS_DONE_OFFSET;
  localparam [AGE_WIDTH-1:0] LAST_AGE = AGE_WIDTH'(LAST_DELAY);
  localparam [AGE_WIDTH-1:0] FIXED_WORDS = 3;
  localparam [3:0] JETS_LIMIT = JET_SEEDS;

  // ---------------------------------------------------------------------------
  // Expected frame
  // ---------------------------------------------------------------------------
  logic [AGE_WIDTH-1:0] done_age;
  logic done_seen;
  logic live_q;
  logic valid_q;
  logic last_q;
  logic [AGE_WIDTH-1:0] word_count;
  logic [3:0] jet_count_q;

  wire [AGE_WIDTH-1:0] frame_words = FIXED_WORDS + AGE_WIDTH'(sums_jet_count);
  wire [AGE_WIDTH-1:0] header_age = LAST_AGE + AGE_ONE - frame_words;
  wire expected_valid = done_seen && done_age >= header_age && done_age <= LAST_AGE;
  wire expected_header = done_seen && done_age == header_age;
  wire header_bit = jet_tdata[JET_HEADER_BIT];
  wire [3:0] header_jets = jet_tdata[JET_OUT_JETS_LSB+:4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_age   <= AGE_LIMIT;
      done_seen  <= 1'b0;
      live_q     <= 1'b0;
      valid_q    <= 1'b0;
      last_q     <= 1'b0;
      word_count <= '0;
    end else begin
      if (sums_done) begin
        done_age  <= AGE_ONE;
        done_seen <= 1'b1;
      end else if (done_age != AGE_LIMIT) begin
        done_age <= done_age + AGE_ONE;
      end
      live_q  <= 1'b1;
      valid_q <= jet_tvalid;
      last_q  <= jet_tlast;
      if (jet_tvalid) begin
        word_count <= jet_tlast ? '0 : word_count + AGE_ONE;
      end
    end
  end

  always_ff @(posedge clk) begin
    jet_count_q <= sums_jet_count;
  end

  // ---------------------------------------------------------------------------
  // Results of fu_jet_sums
  // ---------------------------------------------------------------------------
  a_done_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) sums_done |-> done_age >= SPACING);

  a_jet_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) sums_done |-> sums_jet_count <= JETS_LIMIT);

  a_jet_count_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q && !sums_done && done_seen && done_age <= LAST_AGE |-> sums_jet_count == jet_count_q);

  // ---------------------------------------------------------------------------
  // Frame
  // ---------------------------------------------------------------------------
  a_last_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) sums_done |-> ##LAST_DELAY jet_tlast);

  a_valid_window :
  assert property (@(posedge clk) disable iff (!rst_n) jet_tvalid == expected_valid);

  a_last_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_tlast |-> done_seen && done_age == LAST_AGE);

  a_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) jet_tlast |-> jet_tvalid);

  a_done_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_event_done == jet_tlast);

  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) jet_tvalid && !jet_tlast |=> jet_tvalid);

  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_tvalid && (!valid_q || last_q) |-> header_bit && expected_header);

  a_header_only_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_tvalid && valid_q && !last_q |-> !header_bit);

  a_header_jets :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_tvalid && header_bit |-> header_jets == sums_jet_count);

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_tlast |-> word_count + AGE_ONE == frame_words);

  a_no_frame_without_done :
  assert property (@(posedge clk) disable iff (!rst_n) jet_tvalid |-> done_seen);

endmodule

bind fu_jet_out fu_formal_jet_out_sva u_formal_out_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .sums_done     (sums_done),
    .sums_jet_count(sums_jet_count),
    .jet_tdata     (jet_tdata),
    .jet_tvalid    (jet_tvalid),
    .jet_tlast     (jet_tlast),
    .out_event_done(out_event_done)
);
