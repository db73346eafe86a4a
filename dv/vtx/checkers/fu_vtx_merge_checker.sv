// =============================================================================
// fu_vtx_merge_checker.sv
// Bound assertions for the histogram merge
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_merge_checker #(
    parameter TRACK_LINKS  = `FU_VTX_TRACK_LINKS,
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    clk,
    rst_n,
    in_close,
    in_close_bank,
    in_close_event_id,
    in_close_flags,
    in_close_window,
    in_close_vertex_min_sum,
    in_close_output_mode,
    hist_read_data,
    hist_saturate,
    merge_read_enable,
    merge_read_word,
    merge_read_bank,
    merge_group_valid,
    merge_group_first,
    merge_group_last,
    merge_group_bins,
    merge_event_id,
    merge_flags,
    merge_window,
    merge_vertex_min_sum,
    merge_output_mode
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MODE_BUS_WIDTH = OUTPUT_LINKS * VTX_MODE_WIDTH;
  localparam BINS_WIDTH = VTX_LANES * VTX_GLOBAL_WIDTH;
  localparam READ_DELAY = VTX_MERGE_READ_OFFSET - VTX_CLOSE_OFFSET;
  localparam GROUP_DELAY = VTX_MERGE_GROUP_OFFSET - VTX_CLOSE_OFFSET;
  localparam DATA_DELAY = VTX_MERGE_GROUP_OFFSET - VTX_MERGE_READ_OFFSET - 1;
  localparam LAST_WORD = VTX_HIST_WORDS - 1;
  localparam DESCRIPTOR_WIDTH = VTX_EVENT_ID_WIDTH + VTX_FRONT_FLAG_WIDTH + VTX_WINDOW_WIDTH
                              + VTX_SUM_WIDTH + MODE_BUS_WIDTH + 1;
  localparam OUTPUT_DESCRIPTOR_WIDTH = VTX_EVENT_ID_WIDTH + VTX_FLAG_WIDTH + VTX_WINDOW_WIDTH
                                     + VTX_SUM_WIDTH + MODE_BUS_WIDTH;

  input logic clk;
  input logic rst_n;
  input logic in_close;
  input logic in_close_bank;
  input logic [VTX_EVENT_ID_WIDTH-1:0] in_close_event_id;
  input logic [VTX_FRONT_FLAG_WIDTH-1:0] in_close_flags;
  input logic [VTX_WINDOW_WIDTH-1:0] in_close_window;
  input logic [VTX_SUM_WIDTH-1:0] in_close_vertex_min_sum;
  input logic [MODE_BUS_WIDTH-1:0] in_close_output_mode;
  input logic [TRACK_LINKS*VTX_HIST_WORD_WIDTH-1:0] hist_read_data;
  input logic [TRACK_LINKS*VTX_BANKS-1:0] hist_saturate;
  input logic merge_read_enable;
  input logic [VTX_HIST_ADDRESS_WIDTH-1:0] merge_read_word;
  input logic merge_read_bank;
  input logic merge_group_valid;
  input logic merge_group_first;
  input logic merge_group_last;
  input logic [BINS_WIDTH-1:0] merge_group_bins;
  input logic [VTX_EVENT_ID_WIDTH-1:0] merge_event_id;
  input logic [VTX_FLAG_WIDTH-1:0] merge_flags;
  input logic [VTX_WINDOW_WIDTH-1:0] merge_window;
  input logic [VTX_SUM_WIDTH-1:0] merge_vertex_min_sum;
  input logic [MODE_BUS_WIDTH-1:0] merge_output_mode;

  // ---------------------------------------------------------------------------
  // Close strobes
  // ---------------------------------------------------------------------------
  integer                   close_gap;
  logic                     close_seen;
  logic                     close_bank_q;
  logic   [GROUP_DELAY-1:0] close_history;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_gap     <= 0;
      close_seen    <= 1'b0;
      close_bank_q  <= 1'b0;
      close_history <= '0;
    end else begin
      close_gap     <= in_close ? 1 : close_gap + 1;
      close_history <= {close_history[GROUP_DELAY-2:0], in_close};
      if (in_close) begin
        close_seen   <= 1'b1;
        close_bank_q <= in_close_bank;
      end
    end
  end

  wire [DESCRIPTOR_WIDTH-1:0] close_descriptor = {
    in_close_bank,
    in_close_event_id,
    in_close_flags,
    in_close_window,
    in_close_vertex_min_sum,
    in_close_output_mode
  };

  // The merge takes the descriptor from fu_vtx_in at group 0, six cycles
  // after the strobe, so the descriptor must hold between strobes.
  a_close_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_close && close_seen |-> close_gap >= VTX_EVENT_INTERVAL);

  logic [DESCRIPTOR_WIDTH-1:0] close_descriptor_q;

  always @(posedge clk) begin
    close_descriptor_q <= close_descriptor;
  end

  a_close_descriptor_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_seen && !in_close |-> close_descriptor == close_descriptor_q);

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  a_read_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_close |-> ##READ_DELAY merge_read_enable && merge_read_word == '0);

  a_read_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_read_enable && merge_read_word == '0 |-> close_history[READ_DELAY-1]);

  logic                              read_enable_q;
  logic [VTX_HIST_ADDRESS_WIDTH-1:0] read_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_enable_q <= 1'b0;
      read_word_q   <= '0;
    end else begin
      read_enable_q <= merge_read_enable;
      read_word_q   <= merge_read_word;
    end
  end

  a_read_next_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_enable_q && read_word_q != LAST_WORD |->
      merge_read_enable && merge_read_word == read_word_q + 1'b1);

  a_read_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_read_enable && merge_read_word == LAST_WORD |=> !merge_read_enable);

  a_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_read_enable |-> merge_read_bank == close_bank_q);

  // ---------------------------------------------------------------------------
  // Group strobes
  // ---------------------------------------------------------------------------
  a_group_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_close |-> ##GROUP_DELAY merge_group_valid && merge_group_first);

  a_group_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_group_first |-> close_history[GROUP_DELAY-1]);

  a_group_marks_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_group_first || merge_group_last |-> merge_group_valid);

  a_group_first_not_last :
  assert property (@(posedge clk) disable iff (!rst_n) !(merge_group_first && merge_group_last));

  a_group_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_group_valid && !merge_group_last |=> merge_group_valid && !merge_group_first);

  a_group_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_group_valid && merge_group_last |=> !merge_group_valid);

  a_group_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_group_first |-> ##LAST_WORD merge_group_last);

  // ---------------------------------------------------------------------------
  // Sums
  // ---------------------------------------------------------------------------
  // Each lane's sum of the read data is formed here directly and delayed to
  // the group cycle.
  logic [BINS_WIDTH-1:0] data_sum;
  logic [BINS_WIDTH-1:0] data_sum_delay[0:DATA_DELAY-1];

  always @(*) begin
    for (int lane = 0; lane < VTX_LANES; lane++) begin
      int total;
      total = 0;
      for (int link = 0; link < TRACK_LINKS; link++) begin
        int offset;
        offset = link * VTX_HIST_WORD_WIDTH + lane * VTX_PARTIAL_WIDTH;
        total += int'(hist_read_data[offset+:VTX_PARTIAL_WIDTH]);
      end
      data_sum[lane*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH] = VTX_GLOBAL_WIDTH'(total);
    end
  end

  always @(posedge clk) begin
    data_sum_delay[0] <= data_sum;
    for (int stage = 1; stage < DATA_DELAY; stage++) begin
      data_sum_delay[stage] <= data_sum_delay[stage-1];
    end
  end

  a_group_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_group_valid |-> merge_group_bins == data_sum_delay[DATA_DELAY-1])
  else
    $error(
        "fu_vtx_merge %m: group bins %h, expected %h",
        merge_group_bins,
        data_sum_delay[DATA_DELAY-1]
    );

  a_last_group_upper_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_group_last |-> merge_group_bins[BINS_WIDTH-1:VTX_GLOBAL_WIDTH] == '0);

  // ---------------------------------------------------------------------------
  // Event descriptor
  // ---------------------------------------------------------------------------
  logic [TRACK_LINKS-1:0] bank_saturate;

  always @(*) begin
    for (int link = 0; link < TRACK_LINKS; link++) begin
      bank_saturate[link] = hist_saturate[link*VTX_BANKS+int'(merge_read_bank)];
    end
  end

  wire [OUTPUT_DESCRIPTOR_WIDTH-1:0] output_descriptor = {
    merge_event_id, merge_flags, merge_window, merge_vertex_min_sum, merge_output_mode
  };

  logic [TRACK_LINKS-1:0] bank_saturate_q;
  logic [OUTPUT_DESCRIPTOR_WIDTH-1:0] output_descriptor_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_saturate_q     <= '0;
      output_descriptor_q <= '0;
    end else begin
      bank_saturate_q     <= bank_saturate;
      output_descriptor_q <= output_descriptor;
    end
  end

  a_saturate_final_during_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_read_enable && read_enable_q |-> bank_saturate == bank_saturate_q);

  a_descriptor_at_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_group_first |->
      merge_event_id == in_close_event_id
      && merge_flags[VTX_FRONT_FLAG_WIDTH-1:0] == in_close_flags
      && merge_flags[VTX_FLAG_HIST_SATURATE] == (|bank_saturate)
      && merge_window == in_close_window
      && merge_vertex_min_sum == in_close_vertex_min_sum
      && merge_output_mode == in_close_output_mode);

  a_no_vertex_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_flags[VTX_FLAG_NO_VERTEX]);

  a_descriptor_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      !merge_group_first |-> output_descriptor == output_descriptor_q);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_saturated_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      merge_group_first && merge_flags[VTX_FLAG_HIST_SATURATE]);

  c_bank_one :
  cover property (@(posedge clk) disable iff (!rst_n) merge_read_enable && merge_read_bank);

endmodule

bind fu_vtx_merge fu_vtx_merge_checker #(
    .TRACK_LINKS (TRACK_LINKS),
    .OUTPUT_LINKS(OUTPUT_LINKS)
) u_checker (.*);
