// =============================================================================
// fu_formal_vtx_bank.sv
// Formal harness for histogram bank ownership
// =============================================================================

module fu_formal_vtx_bank #(
    parameter TRACK_LINKS = 2,
    parameter LINK_TRACKS = 2
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire [TRACK_LINKS*64-1:0] track_tdata,
    input wire [   TRACK_LINKS-1:0] track_tvalid,
    input wire [   TRACK_LINKS-1:0] track_tlast
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_schedule.vh"
  `include "fu_vtx_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OUTPUT_LINKS = 1;
  localparam APB_DATA_WIDTH = 32;
  localparam APB_STROBE_WIDTH = 4;
  localparam APB_PROT_WIDTH = 3;
  localparam AGE_WIDTH = 7;
  localparam [AGE_WIDTH-1:0] AGE_LIMIT = {AGE_WIDTH{1'b1}};
  localparam [AGE_WIDTH-1:0] READ_FIRST_AGE = VTX_MERGE_READ_OFFSET - VTX_ACCEPT_OFFSET;
  localparam [AGE_WIDTH-1:0] READ_LAST_AGE = READ_FIRST_AGE + VTX_HIST_WORDS - 1;
  localparam [VTX_HIST_ADDRESS_WIDTH-1:0] LAST_WORD = VTX_HIST_WORDS - 1;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  // The proof scripts cut the register file outputs (u_top.csr_*) to free
  // values, so ENABLE and every configuration field may change in any cycle.
  // The APB port is tied off and the datapath after the merge has no load.
  wire [OUTPUT_LINKS*VTX_WORD_WIDTH-1:0] vertex_tdata;
  wire [OUTPUT_LINKS-1:0] vertex_tvalid;
  wire [OUTPUT_LINKS-1:0] vertex_tlast;
  wire [APB_DATA_WIDTH-1:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

  fu_vtx_top #(
      .TRACK_LINKS (TRACK_LINKS),
      .LINK_TRACKS (LINK_TRACKS),
      .OUTPUT_LINKS(OUTPUT_LINKS)
  ) u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .track_tdata  (track_tdata),
      .track_tvalid (track_tvalid),
      .track_tlast  (track_tlast),
      .vertex_tdata (vertex_tdata),
      .vertex_tvalid(vertex_tvalid),
      .vertex_tlast (vertex_tlast),
      .apb_paddr    ({VTX_APB_ADDRESS_WIDTH{1'b0}}),
      .apb_psel     (1'b0),
      .apb_penable  (1'b0),
      .apb_pwrite   (1'b0),
      .apb_pwdata   ({APB_DATA_WIDTH{1'b0}}),
      .apb_pstrb    ({APB_STROBE_WIDTH{1'b0}}),
      .apb_pprot    ({APB_PROT_WIDTH{1'b0}}),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .irq          (irq)
  );

  wire unit_rst_n = u_top.rst_n_sync;
  wire csr_enable = u_top.csr_enable;
  wire csr_enable_set = u_top.csr_enable_set;
  wire [VTX_QUALITY_WIDTH-1:0] csr_quality_min = u_top.csr_quality_min;
  wire [VTX_PT_WIDTH-1:0] csr_pt_min = u_top.csr_pt_min;
  wire [TRACK_LINKS-1:0] in_hist_object = u_top.in_hist_object;
  wire [TRACK_LINKS-1:0] in_hist_header = u_top.in_hist_header;
  wire [TRACK_LINKS*VTX_PT_WIDTH-1:0] in_hist_pt = u_top.in_hist_pt;
  wire [TRACK_LINKS*VTX_QUALITY_WIDTH-1:0] in_hist_quality = u_top.in_hist_quality;
  wire [TRACK_LINKS*VTX_HIST_ADDRESS_WIDTH-1:0] in_hist_word = u_top.in_hist_word;
  wire [TRACK_LINKS*VTX_LANE_WIDTH-1:0] in_hist_lane = u_top.in_hist_lane;
  wire in_fill_bank = u_top.in_fill_bank;
  wire in_accept = u_top.in_accept;
  wire in_close = u_top.in_close;
  wire in_close_bank = u_top.in_close_bank;
  wire in_discard = u_top.in_discard;
  wire merge_read_enable = u_top.merge_read_enable;
  wire [VTX_HIST_ADDRESS_WIDTH-1:0] merge_read_word = u_top.merge_read_word;
  wire merge_read_bank = u_top.merge_read_bank;

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  // The units see the synchronized reset of fu_vtx_top, which follows both
  // edges of rst_n two edges later. The synchronizer stages have no reset,
  // so rst_n is held low at the edges ending cycles 0 and 1. Every flop holds
  // its reset value from cycle 2, where the checks start.
  localparam [1:0] START_CYCLE = 2'd2;

  reg [1:0] start_count = 2'd0;
  wire started = start_count == START_CYCLE;

  always @(posedge clk) begin
    if (!started) begin
      start_count <= start_count + 1'b1;
    end
  end

  // ENABLE as the register file drives it: clear in reset, and the set
  // strobe marks the first cycle with ENABLE high.
  reg enable_q;

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= csr_enable;
    end
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
    if (!unit_rst_n) begin
      assume (!csr_enable);
    end
    assume (csr_enable_set == (csr_enable & ~enable_q));
  end

  genvar link;

  // ---------------------------------------------------------------------------
  // Accepted event and its bank
  // ---------------------------------------------------------------------------
  // A bank is owned by an accepted event from its accept edge to the merge
  // read of its last word.
  reg accept_q;
  reg [AGE_WIDTH-1:0] accept_age;
  reg accepted_bank;
  reg [VTX_BANKS-1:0] owned;
  reg [1:0] accept_count;

  wire merge_last_read = merge_read_enable & (merge_read_word == LAST_WORD);

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      accept_q     <= 1'b0;
      accept_age   <= AGE_LIMIT;
      owned        <= {VTX_BANKS{1'b0}};
      accept_count <= 2'd0;
    end else begin
      accept_q <= in_accept;
      if (in_accept) begin
        accept_age <= {{(AGE_WIDTH - 1) {1'b0}}, 1'b1};
      end else if (accept_age != AGE_LIMIT) begin
        accept_age <= accept_age + 1'b1;
      end
      if (in_accept) begin
        owned[in_fill_bank] <= 1'b1;
      end
      if (merge_last_read) begin
        owned[merge_read_bank] <= 1'b0;
      end
      if (in_accept && accept_count != 2'd3) begin
        accept_count <= accept_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_accept) begin
      accepted_bank <= in_fill_bank;
    end
  end

  wire reading_due = (accept_count != 2'd0) && (accept_age >= READ_FIRST_AGE)
                   && (accept_age <= READ_LAST_AGE);
  wire [AGE_WIDTH-1:0] expected_word = accept_age - READ_FIRST_AGE;

  // ---------------------------------------------------------------------------
  // Frame epochs
  // ---------------------------------------------------------------------------
  // The epoch counts accepted closes, taken one edge before the bank flips.
  // Each frame carries the epoch of its header, and each word at the
  // histogram stage the epoch of the frame that kept it.
  wire close_accept_p1 = u_top.u_in.close_accept_p1;
  wire close_take_p1 = u_top.u_in.close_take_p1;
  wire [TRACK_LINKS-1:0] frame_start_p1 = u_top.u_in.frame_start_p1;
  wire [TRACK_LINKS-1:0] frame_keep_p1 = u_top.u_in.frame_keep_p1;

  reg epoch;
  reg taken_epoch;
  reg [TRACK_LINKS-1:0] frame_epoch;
  reg [TRACK_LINKS-1:0] mark_p2;
  reg [TRACK_LINKS-1:0] mark_h0;

  wire epoch_next = epoch ^ close_accept_p1;

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      epoch <= 1'b0;
    end else begin
      epoch <= epoch_next;
    end
  end

  always @(posedge clk) begin
    if (close_accept_p1) begin
      taken_epoch <= epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Operations issued at the histogram stage
  // ---------------------------------------------------------------------------
  reg [TRACK_LINKS-1:0] issued_valid_h1;
  reg [TRACK_LINKS-1:0] issued_bank_h1;
  reg [TRACK_LINKS*VTX_HIST_ADDRESS_WIDTH-1:0] issued_word_h1;

  generate
    for (link = 0; link < TRACK_LINKS; link = link + 1) begin : g_link
      wire frame_open = u_top.u_in.g_frame[link].u_frame.frame_open;
      wire frame_pending = u_top.u_in.frame_pending[link];
      wire object_h0 = in_hist_object[link];
      wire header_h0 = in_hist_header[link];
      wire [VTX_PT_WIDTH-1:0] pt_h0 = in_hist_pt[link*VTX_PT_WIDTH+:VTX_PT_WIDTH];
      wire [VTX_QUALITY_WIDTH-1:0] quality_h0 =
          in_hist_quality[link*VTX_QUALITY_WIDTH+:VTX_QUALITY_WIDTH];
      wire [VTX_HIST_ADDRESS_WIDTH-1:0] word_h0 =
          in_hist_word[link*VTX_HIST_ADDRESS_WIDTH+:VTX_HIST_ADDRESS_WIDTH];
      wire [VTX_LANE_WIDTH-1:0] lane_h0 = in_hist_lane[link*VTX_LANE_WIDTH+:VTX_LANE_WIDTH];
      wire [8:0] bin_h0 = word_h0 * 9'd5 + lane_h0;
      wire select_h0 = object_h0 & (quality_h0 >= csr_quality_min) & (pt_h0 >= csr_pt_min);

      wire issued_bank = issued_bank_h1[link];
      wire [VTX_HIST_ADDRESS_WIDTH-1:0] issued_word =
          issued_word_h1[link*VTX_HIST_ADDRESS_WIDTH+:VTX_HIST_ADDRESS_WIDTH];
      wire issued_cancel = issued_valid_h1[link] & header_h0 & (in_fill_bank == issued_bank);
      wire [1:0] bank_write;
      wire [VTX_HIST_ADDRESS_WIDTH-1:0] write_address = u_top.g_hist[link].u_hist.op_word_h1;
      wire op_valid = u_top.g_hist[link].u_hist.op_valid_h1;
      wire op_bank = u_top.g_hist[link].u_hist.op_bank_h1;

      assign bank_write[0] = u_top.g_hist[link].u_hist.g_bank[0].bank_write;
      assign bank_write[1] = u_top.g_hist[link].u_hist.g_bank[1].bank_write;

      always @(posedge clk or negedge unit_rst_n) begin
        if (!unit_rst_n) begin
          issued_valid_h1[link] <= 1'b0;
        end else begin
          issued_valid_h1[link] <= select_h0;
        end
      end

      always @(posedge clk) begin
        issued_bank_h1[link] <= in_fill_bank;
        issued_word_h1[link*VTX_HIST_ADDRESS_WIDTH+:VTX_HIST_ADDRESS_WIDTH] <= word_h0;
      end

      always @(posedge clk or negedge unit_rst_n) begin
        if (!unit_rst_n) begin
          frame_epoch[link] <= 1'b0;
          mark_p2[link]     <= 1'b0;
          mark_h0[link]     <= 1'b0;
        end else begin
          if (frame_start_p1[link]) begin
            frame_epoch[link] <= epoch_next;
          end
          mark_p2[link] <= frame_start_p1[link] ? epoch_next : frame_epoch[link];
          mark_h0[link] <= mark_p2[link];
        end
      end

      always @(*) begin
        if (started && unit_rst_n) begin
          // Inputs that the histogram proof assumes
          a_header_object_exclusive : assert (!(object_h0 && header_h0));
          a_object_bin : assert (!object_h0 || (lane_h0 < VTX_LANES && bin_h0 < VTX_BINS));

          // Each write lands once, in the bank and word it was issued for
          a_write_issued :
          assert (bank_write == 2'b00 || (issued_valid_h1[link]
              && bank_write == (2'b01 << issued_bank) && write_address == issued_word));
          a_issued_lands : assert (!issued_valid_h1[link] || issued_cancel || bank_write != 2'b00);

          // No write pending in the bank that the merge reads
          a_read_no_write_pending :
          assert (!merge_read_enable || !op_valid || op_bank != merge_read_bank);

          // Ownership
          a_no_write_owned : assert ((bank_write & owned) == 2'b00 || accept_q);
          a_no_clear_owned : assert (!header_h0 || !owned[in_fill_bank]);

          // Epochs
          a_word_epoch : assert (!(object_h0 || header_h0) || in_fill_bank == mark_h0[link]);
          a_frame_epoch : assert (!(frame_open || frame_pending) || frame_epoch[link] == epoch);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Properties of the event
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (started && unit_rst_n) begin
      a_merge_not_fill : assert (!merge_read_enable || merge_read_bank != in_fill_bank);
      a_merge_owned : assert (!merge_read_enable || (owned[merge_read_bank] && !accept_q));
      a_merge_schedule : assert (merge_read_enable == reading_due);
      a_merge_word :
      assert (!merge_read_enable || ({1'b0, merge_read_word} == expected_word
          && merge_read_bank == accepted_bank));
      a_close_bank : assert (!in_close || in_close_bank == taken_epoch);
      a_fill_epoch : assert (in_fill_bank == (epoch ^ in_accept));
      a_released : assert (owned == 2'b00 || accept_age <= READ_LAST_AGE);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  wire [TRACK_LINKS-1:0] object_in_flight;
  wire [TRACK_LINKS-1:0] write_other_bank;

  generate
    for (link = 0; link < TRACK_LINKS; link = link + 1) begin : g_cover
      assign object_in_flight[link] = u_top.g_hist[link].u_hist.op_valid_h1
                                    & (u_top.g_hist[link].u_hist.op_bank_h1 != in_fill_bank);
      assign write_other_bank[link] = g_link[link].bank_write[~merge_read_bank];
    end
  endgenerate

  always @(*) begin
    if (started && unit_rst_n) begin
      c_flip_in_flight : cover (accept_q && object_in_flight != 0);
      c_merge_with_writes : cover (merge_read_enable && write_other_bank != 0);
      c_second_flip : cover (in_accept && accept_count == 2'd1);
      c_second_flip_in_flight : cover (accept_q && accept_count == 2'd2 && object_in_flight != 0);
      c_discard : cover (in_discard && accept_count != 2'd0);
      c_header_at_accept : cover (in_accept && in_hist_header != 0);
    end
  end

endmodule
