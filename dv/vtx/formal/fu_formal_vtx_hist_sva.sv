// =============================================================================
// fu_formal_vtx_hist_sva.sv
// Partial histogram proof as concurrent assertions
// =============================================================================

module fu_formal_vtx_hist_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        in_hist_object,
    input wire        in_hist_header,
    input wire [15:0] in_hist_pt,
    input wire [ 3:0] in_hist_quality,
    input wire [ 5:0] in_hist_word,
    input wire [ 2:0] in_hist_lane,
    input wire        in_fill_bank,
    input wire [ 3:0] csr_quality_min,
    input wire [15:0] csr_pt_min,
    input wire [15:0] csr_pt_cap,
    input wire        merge_read_enable,
    input wire [ 5:0] merge_read_word,
    input wire        merge_read_bank,
    input wire [59:0] hist_read_data,
    input wire [ 1:0] hist_saturate,
    input wire [ 5:0] op_word_h1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HIST_BINS = VTX_HIST_WORDS * VTX_LANES;
  localparam SUM_WIDTH = VTX_PARTIAL_WIDTH + 4;

  // ---------------------------------------------------------------------------
  // Shadow of every bin in both banks
  // ---------------------------------------------------------------------------
  wire [8:0] input_bin = 9'(in_hist_word) * 9'(VTX_LANES) + 9'(in_hist_lane);
  wire select_h0 = in_hist_object && in_hist_quality >= csr_quality_min && in_hist_pt >= csr_pt_min;
  wire [VTX_PT_WIDTH-1:0] weight_h0 = ((in_hist_pt < csr_pt_cap) ? in_hist_pt : csr_pt_cap) >> 1;

  logic [VTX_PARTIAL_WIDTH-1:0] shadow_bin[VTX_BANKS][HIST_BINS];
  logic [VTX_BANKS-1:0] shadow_saturate;
  logic model_valid_h1;
  logic model_bank_h1;
  logic model_saturating_h1;

  wire [VTX_PARTIAL_WIDTH-1:0] shadow_old = shadow_bin[in_fill_bank][input_bin];
  wire [SUM_WIDTH-1:0] shadow_sum = SUM_WIDTH'(shadow_old) + SUM_WIDTH'(weight_h0);
  wire shadow_saturating = shadow_sum > SUM_WIDTH'(VTX_PARTIAL_MAXIMUM);
  wire model_cancel_h1 = model_valid_h1 && in_hist_header && in_fill_bank == model_bank_h1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < VTX_BANKS; bank++) begin
        for (int bin = 0; bin < HIST_BINS; bin++) begin
          shadow_bin[bank][bin] <= '0;
        end
      end
      shadow_saturate <= '0;
      model_valid_h1  <= 1'b0;
    end else begin
      if (in_hist_header) begin
        for (int bin = 0; bin < HIST_BINS; bin++) begin
          shadow_bin[in_fill_bank][bin] <= '0;
        end
      end else if (select_h0 && input_bin < HIST_BINS) begin
        shadow_bin[in_fill_bank][input_bin] <= shadow_saturating ? VTX_PARTIAL_MAXIMUM[11:0]
                                                                 : shadow_sum[11:0];
      end
      for (int bank = 0; bank < VTX_BANKS; bank++) begin
        if (in_hist_header && in_fill_bank == bank[0]) begin
          shadow_saturate[bank] <= 1'b0;
        end else if (model_valid_h1 && !model_cancel_h1 && model_bank_h1 == bank[0]
                     && model_saturating_h1) begin
          shadow_saturate[bank] <= 1'b1;
        end
      end
      model_valid_h1 <= select_h0;
    end
  end

  always_ff @(posedge clk) begin
    model_bank_h1       <= in_fill_bank;
    model_saturating_h1 <= shadow_saturating;
  end

  // ---------------------------------------------------------------------------
  // Merge reads
  // ---------------------------------------------------------------------------
  // A read is checked when the merge names the bank that is not filled and
  // that bank has no update in H1, which the bank checker asserts always.
  logic [VTX_HIST_WORD_WIDTH-1:0] read_expected;

  wire read_legal = merge_read_enable && merge_read_bank != in_fill_bank
                 && !(model_valid_h1 && model_bank_h1 == merge_read_bank)
                 && merge_read_word < VTX_HIST_WORDS;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < VTX_LANES; lane++) begin
      read_expected[lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH] <=
          shadow_bin[merge_read_bank][int'(merge_read_word)*VTX_LANES+lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Read ports of the banks
  // ---------------------------------------------------------------------------
  wire [1:0] bank_read = {g_bank[1].bank_read, g_bank[0].bank_read};
  wire [1:0] bank_write = {g_bank[1].bank_write, g_bank[0].bank_write};
  wire [1:0] bank_same_word = {
    g_bank[1].bank_read_address == op_word_h1, g_bank[0].bank_read_address == op_word_h1
  };

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_header_object_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_hist_object && in_hist_header));

  a_object_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_hist_object |-> in_hist_lane < VTX_LANES && input_bin < VTX_BINS);

  a_read_matches_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_legal |=> hist_read_data == read_expected);

  a_saturate_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) hist_saturate == shadow_saturate);

  a_no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_read & bank_write & bank_same_word) == 2'b00);

endmodule

bind fu_vtx_hist fu_formal_vtx_hist_sva u_formal_hist_sva (.*);
