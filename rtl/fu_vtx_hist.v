// =============================================================================
// fu_vtx_hist.v
// Two-bank partial histogram of one track link
// =============================================================================

module fu_vtx_hist (
    input wire clk,
    input wire rst_n,

    input wire                              in_hist_object,
    input wire                              in_hist_header,
    input wire [          VTX_PT_WIDTH-1:0] in_hist_pt,
    input wire [     VTX_QUALITY_WIDTH-1:0] in_hist_quality,
    input wire [VTX_HIST_ADDRESS_WIDTH-1:0] in_hist_word,
    input wire [        VTX_LANE_WIDTH-1:0] in_hist_lane,
    input wire                              in_fill_bank,

    input wire [VTX_QUALITY_WIDTH-1:0] csr_quality_min,
    input wire [     VTX_PT_WIDTH-1:0] csr_pt_min,
    input wire [     VTX_PT_WIDTH-1:0] csr_pt_cap,

    input wire                              merge_read_enable,
    input wire [VTX_HIST_ADDRESS_WIDTH-1:0] merge_read_word,
    input wire                              merge_read_bank,

    output wire [VTX_HIST_WORD_WIDTH-1:0] hist_read_data,
    output wire [          VTX_BANKS-1:0] hist_saturate
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam INCREMENT_WIDTH = VTX_PARTIAL_WIDTH + 1;
  localparam [INCREMENT_WIDTH-1:0] INCREMENT_LIMIT = VTX_PARTIAL_MAXIMUM + 1;
  localparam [VTX_PARTIAL_WIDTH-1:0] BIN_FULL_SCALE = VTX_PARTIAL_MAXIMUM;

  // ---------------------------------------------------------------------------
  // Selection and weight (H0)
  // ---------------------------------------------------------------------------
  wire select_h0 = in_hist_object & (in_hist_quality >= csr_quality_min)
                 & (in_hist_pt >= csr_pt_min);
  wire [VTX_WEIGHT_WIDTH-1:0] weight_h0 = (in_hist_pt < csr_pt_cap) ? in_hist_pt[VTX_PT_WIDTH-1:1]
                                                                   : csr_pt_cap[VTX_PT_WIDTH-1:1];

  // A weight above 4,096 saturates any bin as 4,096 does, so the add stage
  // carries 13 bits.
  wire weight_large_h0 = |weight_h0[VTX_WEIGHT_WIDTH-1:VTX_PARTIAL_WIDTH];
  wire [VTX_PARTIAL_WIDTH-1:0] weight_low_h0 = weight_h0[VTX_PARTIAL_WIDTH-1:0];
  wire [INCREMENT_WIDTH-1:0] increment_h0 = weight_large_h0 ? INCREMENT_LIMIT
                                                            : {1'b0, weight_low_h0};

  // ---------------------------------------------------------------------------
  // Read stage (H0)
  // ---------------------------------------------------------------------------
  reg op_valid_h1;
  reg op_forward_h1;
  reg op_bank_h1;
  reg [VTX_HIST_ADDRESS_WIDTH-1:0] op_word_h1;
  reg [VTX_LANE_WIDTH-1:0] op_lane_h1;
  reg [INCREMENT_WIDTH-1:0] op_increment_h1;

  // The word written in this cycle is not read from the RAM. Its new value
  // comes from the forwarding register in the next cycle.
  wire hit_h0 = op_valid_h1 & (op_bank_h1 == in_fill_bank) & (op_word_h1 == in_hist_word);
  wire rmw_read_h0 = select_h0 & ~hit_h0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_h1   <= 1'b0;
      op_forward_h1 <= 1'b0;
    end else begin
      op_valid_h1   <= select_h0;
      op_forward_h1 <= select_h0 & hit_h0;
    end
  end

  always @(posedge clk) begin
    if (select_h0) begin
      op_bank_h1      <= in_fill_bank;
      op_word_h1      <= in_hist_word;
      op_lane_h1      <= in_hist_lane;
      op_increment_h1 <= increment_h0;
    end
  end

  // ---------------------------------------------------------------------------
  // Modify and write stage (H1)
  // ---------------------------------------------------------------------------
  wire [VTX_HIST_WORD_WIDTH-1:0] ram_word_h1;
  wire touched_h1;
  reg [VTX_HIST_WORD_WIDTH-1:0] forward_word;
  reg [VTX_PARTIAL_WIDTH-1:0] old_bin_h1;
  reg [VTX_HIST_WORD_WIDTH-1:0] write_word_h1;
  wire [VTX_LANES-1:0] lane_select_h1;
  integer read_lane;
  integer write_lane;

  wire [VTX_HIST_WORD_WIDTH-1:0] base_word_h1 = op_forward_h1 ? forward_word
                                              : touched_h1 ? ram_word_h1
                                              : {VTX_HIST_WORD_WIDTH{1'b0}};

  genvar lane;
  generate
    for (lane = 0; lane < VTX_LANES; lane = lane + 1) begin : g_lane
      localparam [VTX_LANE_WIDTH-1:0] LANE_INDEX = lane;
      assign lane_select_h1[lane] = (op_lane_h1 == LANE_INDEX);
    end
  endgenerate

  always @(*) begin
    old_bin_h1 = {VTX_PARTIAL_WIDTH{1'b0}};
    for (read_lane = 0; read_lane < VTX_LANES; read_lane = read_lane + 1) begin
      old_bin_h1 = old_bin_h1 | (base_word_h1[read_lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH]
                               & {VTX_PARTIAL_WIDTH{lane_select_h1[read_lane]}});
    end
  end

  wire [INCREMENT_WIDTH-1:0] total_h1 = {1'b0, old_bin_h1} + op_increment_h1;
  wire saturated_h1 = total_h1[VTX_PARTIAL_WIDTH];
  wire [VTX_PARTIAL_WIDTH-1:0] new_bin_h1 = saturated_h1 ? BIN_FULL_SCALE
                                                        : total_h1[VTX_PARTIAL_WIDTH-1:0];

  always @(*) begin
    for (write_lane = 0; write_lane < VTX_LANES; write_lane = write_lane + 1) begin
      write_word_h1[write_lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH] =
          base_word_h1[write_lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH];
      if (lane_select_h1[write_lane]) begin
        write_word_h1[write_lane*VTX_PARTIAL_WIDTH+:VTX_PARTIAL_WIDTH] = new_bin_h1;
      end
    end
  end

  // A header clears its bank at the edge ending H0. The previous frame's op
  // in H1 of the same bank is dropped with it, and an op of the other bank
  // (the event that just closed) lands.
  wire clear_h0 = in_hist_header;
  wire cancel_h1 = clear_h0 & (in_fill_bank == op_bank_h1);
  wire write_h1 = op_valid_h1 & ~cancel_h1;

  always @(posedge clk) begin
    if (write_h1) begin
      forward_word <= write_word_h1;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks, touched bits and saturation flags
  // ---------------------------------------------------------------------------
  wire [VTX_HIST_WORD_WIDTH-1:0] bank_read_data[0:VTX_BANKS-1];
  wire [     VTX_HIST_WORDS-1:0] bank_touched  [0:VTX_BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < VTX_BANKS; bank = bank + 1) begin : g_bank
      localparam BANK_INDEX = bank;

      reg [VTX_HIST_WORDS-1:0] touched;
      reg saturate;

      wire bank_fill = (in_fill_bank == BANK_INDEX);
      wire bank_clear = clear_h0 & bank_fill;
      wire bank_merge = (merge_read_bank == BANK_INDEX);
      wire bank_write = write_h1 & (op_bank_h1 == BANK_INDEX);
      wire bank_read = (rmw_read_h0 & bank_fill) | (merge_read_enable & bank_merge);

      // The merge never reads the fill bank, so the fill bank always takes
      // the track's word.
      wire [VTX_HIST_ADDRESS_WIDTH-1:0] bank_read_address = bank_fill ? in_hist_word
                                                                      : merge_read_word;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          touched  <= {VTX_HIST_WORDS{1'b0}};
          saturate <= 1'b0;
        end else if (bank_clear) begin
          touched  <= {VTX_HIST_WORDS{1'b0}};
          saturate <= 1'b0;
        end else if (bank_write) begin
          touched[op_word_h1] <= 1'b1;
          saturate            <= saturate | saturated_h1;
        end
      end

      fu_ram_1r1w #(
          .DEPTH        (VTX_HIST_WORDS),
          .WIDTH        (VTX_HIST_WORD_WIDTH),
          .ADDRESS_WIDTH(VTX_HIST_ADDRESS_WIDTH),
          .READ_HOLD    (0)
      ) u_ram (
          .clk          (clk),
          .write_enable (bank_write),
          .write_address(op_word_h1),
          .write_data   (write_word_h1),
          .read_enable  (bank_read),
          .read_address (bank_read_address),
          .read_data    (bank_read_data[bank])
      );

      assign bank_touched[bank]  = touched;
      assign hist_saturate[bank] = saturate;
    end
  endgenerate

  assign ram_word_h1 = bank_read_data[op_bank_h1];
  assign touched_h1  = bank_touched[op_bank_h1][op_word_h1];

  // ---------------------------------------------------------------------------
  // Merge read port
  // ---------------------------------------------------------------------------
  reg merge_bank_q;
  reg merge_touched_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_bank_q    <= 1'b0;
      merge_touched_q <= 1'b0;
    end else if (merge_read_enable) begin
      merge_bank_q    <= merge_read_bank;
      merge_touched_q <= bank_touched[merge_read_bank][merge_read_word];
    end
  end

  assign hist_read_data = merge_touched_q ? bank_read_data[merge_bank_q]
                                          : {VTX_HIST_WORD_WIDTH{1'b0}};

endmodule
