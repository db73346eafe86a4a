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

  // The weight min(pT, PT_CAP) >> 1 is min(pT >> 1, PT_CAP >> 1). A weight
  // above 4,096 saturates any bin as 4,096 does, so the cap is clamped to
  // 4,096 first and the add stage carries 13 bits.
  wire [VTX_WEIGHT_WIDTH-1:0] cap_weight = csr_pt_cap[VTX_PT_WIDTH-1:1];
  // Bit 0 of PT_CAP drops out with the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire cap_unused = csr_pt_cap[0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire cap_large = |cap_weight[VTX_WEIGHT_WIDTH-1:VTX_PARTIAL_WIDTH];
  wire [INCREMENT_WIDTH-1:0] cap_increment = cap_large ? INCREMENT_LIMIT
                                                       : {1'b0, cap_weight[VTX_PARTIAL_WIDTH-1:0]};
  wire [VTX_WEIGHT_WIDTH-1:0] pt_weight_h0 = in_hist_pt[VTX_PT_WIDTH-1:1];
  wire pt_below_cap_h0 = ~|pt_weight_h0[VTX_WEIGHT_WIDTH-1:INCREMENT_WIDTH]
                       & (pt_weight_h0[INCREMENT_WIDTH-1:0] < cap_increment);
  wire [INCREMENT_WIDTH-1:0] increment_h0 = pt_below_cap_h0 ? pt_weight_h0[INCREMENT_WIDTH-1:0]
                                                            : cap_increment;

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

  // The fields load in every cycle and are used only with op_valid_h1.
  always @(posedge clk) begin
    op_bank_h1      <= in_fill_bank;
    op_word_h1      <= in_hist_word;
    op_lane_h1      <= in_hist_lane;
    op_increment_h1 <= increment_h0;
  end

  // ---------------------------------------------------------------------------
  // Modify and write stage (H1)
  // ---------------------------------------------------------------------------
  wire [VTX_HIST_WORD_WIDTH-1:0] ram_word_h1;
  reg [VTX_HIST_WORD_WIDTH-1:0] forward_word;
  reg [VTX_PARTIAL_WIDTH-1:0] old_bin_h1;
  reg [VTX_HIST_WORD_WIDTH-1:0] write_word_h1;
  wire [VTX_LANES-1:0] lane_select_h1;
  integer read_lane;
  integer write_lane;

  // A forwarded op has no RAM read, so the two terms never overlap.
  wire [VTX_HIST_WORD_WIDTH-1:0] base_word_h1 = (forward_word & {VTX_HIST_WORD_WIDTH{op_forward_h1}})
                                              | ram_word_h1;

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

  // The forwarding register loads in every cycle. It is used only after a
  // hit, and the write that the hit follows is never cancelled, because a
  // header and a track never share a cycle.
  always @(posedge clk) begin
    forward_word <= write_word_h1;
  end

  // ---------------------------------------------------------------------------
  // Banks, touched bits and saturation flags
  // ---------------------------------------------------------------------------
  localparam COLUMN_WIDTH = 3;
  localparam ROW_WIDTH = VTX_HIST_ADDRESS_WIDTH - COLUMN_WIDTH;
  localparam WORD_COLUMNS = 1 << COLUMN_WIDTH;
  localparam WORD_ROWS = (VTX_HIST_WORDS + WORD_COLUMNS - 1) / WORD_COLUMNS;

  wire [VTX_HIST_WORD_WIDTH-1:0] bank_read_data  [0:VTX_BANKS-1];
  wire [     VTX_HIST_WORDS-1:0] bank_touched    [0:VTX_BANKS-1];
  wire [          VTX_BANKS-1:0] rmw_touched_h1;
  wire [          VTX_BANKS-1:0] merge_touched_q;
  wire [          WORD_ROWS-1:0] word_row_h1;
  wire [       WORD_COLUMNS-1:0] word_column_h1;

  // Write word decode
  genvar row;
  genvar column;
  generate
    for (row = 0; row < WORD_ROWS; row = row + 1) begin : g_row
      localparam [ROW_WIDTH-1:0] ROW_INDEX = row;
      assign word_row_h1[row] = (op_word_h1[VTX_HIST_ADDRESS_WIDTH-1:COLUMN_WIDTH] == ROW_INDEX);
    end
    for (column = 0; column < WORD_COLUMNS; column = column + 1) begin : g_column
      localparam [COLUMN_WIDTH-1:0] COLUMN_INDEX = column;
      assign word_column_h1[column] = (op_word_h1[COLUMN_WIDTH-1:0] == COLUMN_INDEX);
    end
  endgenerate

  genvar bank;
  genvar word;
  generate
    for (bank = 0; bank < VTX_BANKS; bank = bank + 1) begin : g_bank
      localparam BANK_INDEX = bank;

      reg [VTX_HIST_WORDS-1:0] clean;
      reg saturate;
      reg rmw_clean;
      reg merge_clean;

      wire bank_fill = (in_fill_bank == BANK_INDEX);
      wire bank_clear = clear_h0 & bank_fill;
      wire bank_merge = (merge_read_bank == BANK_INDEX);
      wire bank_write = write_h1 & (op_bank_h1 == BANK_INDEX);
      wire bank_rmw_read = rmw_read_h0 & bank_fill;
      wire bank_merge_read = merge_read_enable & bank_merge;
      wire bank_read = bank_rmw_read | bank_merge_read;

      // The merge never reads the fill bank, so the fill bank always takes
      // the track's word.
      wire [VTX_HIST_ADDRESS_WIDTH-1:0] bank_read_address = bank_fill ? in_hist_word
                                                                      : merge_read_word;

      // Touched bits
      wire [WORD_ROWS-1:0] bank_row_write = word_row_h1 & {WORD_ROWS{bank_write}};
      wire [VTX_HIST_WORDS-1:0] bank_set;

      for (word = 0; word < VTX_HIST_WORDS; word = word + 1) begin : g_word
        assign bank_set[word] = bank_row_write[word/WORD_COLUMNS]
                              & word_column_h1[word%WORD_COLUMNS];
      end

      // The bits are held inverted as clean bits. The library's flop with
      // reset has only an inverted output, and the inverted sense lets
      // synthesis drop the inverter behind it. A cancelled write never clears
      // a bit, so the clear needs no priority.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          clean <= {VTX_HIST_WORDS{1'b1}};
        end else begin
          clean <= (clean | {VTX_HIST_WORDS{bank_clear}}) & ~bank_set;
        end
      end

      wire [VTX_HIST_WORDS-1:0] touched = ~clean;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          saturate <= 1'b0;
        end else begin
          saturate <= (saturate & ~bank_clear) | (saturated_h1 & bank_write);
        end
      end

      // The touched bit of the word read is registered with the read, held
      // inverted like the bank's bits. The edge that ends the read cannot
      // change it for a track, because a write of the same word is a hit and a
      // clear comes with a header.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rmw_clean   <= 1'b1;
          merge_clean <= 1'b1;
        end else begin
          rmw_clean   <= ~(bank_rmw_read & bank_touched[bank][bank_read_address]);
          merge_clean <= ~(bank_merge_read & bank_touched[bank][bank_read_address]);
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

      assign bank_touched[bank]    = touched;
      assign rmw_touched_h1[bank]  = ~rmw_clean;
      assign merge_touched_q[bank] = ~merge_clean;
      assign hist_saturate[bank]   = saturate;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Bank select with the touched mask
  // ---------------------------------------------------------------------------
  // Each port reads at most one bank, and an untouched word reads as zero.
  assign ram_word_h1 = (bank_read_data[0] & {VTX_HIST_WORD_WIDTH{rmw_touched_h1[0]}})
                     | (bank_read_data[1] & {VTX_HIST_WORD_WIDTH{rmw_touched_h1[1]}});

  assign hist_read_data = (bank_read_data[0] & {VTX_HIST_WORD_WIDTH{merge_touched_q[0]}})
                        | (bank_read_data[1] & {VTX_HIST_WORD_WIDTH{merge_touched_q[1]}});

endmodule
