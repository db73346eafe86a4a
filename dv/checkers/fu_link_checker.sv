// =============================================================================
// fu_link_checker.sv
// Linker schedule, result and ownership assertions
// =============================================================================

module fu_link_checker #(
    parameter TRACKS     = 30,
    parameter HADRONIC   = 20,
    parameter EM         = 15,
    parameter MUONS      = 4,
    parameter LINK_LANES = 20
) (
    clk,
    rst_n,
    in_close,
    in_descriptor,
    link_track_read_enable,
    link_track_read_address,
    link_track_read_bank,
    link_start,
    link_descriptor,
    link_result_valid,
    link_result_index,
    link_result_cluster_valid,
    link_result_cluster,
    link_result_em,
    link_result_muon,
    sequence_active,
    buffer_write_enable,
    buffer_write_address,
    buffer_read_enable,
    buffer_read_address,
    muon_linked_valid,
    muon_linked_track
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PASS_CYCLES = 30;
  localparam PASSES = (EM + MUONS + LINK_LANES - 1) / LINK_LANES + (HADRONIC + LINK_LANES - 1) / LINK_LANES;
  localparam LAST_PASS_START = LINK_START_OFFSET - 8;
  localparam PASS_STRIDE = LAST_PASS_START / (PASSES - 1);
  localparam LONG_PASS_START = (PASSES - 2) * PASS_STRIDE;
  localparam READ_CYCLES = LAST_PASS_START + PASS_CYCLES;
  localparam EM_BASE = 20;
  localparam BUFFER_ADDRESS_WIDTH = $clog2(TRACKS);
  localparam GAP_WIDTH = 8;

  input logic clk;
  input logic rst_n;
  input logic in_close;
  input logic [DESC_WIDTH-1:0] in_descriptor;
  input logic link_track_read_enable;
  input logic [TRACK_INDEX_WIDTH-1:0] link_track_read_address;
  input logic link_track_read_bank;
  input logic link_start;
  input logic [DESC_WIDTH-1:0] link_descriptor;
  input logic link_result_valid;
  input logic [TRACK_INDEX_WIDTH-1:0] link_result_index;
  input logic link_result_cluster_valid;
  input logic [CLUSTER_INDEX_WIDTH-1:0] link_result_cluster;
  input logic link_result_em;
  input logic link_result_muon;
  input logic sequence_active;
  input logic buffer_write_enable;
  input logic [BUFFER_ADDRESS_WIDTH-1:0] buffer_write_address;
  input logic buffer_read_enable;
  input logic [BUFFER_ADDRESS_WIDTH-1:0] buffer_read_address;
  input logic [MUONS-1:0] muon_linked_valid;
  input logic [MUONS*TRACK_INDEX_WIDTH-1:0] muon_linked_track;

  // ---------------------------------------------------------------------------
  // Event tracking
  // ---------------------------------------------------------------------------
  logic                         close_seen;
  logic [        GAP_WIDTH-1:0] close_gap;
  logic [       DESC_WIDTH-1:0] close_descriptor;
  logic [       DESC_WIDTH-1:0] result_descriptor;
  logic [                  6:0] read_offset;
  logic                         read_window;
  logic [                  5:0] result_remaining;
  logic [TRACK_INDEX_WIDTH-1:0] result_expected;
  logic [   MUON_COUNT_WIDTH:0] result_muons;
  logic [  LINK_START_OFFSET:1] close_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_seen  <= 1'b0;
      close_gap   <= '0;
      read_offset <= '0;
      read_window <= 1'b0;
    end else if (in_close) begin
      close_seen  <= 1'b1;
      close_gap   <= 8'd1;
      read_offset <= 7'd1;
      read_window <= 1'b1;
    end else begin
      if (close_gap != '1) close_gap <= close_gap + 1'b1;
      if (read_window) begin
        read_offset <= read_offset + 1'b1;
        if (read_offset == READ_CYCLES - 1) read_window <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) close_history <= '0;
    else close_history <= {close_history[LINK_START_OFFSET-1:1], in_close};
  end

  always_ff @(posedge clk) begin
    if (in_close) close_descriptor <= in_descriptor;
    if (link_start) result_descriptor <= link_descriptor;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_remaining <= '0;
      result_expected  <= '0;
      result_muons     <= '0;
    end else if (link_start) begin
      result_remaining <= TRACKS[5:0] - 1'b1;
      result_expected  <= 5'd1;
      result_muons     <= {{MUON_COUNT_WIDTH{1'b0}}, link_result_muon};
    end else if (result_remaining != 0) begin
      result_remaining <= result_remaining - 1'b1;
      result_expected  <= result_expected + 1'b1;
      result_muons     <= result_muons + link_result_muon;
    end
  end

  wire result_window = link_start | (result_remaining != 0);
  // Only the mode and the counts of the descriptor are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DESC_WIDTH-1:0] window_descriptor = link_start ? link_descriptor : result_descriptor;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MODE_WIDTH-1:0] window_mode = window_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
  wire [TRACK_COUNT_WIDTH-1:0] window_tracks = window_descriptor[DESC_TRACK_COUNT_LSB+:TRACK_COUNT_WIDTH];
  wire [CLUSTER_INDEX_WIDTH-1:0] window_hadronic = CLUSTER_INDEX_WIDTH'(
      window_descriptor[DESC_HADRONIC_COUNT_LSB+:HADRONIC_COUNT_WIDTH]);
  wire [CLUSTER_INDEX_WIDTH-1:0] window_em = CLUSTER_INDEX_WIDTH'(
      window_descriptor[DESC_EM_COUNT_LSB+:EM_COUNT_WIDTH]);
  wire [MUON_COUNT_WIDTH:0] window_muon_count = (MUON_COUNT_WIDTH + 1)'(
      window_descriptor[DESC_MUON_COUNT_LSB+:MUON_COUNT_WIDTH]);
  wire [TRACK_INDEX_WIDTH-1:0] window_index = link_start ? '0 : result_expected;
  // Passes start PASS_STRIDE apart, and the one before the last runs up to
  // the start of the last
  wire [TRACK_INDEX_WIDTH-1:0] read_slot = in_close ? '0
      : (read_offset >= LAST_PASS_START) ? TRACK_INDEX_WIDTH'(read_offset - LAST_PASS_START)
      : (read_offset >= LONG_PASS_START) ? TRACK_INDEX_WIDTH'(read_offset - LONG_PASS_START)
      : TRACK_INDEX_WIDTH'(read_offset % PASS_STRIDE);
  wire read_due = in_close | (read_window & (read_slot < TRACKS));
  wire read_bank = in_close ? in_descriptor[DESC_SLOT4_LSB] : close_descriptor[DESC_SLOT4_LSB];

  function automatic logic muons_exclusive(input logic [MUONS-1:0] keep,
                                           input logic [MUONS*TRACK_INDEX_WIDTH-1:0] track);
    muons_exclusive = 1'b1;
    for (int muon = 0; muon < MUONS; muon++) begin
      for (int other = muon + 1; other < MUONS; other++) begin
        if (keep[muon] && keep[other] &&
            track[muon*TRACK_INDEX_WIDTH+:TRACK_INDEX_WIDTH] == track[other*TRACK_INDEX_WIDTH+:TRACK_INDEX_WIDTH])
          muons_exclusive = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  a_close_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_close |-> !close_seen || close_gap >= EVENT_INTERVAL);

  a_lanes_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_close |-> !sequence_active);

  a_start_offset :
  assert property (@(posedge clk) disable iff (!rst_n) link_start == close_history[LINK_START_OFFSET]);

  a_start_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) link_start |-> link_descriptor == close_descriptor);

  // ---------------------------------------------------------------------------
  // Track store reads
  // ---------------------------------------------------------------------------
  a_read_due :
  assert property (@(posedge clk) disable iff (!rst_n) link_track_read_enable == read_due);

  a_read_address :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_track_read_enable |-> link_track_read_address == read_slot);

  a_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) link_track_read_enable |-> link_track_read_bank == read_bank);

  a_buffer_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   buffer_write_enable && buffer_read_enable |-> buffer_write_address != buffer_read_address);

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  a_result_window :
  assert property (@(posedge clk) disable iff (!rst_n) link_result_valid |-> result_window);

  a_result_index :
  assert property (@(posedge clk) disable iff (!rst_n) result_window |-> link_result_index == window_index);

  a_result_count :
  assert property (@(posedge clk) disable iff (!rst_n) link_result_valid |-> link_result_index < window_tracks);

  a_result_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_result_valid |-> window_mode == MODE_BARREL || window_mode == MODE_ENDCAP);

  a_cluster_valid :
  assert property (@(posedge clk) disable iff (!rst_n) link_result_cluster_valid |-> link_result_valid);

  a_em_cluster :
  assert property (@(posedge clk) disable iff (!rst_n) link_result_em |-> link_result_cluster_valid);

  a_muon_valid :
  assert property (@(posedge clk) disable iff (!rst_n) link_result_muon |-> link_result_valid);

  a_muon_barrel :
  assert property (@(posedge clk) disable iff (!rst_n) link_result_muon |-> window_mode == MODE_BARREL);

  a_cluster_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_result_cluster_valid |->
                   (link_result_cluster < HADRONIC && link_result_cluster < window_hadronic)
                   || (link_result_cluster >= EM_BASE && link_result_cluster < EM_BASE + EM
                       && link_result_cluster - EM_BASE < window_em));

  a_em_barrel :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_result_cluster_valid && window_mode == MODE_BARREL |->
                   link_result_em == (link_result_cluster >= EM_BASE));

  a_em_endcap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_result_cluster_valid && window_mode == MODE_ENDCAP |-> link_result_cluster < EM_BASE);

  a_muon_total :
  assert property (@(posedge clk) disable iff (!rst_n)
                   result_remaining == 1 |-> result_muons + link_result_muon <= window_muon_count);

  // ---------------------------------------------------------------------------
  // Muon arbitration
  // ---------------------------------------------------------------------------
  a_muon_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) muons_exclusive(
      muon_linked_valid, muon_linked_track
  ));

  a_muon_linked_count :
  assert property (@(posedge clk) disable iff (!rst_n) link_start |-> $countones(
      muon_linked_valid
  ) <= link_descriptor[DESC_MUON_COUNT_LSB+:MUON_COUNT_WIDTH]);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_em_link :
  cover property (@(posedge clk) disable iff (!rst_n) link_result_em && link_result_cluster >= EM_BASE);

  c_merged_em_link :
  cover property (@(posedge clk) disable iff (!rst_n) link_result_em && link_result_cluster < EM_BASE);

  c_muon_link :
  cover property (@(posedge clk) disable iff (!rst_n) link_result_muon);

  c_muon_unlinked :
  cover property (@(posedge clk) disable iff (!rst_n)
                  link_start && muon_linked_valid != '0
                  && $countones(
      muon_linked_valid
  ) < link_descriptor[DESC_MUON_COUNT_LSB+:MUON_COUNT_WIDTH]);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) in_close && close_seen && close_gap == EVENT_INTERVAL);

endmodule

bind fu_link fu_link_checker #(
    .TRACKS    (TRACKS),
    .HADRONIC  (HADRONIC),
    .EM        (EM),
    .MUONS     (MUONS),
    .LINK_LANES(LINK_LANES)
) u_checker (.*);
