// =============================================================================
// fu_formal_vtx_bank_sva.sv
// Bank ownership proof as concurrent assertions
// =============================================================================

module fu_formal_vtx_bank_sva #(
    parameter TRACK_LINKS = 18
) (
    input wire clk,
    input wire rst_n
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AGE_WIDTH = 7;
  localparam [AGE_WIDTH-1:0] AGE_LIMIT = {AGE_WIDTH{1'b1}};
  localparam [AGE_WIDTH-1:0] READ_FIRST_AGE = VTX_MERGE_READ_OFFSET - VTX_ACCEPT_OFFSET;
  localparam [AGE_WIDTH-1:0] READ_LAST_AGE = READ_FIRST_AGE + VTX_HIST_WORDS - 1;
  localparam [VTX_HIST_ADDRESS_WIDTH-1:0] LAST_WORD = VTX_HIST_WORDS - 1;

  // The checker is bound into fu_vtx_top and reads its units by name.
  wire in_fill_bank = u_in.in_fill_bank;
  wire in_accept = u_in.in_accept;
  wire in_close = u_in.in_close;
  wire in_close_bank = u_in.in_close_bank;
  wire close_accept_p1 = u_in.close_accept_p1;
  wire [TRACK_LINKS-1:0] frame_start_p1 = u_in.frame_start_p1;
  wire [TRACK_LINKS-1:0] frame_pending = u_in.frame_pending;
  wire merge_read_enable = u_merge.merge_read_enable;
  wire [VTX_HIST_ADDRESS_WIDTH-1:0] merge_read_word = u_merge.merge_read_word;
  wire merge_read_bank = u_merge.merge_read_bank;
  wire [VTX_QUALITY_WIDTH-1:0] csr_quality_min = u_csr.csr_quality_min;
  wire [VTX_PT_WIDTH-1:0] csr_pt_min = u_csr.csr_pt_min;

  // ---------------------------------------------------------------------------
  // Accepted event and its bank
  // ---------------------------------------------------------------------------
  logic accept_q;
  logic [AGE_WIDTH-1:0] accept_age;
  logic accepted_bank;
  logic [VTX_BANKS-1:0] owned;
  logic epoch;
  logic [TRACK_LINKS-1:0] frame_epoch;
  logic [TRACK_LINKS-1:0] mark_p2;
  logic [TRACK_LINKS-1:0] mark_h0;

  wire epoch_next = epoch ^ close_accept_p1;
  wire merge_last_read = merge_read_enable && merge_read_word == LAST_WORD;
  wire reading_due = accept_age >= READ_FIRST_AGE && accept_age <= READ_LAST_AGE;
  wire [AGE_WIDTH-1:0] expected_word = accept_age - READ_FIRST_AGE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q    <= 1'b0;
      accept_age  <= AGE_LIMIT;
      owned       <= '0;
      epoch       <= 1'b0;
      frame_epoch <= '0;
      mark_p2     <= '0;
      mark_h0     <= '0;
    end else begin
      accept_q <= in_accept;
      if (in_accept) begin
        accept_age <= AGE_WIDTH'(1);
      end else if (accept_age != AGE_LIMIT) begin
        accept_age <= accept_age + 1'b1;
      end
      if (in_accept) begin
        owned[in_fill_bank] <= 1'b1;
      end
      if (merge_last_read) begin
        owned[merge_read_bank] <= 1'b0;
      end
      epoch <= epoch_next;
      for (int link = 0; link < TRACK_LINKS; link++) begin
        if (frame_start_p1[link]) begin
          frame_epoch[link] <= epoch_next;
        end
        mark_p2[link] <= frame_start_p1[link] ? epoch_next : frame_epoch[link];
      end
      mark_h0 <= mark_p2;
    end
  end

  logic taken_epoch;
  logic [VTX_HIST_ADDRESS_WIDTH-1:0] read_word_q;
  logic read_bank_q;

  always_ff @(posedge clk) begin
    if (in_accept) begin
      accepted_bank <= in_fill_bank;
    end
    if (close_accept_p1) begin
      taken_epoch <= epoch;
    end
    read_word_q <= merge_read_word;
    read_bank_q <= merge_read_bank;
  end

  // ---------------------------------------------------------------------------
  // Merge reads and event properties
  // ---------------------------------------------------------------------------
  a_merge_not_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_read_enable |-> merge_read_bank != in_fill_bank);

  a_merge_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_read_enable |-> owned[merge_read_bank] && !accept_q);

  a_merge_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_accept |-> ##READ_FIRST_AGE merge_read_enable && merge_read_word == 0
                    && merge_read_bank == accepted_bank);

  a_merge_next_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_read_enable && !merge_last_read |=> merge_read_enable
          && merge_read_word == read_word_q + 1'b1 && merge_read_bank == read_bank_q);

  a_merge_ends :
  assert property (@(posedge clk) disable iff (!rst_n) merge_last_read |=> !merge_read_enable);

  a_merge_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_read_enable |-> reading_due && {1'b0, merge_read_word} == expected_word);

  a_close_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_accept_p1 |-> ##2 in_close && in_close_bank == taken_epoch);

  a_fill_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) in_fill_bank == (epoch ^ in_accept));

  a_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      owned != 2'b00 |-> accept_age <= READ_LAST_AGE);

  // ---------------------------------------------------------------------------
  // Writes and clears of every link
  // ---------------------------------------------------------------------------
  genvar link;
  generate
    for (link = 0; link < TRACK_LINKS; link = link + 1) begin : g_link
      wire object_h0 = g_hist[link].u_hist.in_hist_object;
      wire header_h0 = g_hist[link].u_hist.in_hist_header;
      wire [VTX_PT_WIDTH-1:0] pt_h0 = g_hist[link].u_hist.in_hist_pt;
      wire [VTX_QUALITY_WIDTH-1:0] quality_h0 = g_hist[link].u_hist.in_hist_quality;
      wire [VTX_HIST_ADDRESS_WIDTH-1:0] word_h0 = g_hist[link].u_hist.in_hist_word;
      wire select_h0 = object_h0 && quality_h0 >= csr_quality_min && pt_h0 >= csr_pt_min;
      wire op_valid = g_hist[link].u_hist.op_valid_h1;
      wire op_bank = g_hist[link].u_hist.op_bank_h1;
      wire [VTX_HIST_ADDRESS_WIDTH-1:0] write_address = g_hist[link].u_hist.op_word_h1;
      wire [1:0] bank_write = {
        g_hist[link].u_hist.g_bank[1].bank_write, g_hist[link].u_hist.g_bank[0].bank_write
      };
      wire frame_open = u_in.g_frame[link].u_frame.frame_open;

      logic issued_valid;
      logic issued_bank;
      logic [VTX_HIST_ADDRESS_WIDTH-1:0] issued_word;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          issued_valid <= 1'b0;
        end else begin
          issued_valid <= select_h0;
        end
      end

      always_ff @(posedge clk) begin
        issued_bank <= in_fill_bank;
        issued_word <= word_h0;
      end

      a_write_issued :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_write != 2'b00 |-> issued_valid && bank_write == (2'b01 << issued_bank)
                                  && write_address == issued_word);

      a_issued_lands :
      assert property (@(posedge clk) disable iff (!rst_n)
          select_h0 ##1 !(header_h0 && in_fill_bank == issued_bank) |-> bank_write != 2'b00);

      a_read_no_write_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          merge_read_enable |-> !(op_valid && op_bank == merge_read_bank));

      a_no_write_owned :
      assert property (@(posedge clk) disable iff (!rst_n)
          (bank_write & owned) != 2'b00 |-> accept_q);

      a_no_clear_owned :
      assert property (@(posedge clk) disable iff (!rst_n) header_h0 |-> !owned[in_fill_bank]);

      a_word_epoch :
      assert property (@(posedge clk) disable iff (!rst_n)
          object_h0 || header_h0 |-> in_fill_bank == mark_h0[link]);

      a_frame_epoch :
      assert property (@(posedge clk) disable iff (!rst_n)
          frame_open || frame_pending[link] |-> frame_epoch[link] == epoch);
    end
  endgenerate

endmodule

bind fu_vtx_top fu_formal_vtx_bank_sva #(
    .TRACK_LINKS(TRACK_LINKS)
) u_formal_bank_sva (
    .clk  (clk),
    .rst_n(rst_n_sync)
);
