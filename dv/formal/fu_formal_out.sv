// =============================================================================
// fu_formal_out.sv
// Formal harness for output buffer and drop rule
// =============================================================================

module fu_formal_out #(
    parameter CANDIDATES    = 4,
    parameter CHECK_STREAM  = 1,
    parameter CHECK_FRAMING = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire [ 5:0] slack0,
    input wire [ 5:0] slack1,
    input wire        sort_start,
    input wire [70:0] sort_descriptor,
    input wire [ 5:0] sort_count,
    input wire [ 5:0] sort_index,
    input wire [46:0] pv_charged_read_data,
    input wire [46:0] puppi_neutral_payload_read_data,
    input wire        out_tready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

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
  // Sorter side, one event per interval
  // ---------------------------------------------------------------------------
  reg  [6:0] since_start;
  reg  [5:0] fill_left;
  reg  [5:0] slack0_q;
  reg  [5:0] slack1_q;

  wire       sort_index_valid = sort_start ? (sort_count != 0) : (fill_left != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= 7'h7F;
      fill_left   <= 6'd0;
    end else begin
      if (sort_start) begin
        since_start <= 7'd1;
      end else if (since_start != 7'h7F) begin
        since_start <= since_start + 1'b1;
      end
      if (sort_start) begin
        fill_left <= (sort_count != 0) ? sort_count - 1'b1 : 6'd0;
      end else if (fill_left != 0) begin
        fill_left <= fill_left - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    slack0_q <= slack0;
    slack1_q <= slack1;
  end

  always @(*) begin
    assume (!sort_start || (rst_n && since_start >= EVENT_INTERVAL));
    assume (!sort_start || sort_count <= CANDIDATES);
    if (!first_cycle) begin
      assume (slack0 == slack0_q);
      assume (slack1 == slack1_q);
    end
  end

  wire [CFG_WIDTH-1:0] csr_config_bank0 = {
    {(CFG_WIDTH - CFG_SLACK_LSB - SLACK_WIDTH) {1'b0}}, slack0, {CFG_SLACK_LSB{1'b0}}
  };
  wire [CFG_WIDTH-1:0] csr_config_bank1 = {
    {(CFG_WIDTH - CFG_SLACK_LSB - SLACK_WIDTH) {1'b0}}, slack1, {CFG_SLACK_LSB{1'b0}}
  };

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire out_charged_read_enable;
  wire [4:0] out_charged_read_address;
  wire [1:0] out_charged_read_bank;
  wire out_neutral_read_enable;
  wire [4:0] out_neutral_read_address;
  wire out_neutral_read_bank;
  wire [63:0] out_tdata;
  wire out_tvalid;
  wire out_tlast;
  wire out_retire;
  wire out_retire_bank;
  wire out_emitted;
  wire out_dropped;
  wire [STATUS_WIDTH-1:0] out_status_set;

  fu_out #(
      .CANDIDATES(CANDIDATES)
  ) u_out (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .csr_config_bank0               (csr_config_bank0),
      .csr_config_bank1               (csr_config_bank1),
      .sort_start                     (sort_start),
      .sort_descriptor                (sort_descriptor),
      .sort_count                     (sort_count),
      .sort_index_valid               (sort_index_valid),
      .sort_index                     (sort_index),
      .pv_charged_read_data           (pv_charged_read_data),
      .puppi_neutral_payload_read_data(puppi_neutral_payload_read_data),
      .out_charged_read_enable        (out_charged_read_enable),
      .out_charged_read_address       (out_charged_read_address),
      .out_charged_read_bank          (out_charged_read_bank),
      .out_neutral_read_enable        (out_neutral_read_enable),
      .out_neutral_read_address       (out_neutral_read_address),
      .out_neutral_read_bank          (out_neutral_read_bank),
      .out_tdata                      (out_tdata),
      .out_tvalid                     (out_tvalid),
      .out_tready                     (out_tready),
      .out_tlast                      (out_tlast),
      .out_retire                     (out_retire),
      .out_retire_bank                (out_retire_bank),
      .out_emitted                    (out_emitted),
      .out_dropped                    (out_dropped),
      .out_status_set                 (out_status_set)
  );

  // ---------------------------------------------------------------------------
  // Output framing
  // ---------------------------------------------------------------------------
  wire        handshake = out_tvalid & out_tready;
  wire        last_handshake = handshake & out_tlast;
  wire [ 5:0] header_count = out_tdata[OUT_HEADER_COUNT_LSB+:OUT_HEADER_COUNT_WIDTH];

  reg         held_q;
  reg         word_handshake_q;
  reg         last_handshake_q;
  reg         inside_event;
  reg  [ 5:0] words_left;
  reg  [63:0] tdata_q;
  reg         tlast_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q           <= 1'b0;
      word_handshake_q <= 1'b0;
      last_handshake_q <= 1'b0;
      inside_event     <= 1'b0;
      words_left       <= 6'd0;
    end else begin
      held_q           <= out_tvalid & ~out_tready;
      word_handshake_q <= handshake & ~out_tlast;
      last_handshake_q <= last_handshake;
      if (handshake) begin
        inside_event <= ~out_tlast;
        words_left   <= inside_event ? words_left - 1'b1 : header_count;
      end
    end
  end

  always @(posedge clk) begin
    tdata_q <= out_tdata;
    tlast_q <= out_tlast;
  end

  // ---------------------------------------------------------------------------
  // Stream rules
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (CHECK_STREAM != 0 && !first_cycle) begin
      a_valid_low_in_reset : assert (rst_n || !out_tvalid);
      a_valid_held : assert (!rst_n || !held_q || out_tvalid);
      a_data_stable : assert (!rst_n || !held_q || (out_tdata == tdata_q && out_tlast == tlast_q));
      a_no_gap_inside_event : assert (!rst_n || !word_handshake_q || out_tvalid);
    end
  end

  // ---------------------------------------------------------------------------
  // Whole events
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (CHECK_FRAMING != 0 && !first_cycle && rst_n) begin
      a_header_first : assert (!out_tvalid || inside_event || out_tdata[HEADER_BIT]);
      a_header_alone : assert (!out_tvalid || inside_event || out_tlast == (header_count == 0));
      a_candidate_word : assert (!out_tvalid || !inside_event || !out_tdata[HEADER_BIT]);
      a_last_after_count : assert (!out_tvalid || !inside_event || out_tlast == (words_left == 1));
      a_retire_cause : assert (out_retire == (out_emitted || out_dropped));
      a_retire_once : assert (!(out_emitted && out_dropped));
      a_emitted_after_last : assert (out_emitted == last_handshake_q);
    end
  end

endmodule
