// =============================================================================
// fu_formal_vtx_hist.sv
// Formal harness for the partial histogram
// =============================================================================

module fu_formal_vtx_hist (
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
    input wire [ 5:0] tracked_word,
    input wire [ 2:0] tracked_lane
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SUM_WIDTH = VTX_PARTIAL_WIDTH + 4;
  localparam [SUM_WIDTH-1:0] BIN_LIMIT = VTX_PARTIAL_MAXIMUM;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire [VTX_HIST_WORD_WIDTH-1:0] hist_read_data;
  wire [          VTX_BANKS-1:0] hist_saturate;

  fu_vtx_hist u_hist (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_hist_object   (in_hist_object),
      .in_hist_header   (in_hist_header),
      .in_hist_pt       (in_hist_pt),
      .in_hist_quality  (in_hist_quality),
      .in_hist_word     (in_hist_word),
      .in_hist_lane     (in_hist_lane),
      .in_fill_bank     (in_fill_bank),
      .csr_quality_min  (csr_quality_min),
      .csr_pt_min       (csr_pt_min),
      .csr_pt_cap       (csr_pt_cap),
      .merge_read_enable(merge_read_enable),
      .merge_read_word  (merge_read_word),
      .merge_read_bank  (merge_read_bank),
      .hist_read_data   (hist_read_data),
      .hist_saturate    (hist_saturate)
  );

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
  // Tracked bin
  // ---------------------------------------------------------------------------
  // One word and lane are chosen freely and held. Every bin of the RAM,
  // including the four lanes past bin 255, is therefore covered.
  reg [VTX_HIST_ADDRESS_WIDTH-1:0] tracked_word_q;
  reg [VTX_LANE_WIDTH-1:0] tracked_lane_q;

  always @(posedge clk) begin
    tracked_word_q <= tracked_word;
    tracked_lane_q <= tracked_lane;
  end

  always @(*) begin
    assume (tracked_word < VTX_HIST_WORDS);
    assume (tracked_lane < VTX_LANES);
    if (!first_cycle) begin
      assume (tracked_word == tracked_word_q);
      assume (tracked_lane == tracked_lane_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Operations as fu_vtx_in issues them
  // ---------------------------------------------------------------------------
  wire [8:0] input_bin = in_hist_word * 9'd5 + in_hist_lane;

  wire select_h0 = in_hist_object & (in_hist_quality >= csr_quality_min)
                 & (in_hist_pt >= csr_pt_min);
  wire [VTX_PT_WIDTH-1:0] weight_h0 = ((in_hist_pt < csr_pt_cap) ? in_hist_pt : csr_pt_cap) >> 1;
  wire tracked_h0 = select_h0 & (in_hist_word == tracked_word) & (in_hist_lane == tracked_lane);

  reg model_valid_h1;
  reg model_bank_h1;
  reg [VTX_HIST_ADDRESS_WIDTH-1:0] model_word_h1;
  reg [VTX_LANE_WIDTH-1:0] model_lane_h1;
  reg model_tracked_h1;
  reg model_saturating_h1;

  // A bank read by the merge has had no selected track for the write latency
  always @(*) begin
    assume (!(in_hist_object && in_hist_header));
    assume (!in_hist_object || (in_hist_lane < VTX_LANES && input_bin < VTX_BINS));
    assume (!merge_read_enable || merge_read_word < VTX_HIST_WORDS);
    assume (!merge_read_enable || merge_read_bank != in_fill_bank);
    assume (!merge_read_enable || !model_valid_h1 || model_bank_h1 != merge_read_bank);
  end

  // ---------------------------------------------------------------------------
  // Shadow of the tracked bin in both banks
  // ---------------------------------------------------------------------------
  reg [VTX_PARTIAL_WIDTH-1:0] shadow_bin[0:VTX_BANKS-1];
  reg [VTX_BANKS-1:0] shadow_saturate;

  wire [VTX_PARTIAL_WIDTH-1:0] shadow_fill = shadow_bin[in_fill_bank];
  wire [SUM_WIDTH-1:0] shadow_sum = shadow_fill + weight_h0;
  wire shadow_saturating = shadow_sum > BIN_LIMIT;
  wire [VTX_PARTIAL_WIDTH-1:0] shadow_next = shadow_saturating ? VTX_PARTIAL_MAXIMUM
                                           : shadow_sum[VTX_PARTIAL_WIDTH-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_bin[0] <= {VTX_PARTIAL_WIDTH{1'b0}};
      shadow_bin[1] <= {VTX_PARTIAL_WIDTH{1'b0}};
    end else if (in_hist_header) begin
      shadow_bin[in_fill_bank] <= {VTX_PARTIAL_WIDTH{1'b0}};
    end else if (tracked_h0) begin
      shadow_bin[in_fill_bank] <= shadow_next;
    end
  end

  // An update lands one cycle after H0 unless a header of its bank follows.
  // Whether an update of another bin saturates is taken from the unit, which
  // the tracked-bin check below holds to the shadow for every bin.
  wire model_cancel_h1 = model_valid_h1 & in_hist_header & (in_fill_bank == model_bank_h1);
  wire model_land_h1 = model_valid_h1 & ~model_cancel_h1;
  wire model_saturate_event = model_tracked_h1 ? model_saturating_h1 : u_hist.saturated_h1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid_h1 <= 1'b0;
    end else begin
      model_valid_h1 <= select_h0;
    end
  end

  always @(posedge clk) begin
    model_bank_h1       <= in_fill_bank;
    model_word_h1       <= in_hist_word;
    model_lane_h1       <= in_hist_lane;
    model_tracked_h1    <= tracked_h0;
    model_saturating_h1 <= shadow_saturating;
  end

  genvar bank;
  generate
    for (bank = 0; bank < VTX_BANKS; bank = bank + 1) begin : g_shadow
      wire bank_clear = in_hist_header & (in_fill_bank == bank);
      wire bank_set = model_land_h1 & (model_bank_h1 == bank) & model_saturate_event;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_saturate[bank] <= 1'b0;
        end else if (bank_clear) begin
          shadow_saturate[bank] <= 1'b0;
        end else if (bank_set) begin
          shadow_saturate[bank] <= 1'b1;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Merge reads
  // ---------------------------------------------------------------------------
  reg read_check;
  reg [VTX_PARTIAL_WIDTH-1:0] read_expected;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_check <= 1'b0;
    end else begin
      read_check <= merge_read_enable & (merge_read_word == tracked_word);
    end
  end

  always @(posedge clk) begin
    read_expected <= shadow_bin[merge_read_bank];
  end

  wire [VTX_PARTIAL_WIDTH-1:0] read_bin =
      hist_read_data[tracked_lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH];

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The macro's read-during-write result is undefined, so no port may read
  // the word that is written with the same edge.
  wire [1:0] bank_read;
  wire [1:0] bank_write;
  wire [1:0] bank_same_word;

  assign bank_read[0] = u_hist.g_bank[0].bank_read;
  assign bank_read[1] = u_hist.g_bank[1].bank_read;
  assign bank_write[0] = u_hist.g_bank[0].bank_write;
  assign bank_write[1] = u_hist.g_bank[1].bank_write;
  assign bank_same_word[0] = u_hist.g_bank[0].bank_read_address == u_hist.op_word_h1;
  assign bank_same_word[1] = u_hist.g_bank[1].bank_read_address == u_hist.op_word_h1;

  always @(*) begin
    if (!first_cycle && rst_n) begin
      a_read_matches_shadow : assert (!read_check || read_bin == read_expected);
      a_saturate_matches_model : assert (hist_saturate == shadow_saturate);
      a_no_read_during_write : assert ((bank_read & bank_write & bank_same_word) == 2'b00);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  wire tracked_bin_h1 = model_valid_h1 & model_tracked_h1;

  always @(*) begin
    if (!first_cycle && rst_n) begin
      c_same_bin_forwarded : cover (tracked_bin_h1 && u_hist.op_forward_h1);
      c_flip_in_flight :
      cover (tracked_bin_h1 && !model_cancel_h1 && in_fill_bank != model_bank_h1);
      c_header_cancels :
      cover (tracked_bin_h1 && model_cancel_h1 && shadow_bin[model_bank_h1] != 0);
      c_header_other_bank :
      cover (tracked_bin_h1 && in_hist_header && in_fill_bank != model_bank_h1);
      c_read_nonzero : cover (read_check && read_expected != 0 && read_expected != 12'hFFF);
      c_read_saturated : cover (read_check && read_expected == 12'hFFF && hist_saturate == 2'b11);
      c_read_during_other_write : cover (read_check && read_expected != 0 && tracked_word_h1);
    end
  end

  // ---------------------------------------------------------------------------
  // Internal invariants
  // ---------------------------------------------------------------------------
  // The stored value of the tracked bin in each bank, the word that H1 writes
  // and the operation in H1 follow the shadow. They make the proof inductive.
  wire [VTX_HIST_WORD_WIDTH-1:0] ram_word0 = u_hist.g_bank[0].u_ram.g_flops.ram_array[tracked_word];
  wire [VTX_HIST_WORD_WIDTH-1:0] ram_word1 = u_hist.g_bank[1].u_ram.g_flops.ram_array[tracked_word];
  wire touched0 = u_hist.g_bank[0].touched[tracked_word];
  wire touched1 = u_hist.g_bank[1].touched[tracked_word];
  wire [VTX_PARTIAL_WIDTH-1:0] stored_bin0 =
      touched0 ? ram_word0[tracked_lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH] : 12'd0;
  wire [VTX_PARTIAL_WIDTH-1:0] stored_bin1 =
      touched1 ? ram_word1[tracked_lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH] : 12'd0;
  wire [VTX_PARTIAL_WIDTH-1:0] written_bin =
      u_hist.write_word_h1[tracked_lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH];
  wire [VTX_PARTIAL_WIDTH-1:0] forward_bin =
      u_hist.forward_word[tracked_lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH];
  wire [VTX_HIST_WORD_WIDTH-1:0] op_read_word = u_hist.ram_word_h1;
  wire [VTX_PARTIAL_WIDTH-1:0] op_read_bin =
      op_read_word[tracked_lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH];
  wire tracked_word_h1 = model_valid_h1 & (model_word_h1 == tracked_word);
  wire [VTX_PARTIAL_WIDTH-1:0] stored_op_bin = model_bank_h1 ? stored_bin1 : stored_bin0;

  always @(*) begin
    if (!first_cycle && rst_n) begin
      a_op_valid : assert (u_hist.op_valid_h1 == model_valid_h1);
      a_op_fields :
      assert (!model_valid_h1 || (u_hist.op_bank_h1 == model_bank_h1
          && u_hist.op_word_h1 == model_word_h1 && u_hist.op_lane_h1 == model_lane_h1));
      a_stored0 :
      assert ((tracked_word_h1 && model_bank_h1 == 1'b0) || stored_bin0 == shadow_bin[0]);
      a_stored1 :
      assert ((tracked_word_h1 && model_bank_h1 == 1'b1) || stored_bin1 == shadow_bin[1]);
      a_written :
      assert (!tracked_word_h1 || model_cancel_h1 || written_bin == shadow_bin[model_bank_h1]);
      a_written_saturate :
      assert (!model_valid_h1 || !model_tracked_h1 || model_cancel_h1
          || u_hist.saturated_h1 == model_saturating_h1);
      a_forward :
      assert (!tracked_word_h1 || !u_hist.op_forward_h1 || forward_bin == stored_op_bin);
      a_op_read :
      assert (!tracked_word_h1 || u_hist.op_forward_h1 || !(|u_hist.rmw_touched_h1)
          || op_read_bin == stored_op_bin);
    end
  end

endmodule
