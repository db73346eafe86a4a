// =============================================================================
// fu_vtx_hist_checker.sv
// Bound assertions for the partial histogram
// =============================================================================

module fu_vtx_hist_checker (
    clk,
    rst_n,
    in_hist_object,
    in_hist_header,
    in_hist_pt,
    in_hist_quality,
    in_hist_word,
    in_hist_lane,
    in_fill_bank,
    csr_quality_min,
    csr_pt_min,
    csr_pt_cap,
    merge_read_enable,
    merge_read_word,
    merge_read_bank,
    hist_read_data,
    hist_saturate,
    rmw_read_h0,
    op_valid_h1,
    op_forward_h1,
    op_bank_h1,
    op_word_h1,
    write_h1,
    write_word_h1,
    bank_touched
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HIST_BINS = VTX_HIST_WORDS * VTX_LANES;
  localparam LAST_WORD = VTX_HIST_WORDS - 1;

  input logic clk;
  input logic rst_n;
  input logic in_hist_object;
  input logic in_hist_header;
  input logic [VTX_PT_WIDTH-1:0] in_hist_pt;
  input logic [VTX_QUALITY_WIDTH-1:0] in_hist_quality;
  input logic [VTX_HIST_ADDRESS_WIDTH-1:0] in_hist_word;
  input logic [VTX_LANE_WIDTH-1:0] in_hist_lane;
  input logic in_fill_bank;
  input logic [VTX_QUALITY_WIDTH-1:0] csr_quality_min;
  input logic [VTX_PT_WIDTH-1:0] csr_pt_min;
  input logic [VTX_PT_WIDTH-1:0] csr_pt_cap;
  input logic merge_read_enable;
  input logic [VTX_HIST_ADDRESS_WIDTH-1:0] merge_read_word;
  input logic merge_read_bank;
  input logic [VTX_HIST_WORD_WIDTH-1:0] hist_read_data;
  input logic [VTX_BANKS-1:0] hist_saturate;
  input logic rmw_read_h0;
  input logic op_valid_h1;
  input logic op_forward_h1;
  input logic op_bank_h1;
  input logic [VTX_HIST_ADDRESS_WIDTH-1:0] op_word_h1;
  input logic write_h1;
  input logic [VTX_HIST_WORD_WIDTH-1:0] write_word_h1;
  input logic [VTX_HIST_WORDS-1:0] bank_touched[0:VTX_BANKS-1];

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  wire [8:0] input_bin = 9'(in_hist_word) * 9'(VTX_LANES) + 9'(in_hist_lane);

  a_header_object_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_hist_object && in_hist_header));

  a_object_bin_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_hist_object |-> in_hist_lane < VTX_LANES && input_bin < VTX_BINS);

  a_merge_word_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_read_enable |-> merge_read_word < VTX_HIST_WORDS);

  // ---------------------------------------------------------------------------
  // Shadow histogram
  // ---------------------------------------------------------------------------
  // The shadow adds every selected track at H0 with the exact rule of the
  // datasheet and predicts the word and saturation flag that H1 must write.
  // A header clears its bank in the shadow at the same edge as the RTL.
  logic [VTX_PARTIAL_WIDTH-1:0] shadow_bin[0:VTX_BANKS-1][0:HIST_BINS-1];
  logic expect_valid_h1;
  logic expect_bank_h1;
  logic [VTX_HIST_ADDRESS_WIDTH-1:0] expect_word_h1;
  logic [VTX_HIST_WORD_WIDTH-1:0] expect_data_h1;
  logic expect_saturate_h1;
  logic [VTX_BANKS-1:0] expect_saturate;

  wire expect_select_h0 = in_hist_object && in_hist_quality >= csr_quality_min
                       && in_hist_pt >= csr_pt_min;
  wire [VTX_PT_WIDTH-1:0] expect_weight_h0 = ((in_hist_pt < csr_pt_cap) ? in_hist_pt
                                                                       : csr_pt_cap) >> 1;
  wire expect_cancel_h1 = expect_valid_h1 && in_hist_header && in_fill_bank == expect_bank_h1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < VTX_BANKS; bank++) begin
        for (int bin = 0; bin < HIST_BINS; bin++) begin
          shadow_bin[bank][bin] <= '0;
        end
      end
      expect_valid_h1    <= 1'b0;
      expect_bank_h1     <= 1'b0;
      expect_word_h1     <= '0;
      expect_data_h1     <= '0;
      expect_saturate_h1 <= 1'b0;
      expect_saturate    <= '0;
    end else begin
      expect_valid_h1 <= expect_select_h0;

      if (in_hist_header) begin
        for (int bin = 0; bin < HIST_BINS; bin++) begin
          shadow_bin[in_fill_bank][bin] <= '0;
        end
      end else if (expect_select_h0 && input_bin < HIST_BINS) begin
        int unsigned exact;
        logic [VTX_PARTIAL_WIDTH-1:0] updated;
        logic [VTX_HIST_WORD_WIDTH-1:0] word_after;
        exact = int'(shadow_bin[in_fill_bank][input_bin]) + int'(expect_weight_h0);
        updated = (exact > VTX_PARTIAL_MAXIMUM) ? VTX_PARTIAL_WIDTH'(VTX_PARTIAL_MAXIMUM)
                                                : VTX_PARTIAL_WIDTH'(exact);
        shadow_bin[in_fill_bank][input_bin] <= updated;
        for (int lane = 0; lane < VTX_LANES; lane++) begin
          word_after[lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH] =
              (lane == int'(in_hist_lane)) ? updated
              : shadow_bin[in_fill_bank][int'(in_hist_word)*VTX_LANES+lane];
        end
        expect_bank_h1     <= in_fill_bank;
        expect_word_h1     <= in_hist_word;
        expect_data_h1     <= word_after;
        expect_saturate_h1 <= exact > VTX_PARTIAL_MAXIMUM;
      end

      for (int bank = 0; bank < VTX_BANKS; bank++) begin
        if (in_hist_header && in_fill_bank == bank[0]) begin
          expect_saturate[bank] <= 1'b0;
        end else if (expect_valid_h1 && !expect_cancel_h1 && expect_bank_h1 == bank[0]
                     && expect_saturate_h1) begin
          expect_saturate[bank] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read-modify-write
  // ---------------------------------------------------------------------------
  // Every selected track is written exactly once unless a header of its own
  // bank cancels it, and the written word holds every earlier update of the
  // frame, so an update lost through forwarding shows as a data mismatch.
  a_write_when_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_h1 == (expect_valid_h1 && !expect_cancel_h1));

  a_write_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_h1 |-> op_bank_h1 == expect_bank_h1 && op_word_h1 == expect_word_h1);

  a_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) write_h1 |-> write_word_h1 == expect_data_h1)
  else
    $error(
        "fu_vtx_hist %m: bank %0d word %0d written %h, expected %h",
        op_bank_h1,
        op_word_h1,
        write_word_h1,
        expect_data_h1
    );

  a_saturate_flags :
  assert property (@(posedge clk) disable iff (!rst_n) hist_saturate == expect_saturate);

  // Previous-cycle copies for the checks one edge later
  logic                              write_q;
  logic                              write_bank_q;
  logic [VTX_HIST_ADDRESS_WIDTH-1:0] write_word_q;
  logic                              header_q;
  logic                              header_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q       <= 1'b0;
      write_bank_q  <= 1'b0;
      write_word_q  <= '0;
      header_q      <= 1'b0;
      header_bank_q <= 1'b0;
    end else begin
      write_q       <= write_h1;
      write_bank_q  <= op_bank_h1;
      write_word_q  <= op_word_h1;
      header_q      <= in_hist_header;
      header_bank_q <= in_fill_bank;
    end
  end

  a_touched_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_q |-> bank_touched[write_bank_q][write_word_q]);

  // ---------------------------------------------------------------------------
  // Header clear
  // ---------------------------------------------------------------------------
  a_clear_empties_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_q |-> bank_touched[header_bank_q] == '0 && !hist_saturate[header_bank_q]);

  a_clear_cancels_same_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_hist_header && op_valid_h1 && op_bank_h1 == in_fill_bank |-> !write_h1);

  a_clear_keeps_other_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_hist_header && op_valid_h1 && op_bank_h1 != in_fill_bank |-> write_h1);

  // ---------------------------------------------------------------------------
  // Bank ownership
  // ---------------------------------------------------------------------------
  // A merge is a run of reads from word 0 to word 51 in consecutive cycles.
  logic merge_open;
  logic merge_open_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_open      <= 1'b0;
      merge_open_bank <= 1'b0;
    end else if (merge_read_enable && merge_read_word == '0) begin
      merge_open      <= 1'b1;
      merge_open_bank <= merge_read_bank;
    end else if (!merge_read_enable || merge_read_word == LAST_WORD) begin
      merge_open <= 1'b0;
    end
  end

  wire merge_in_progress = merge_read_enable && (merge_open || merge_read_word == '0);
  wire merge_bank = merge_read_enable ? merge_read_bank : merge_open_bank;

  a_merge_not_fill_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_read_enable |-> merge_read_bank != in_fill_bank);

  a_merge_no_pending_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_read_enable |->
      !(expect_select_h0 && in_fill_bank == merge_read_bank)
      && !(expect_valid_h1 && expect_bank_h1 == merge_read_bank));

  a_read_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rmw_read_h0 && merge_read_enable && in_fill_bank == merge_read_bank));

  a_no_write_during_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_in_progress && write_h1 |-> op_bank_h1 != merge_bank);

  a_no_clear_during_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_in_progress && in_hist_header |-> in_fill_bank != merge_bank);

  // ---------------------------------------------------------------------------
  // Merge read data
  // ---------------------------------------------------------------------------
  logic                           expect_read_valid;
  logic [VTX_HIST_WORD_WIDTH-1:0] expect_read_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_read_valid <= 1'b0;
      expect_read_data  <= '0;
    end else begin
      expect_read_valid <= merge_read_enable && merge_read_word < VTX_HIST_WORDS;
      if (merge_read_enable && merge_read_word < VTX_HIST_WORDS) begin
        for (int lane = 0; lane < VTX_LANES; lane++) begin
          expect_read_data[lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH] <=
              shadow_bin[merge_read_bank][int'(merge_read_word)*VTX_LANES+lane];
        end
      end
    end
  end

  a_merge_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_read_valid |-> hist_read_data == expect_read_data)
  else $error("fu_vtx_hist %m: merge read %h, expected %h", hist_read_data, expect_read_data);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_forward_hit :
  cover property (@(posedge clk) disable iff (!rst_n) op_valid_h1 && op_forward_h1);

  c_forward_chain :
  cover property (@(posedge clk) disable iff (!rst_n)
      op_valid_h1 && op_forward_h1 ##1 op_valid_h1 && op_forward_h1);

  c_cancel_same_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_hist_header && op_valid_h1 && op_bank_h1 == in_fill_bank);

  c_land_other_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_hist_header && op_valid_h1 && op_bank_h1 != in_fill_bank);

  c_saturate :
  cover property (@(posedge clk) disable iff (!rst_n) write_h1 && expect_saturate_h1);

endmodule

bind fu_vtx_hist fu_vtx_hist_checker u_checker (.*);
