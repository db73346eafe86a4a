// =============================================================================
// fu_jet_top_checker.sv
// Bound port assertions of the jet engine top level
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_top_checker #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [REGIONS*JET_WORD_WIDTH-1:0] region_tdata,
    input wire [               REGIONS-1:0] region_tvalid,
    input wire [               REGIONS-1:0] region_tlast,
    input wire [               REGIONS-1:0] region_tready,
    input wire [        JET_WORD_WIDTH-1:0] jet_tdata,
    input wire                              jet_tvalid,
    input wire                              jet_tlast,
    input wire [ JET_APB_ADDRESS_WIDTH-1:0] apb_paddr,
    input wire                              apb_psel,
    input wire                              apb_penable,
    input wire                              apb_pwrite,
    // Only the IRQ_ENABLE byte is followed
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                      31:0] apb_pwdata,
    input wire [                       3:0] apb_pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                              apb_pready,
    input wire                              apb_pslverr,
    input wire                              irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  `include "fu_jet_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HISTORY = 256;
  localparam HISTORY_WIDTH = 8;
  localparam FRAME_WORDS_WIDTH = 4;
  localparam SUMS_WORDS = 2;
  localparam HEADER_DELAY_BASE = JET_LATENCY - 2;
  localparam SPACING_WIDTH = 7;

  // ---------------------------------------------------------------------------
  // Reset view
  // ---------------------------------------------------------------------------
  // The datasheet's synchronizer passes both edges of rst_n through two
  // stages without reset, so the logic of each cycle sees rst_n as sampled at
  // the edge two before. It runs through edge A + 1, shows its reset values
  // from cycle A + 2, and works again from edge R + 2.
  reg [1:0] release_history;

  always @(posedge clk) begin
    release_history <= {release_history[0], rst_n};
  end

  // Out of reset in the cycle that the sampling edge ends, and in the next
  wire logic_active = release_history[1];
  wire next_active = release_history[0];

  // The stages and the block's flops hold power-on values until two edges
  // have sampled rst_n low, so every check starts at edge 2.
  reg [1:0] power_on_edges;

  initial power_on_edges = 2'd0;

  always @(posedge clk) begin
    if (power_on_edges != 2'd3) power_on_edges <= power_on_edges + 1'b1;
  end

  wire settled = power_on_edges >= 2'd2;

  a_power_on_reset :
  assert property (@(posedge clk) power_on_edges == 2'd2 |-> release_history == 2'b00);

  a_ready_follows_reset :
  assert property (@(posedge clk) settled |-> region_tready == {REGIONS{logic_active}});

  a_no_result_in_reset :
  assert property (@(posedge clk) settled && !logic_active |-> !jet_tvalid && !jet_tlast);

  a_no_apb_ready_in_reset :
  assert property (@(posedge clk) settled && !logic_active |-> !apb_pready);

  a_no_irq_in_reset :
  assert property (@(posedge clk) settled && !logic_active |-> !irq);

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // A transfer is sampled in the first access cycle in which the logic is
  // out of reset and completes in the next, so pready is high exactly in
  // the access cycle after the sampled one, unless the logic is in reset by
  // then.
  wire apb_access = apb_psel && apb_penable;
  reg  apb_sampled;

  always @(posedge clk) begin
    apb_sampled <= apb_access && !apb_pready && logic_active;
  end

  a_apb_one_wait_state :
  assert property (@(posedge clk) settled && apb_access |-> apb_pready == (apb_sampled && logic_active));

  a_apb_error_with_ready :
  assert property (@(posedge clk) settled && apb_access && apb_pslverr |-> apb_pready);

  // IRQ_ENABLE as written through the port, which is all that irq can be
  // checked against here. A write takes effect with the edge ending its
  // sampled cycle, one cycle before pready shows it, so the completing
  // write's data already counts in its completion cycle.
  reg [JET_FLAG_WIDTH-1:0] irq_enable_written;
  wire                      irq_enable_write = apb_access && apb_pready && apb_pwrite && !apb_pslverr
                                               && apb_paddr == JET_ADDR_IRQ_ENABLE && apb_pstrb[0];
  wire [JET_FLAG_WIDTH-1:0] irq_enable_now = irq_enable_write ? apb_pwdata[JET_FLAG_WIDTH-1:0] : irq_enable_written;

  always @(posedge clk) begin
    if (!logic_active || !next_active) begin
      irq_enable_written <= '0;
    end else begin
      irq_enable_written <= irq_enable_now;
    end
  end

  a_irq_needs_enable :
  assert property (@(posedge clk) settled && irq |-> irq_enable_now != '0);

  // ---------------------------------------------------------------------------
  // Last word of every region frame, by cycle
  // ---------------------------------------------------------------------------
  // Each slot holds, per region, whether a word with tlast was taken in that
  // cycle and the event ID of its frame.
  reg  [     HISTORY_WIDTH-1:0] cycle_count;
  reg  [           REGIONS-1:0] open_known;
  reg  [JET_EVENT_ID_WIDTH-1:0] open_id                                      [0:REGIONS-1];
  reg  [           REGIONS-1:0] last_seen                                    [0:HISTORY-1];
  reg  [JET_EVENT_ID_WIDTH-1:0] last_id                                      [0:HISTORY-1] [0:REGIONS-1];
  wire [           REGIONS-1:0] region_taken = region_tvalid & region_tready;

  always @(posedge clk) begin
    if (!next_active) begin
      cycle_count <= '0;
      open_known  <= '0;
    end else begin
      cycle_count <= cycle_count + 1'b1;
      for (int region = 0; region < REGIONS; region++) begin
        if (region_taken[region] && region_tdata[region*JET_WORD_WIDTH+JET_HEADER_BIT]) begin
          open_known[region] <= 1'b1;
          open_id[region]    <= region_tdata[region*JET_WORD_WIDTH+:JET_EVENT_ID_WIDTH];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int region = 0; region < REGIONS; region++) begin
      if (region_tdata[region*JET_WORD_WIDTH+JET_HEADER_BIT]) begin
        last_seen[cycle_count][region] <= region_taken[region] && region_tlast[region];
        last_id[cycle_count][region]   <= region_tdata[region*JET_WORD_WIDTH+:JET_EVENT_ID_WIDTH];
      end else begin
        last_seen[cycle_count][region] <= region_taken[region] && region_tlast[region] && open_known[region];
        last_id[cycle_count][region]   <= open_id[region];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result frame
  // ---------------------------------------------------------------------------
  wire                             header_word = jet_tdata[JET_HEADER_BIT];
  wire [       JET_FLAG_WIDTH-1:0] header_flags = jet_tdata[JET_OUT_FLAGS_LSB+:JET_FLAG_WIDTH];
  wire [    FRAME_WORDS_WIDTH-1:0] header_jets = jet_tdata[JET_OUT_JETS_LSB+:FRAME_WORDS_WIDTH];
  wire [ JET_KEPT_TOTAL_WIDTH-1:0] header_kept = jet_tdata[JET_OUT_KEPT_LSB+:JET_KEPT_TOTAL_WIDTH];
  wire [   JET_EVENT_ID_WIDTH-1:0] header_id = jet_tdata[JET_OUT_ID_LSB+:JET_EVENT_ID_WIDTH];

  wire [         JET_PT_WIDTH-1:0] jet_pt = jet_tdata[JET_OUT_PT_LSB+:JET_PT_WIDTH];
  wire [        JET_PHI_WIDTH-1:0] jet_phi = jet_tdata[JET_OUT_PHI_LSB+:JET_PHI_WIDTH];
  wire [JET_CONSTITUENT_WIDTH-1:0] jet_constituents = jet_tdata[JET_OUT_CONSTITUENTS_LSB+:JET_CONSTITUENT_WIDTH];
  wire [ JET_SEED_INDEX_WIDTH-1:0] jet_seed = jet_tdata[JET_OUT_SEED_LSB+:JET_SEED_INDEX_WIDTH];
  wire [        JET_PHI_WIDTH-1:0] sums_angle = jet_tdata[JET_OUT_ANGLE_LSB+:JET_PHI_WIDTH];

  reg                              in_frame;
  reg  [    FRAME_WORDS_WIDTH-1:0] word_index;
  reg  [    FRAME_WORDS_WIDTH-1:0] frame_jets;
  reg  [ JET_KEPT_TOTAL_WIDTH-1:0] frame_kept;
  reg  [         JET_PT_WIDTH-1:0] previous_pt;
  reg  [ JET_SEED_INDEX_WIDTH-1:0] previous_seed;
  reg  [            JET_SEEDS-1:0] seeds_used;
  reg  [                      9:0] constituent_total;
  reg  [        SPACING_WIDTH-1:0] since_last;

  wire [    FRAME_WORDS_WIDTH-1:0] index_now = in_frame ? word_index : '0;
  wire [    FRAME_WORDS_WIDTH-1:0] jets_now = in_frame ? frame_jets : header_jets;
  wire                             jet_word = jet_tvalid && in_frame && word_index > SUMS_WORDS;
  wire                             first_jet = word_index == SUMS_WORDS + 1;

  always @(posedge clk) begin
    if (!next_active) begin
      in_frame          <= 1'b0;
      word_index        <= '0;
      frame_jets        <= '0;
      frame_kept        <= '0;
      previous_pt       <= '0;
      previous_seed     <= '0;
      seeds_used        <= '0;
      constituent_total <= '0;
      since_last        <= {SPACING_WIDTH{1'b1}};
    end else begin
      if (jet_tvalid) begin
        in_frame   <= !jet_tlast;
        word_index <= index_now + 1'b1;
        if (!in_frame) begin
          frame_jets        <= header_jets;
          frame_kept        <= header_kept;
          seeds_used        <= '0;
          constituent_total <= '0;
        end
        if (jet_word) begin
          previous_pt          <= jet_pt;
          previous_seed        <= jet_seed;
          seeds_used[jet_seed] <= 1'b1;
          constituent_total    <= constituent_total + 10'(jet_constituents);
        end
      end
      if (jet_tvalid && jet_tlast) begin
        since_last <= '0;
      end else if (since_last != {SPACING_WIDTH{1'b1}}) begin
        since_last <= since_last + 1'b1;
      end
    end
  end

  a_header_first :
  assert property (@(posedge clk) settled && jet_tvalid && !in_frame |-> header_word);

  a_header_only_first :
  assert property (@(posedge clk) settled && jet_tvalid && in_frame |-> !header_word);

  a_contiguous_valid :
  assert property (@(posedge clk) settled && in_frame |-> jet_tvalid);

  a_last_after_jets :
  assert property (@(posedge clk) settled && jet_tvalid |-> jet_tlast == (index_now == jets_now + SUMS_WORDS));

  a_tlast_with_valid :
  assert property (@(posedge clk) settled && jet_tlast |-> jet_tvalid);

  a_frame_spacing :
  assert property (@(posedge clk) settled && jet_tvalid && jet_tlast |-> since_last >= JET_EVENT_INTERVAL - 1);

  // ---------------------------------------------------------------------------
  // Result word fields
  // ---------------------------------------------------------------------------
  a_header_fields :
  assert property (@(posedge clk)
      settled && jet_tvalid && !in_frame |-> jet_tdata[62:JET_OUT_KEPT_LSB+JET_KEPT_TOTAL_WIDTH] == '0
                                  && header_jets <= JET_SEEDS
                                  && header_kept <= JET_CANDIDATES
                                  && JET_KEPT_TOTAL_WIDTH'(header_jets) <= header_kept)
  else $error("a_header_fields: header word %h", jet_tdata);

  // SEED_LIMIT needs a 49th kept candidate
  a_seed_limit_needs_candidates :
  assert property (@(posedge clk)
      settled && jet_tvalid && !in_frame && header_flags[JET_FLAG_SEED_LIMIT] |-> header_kept > JET_SEED_EXAMINE)
  else $error("a_seed_limit_needs_candidates: header word %h", jet_tdata);

  a_sums_fields :
  assert property (@(posedge clk)
      settled && jet_tvalid && in_frame && word_index <= SUMS_WORDS
      |-> jet_tdata[63:JET_OUT_SCALAR_LSB+JET_PT_WIDTH] == '0
          && jet_tdata[JET_OUT_SCALAR_LSB-1:JET_OUT_ANGLE_LSB+JET_PHI_WIDTH] == '0
          && sums_angle < JET_PHI_STEPS)
  else $error("a_sums_fields: sums word %h", jet_tdata);

  a_jet_fields :
  assert property (@(posedge clk)
      settled && jet_word |-> jet_tdata[63:JET_OUT_SEED_LSB+JET_SEED_INDEX_WIDTH] == '0
                   && jet_phi < JET_PHI_STEPS
                   && jet_constituents != '0
                   && jet_seed < frame_jets
                   && !seeds_used[jet_seed])
  else $error("a_jet_fields: jet word %h", jet_tdata);

  // Descending jet pT, equal pT in seed order
  a_jet_order :
  assert property (@(posedge clk)
      settled && jet_word && !first_jet |-> jet_pt < previous_pt || (jet_pt == previous_pt && jet_seed > previous_seed))
  else $error("a_jet_order: jet word %h", jet_tdata);

  a_constituents_kept :
  assert property (@(posedge clk) settled && jet_word |-> constituent_total + 10'(jet_constituents) <= 10'(frame_kept))
  else $error("a_constituents_kept: jet word %h", jet_tdata);

  // ---------------------------------------------------------------------------
  // Fixed latency
  // ---------------------------------------------------------------------------
  // The last word leaves in C + L and the header in C + L - 2 - J, where C
  // is the cycle of the last word that completed the event's set of frames,
  // so a region word with tlast of a frame with the header's event ID was
  // taken in C. The checker of the simulation log checks the exact C.
  wire [HISTORY_WIDTH-1:0] close_slot = cycle_count - HISTORY_WIDTH'(HEADER_DELAY_BASE) + HISTORY_WIDTH'(header_jets);
  reg                      close_found;

  always @(*) begin
    close_found = 1'b0;
    for (int region = 0; region < REGIONS; region++) begin
      if (last_seen[close_slot][region] && last_id[close_slot][region] == header_id) close_found = 1'b1;
    end
  end

  a_latency_from_last_input_word :
  assert property (@(posedge clk) settled && jet_tvalid && !in_frame |-> close_found)
  else $error("a_latency_from_last_input_word: header word %h", jet_tdata);

endmodule

bind fu_jet_top fu_jet_top_checker #(
    .REGIONS(REGIONS),
    .KEPT   (KEPT)
) u_top_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .region_tdata (region_tdata),
    .region_tvalid(region_tvalid),
    .region_tlast (region_tlast),
    .region_tready(region_tready),
    .jet_tdata    (jet_tdata),
    .jet_tvalid   (jet_tvalid),
    .jet_tlast    (jet_tlast),
    .apb_paddr    (apb_paddr),
    .apb_psel     (apb_psel),
    .apb_penable  (apb_penable),
    .apb_pwrite   (apb_pwrite),
    .apb_pwdata   (apb_pwdata),
    .apb_pstrb    (apb_pstrb),
    .apb_pready   (apb_pready),
    .apb_pslverr  (apb_pslverr),
    .irq          (irq)
);
