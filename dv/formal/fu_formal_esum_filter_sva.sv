// =============================================================================
// fu_formal_esum_filter_sva.sv
// Track sum update filter properties as concurrent assertions
// =============================================================================
`include "fu_defaults.vh"

module fu_formal_esum_filter_sva #(
    parameter TRACKS = `FU_TRACKS
) (
    input wire        clk,
    input wire        rst_n,
    input wire        link_start,
    input wire [70:0] link_descriptor,
    input wire        link_result_valid,
    input wire [50:0] link_result_record,
    input wire        link_result_cluster_valid,
    input wire [ 5:0] link_result_cluster,
    input wire        link_result_muon,
    input wire        accumulate_valid_r,
    input wire        accumulate_bank_r,
    input wire [ 5:0] accumulate_cluster_r,
    input wire [15:0] accumulate_pt_r,
    input wire        handover,
    input wire        scan_active
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AGE_WIDTH = 7;
  localparam [AGE_WIDTH-1:0] AGE_LIMIT = {AGE_WIDTH{1'b1}};

  // ---------------------------------------------------------------------------
  // Updates by the datasheet
  // ---------------------------------------------------------------------------
  reg [ AGE_WIDTH-1:0] event_age;
  reg [MODE_WIDTH-1:0] event_mode;
  reg                  event_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_age <= AGE_LIMIT;
    end else if (link_start) begin
      event_age <= 1;
    end else if (event_age != AGE_LIMIT) begin
      event_age <= event_age + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (link_start) begin
      event_mode <= link_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
      event_bank <= link_descriptor[DESC_SLOT4_LSB];
    end
  end

  wire in_window = link_start || event_age < TRACKS;
  wire [MODE_WIDTH-1:0] window_mode = link_start ? link_descriptor[DESC_MODE_LSB+:MODE_WIDTH]
                                                 : event_mode;
  wire window_bank = link_start ? link_descriptor[DESC_SLOT4_LSB] : event_bank;
  wire window_sums = window_mode == MODE_BARREL || window_mode == MODE_ENDCAP;
  wire adds = in_window && window_sums && link_result_valid && link_result_cluster_valid
           && !link_result_muon;

  // ---------------------------------------------------------------------------
  // One update for each result that adds
  // ---------------------------------------------------------------------------
  a_update_when_adds :
  assert property (@(posedge clk) disable iff (!rst_n)
      adds |=> accumulate_valid_r
            && accumulate_bank_r == $past(
      window_bank
  ) && accumulate_cluster_r == $past(
      link_result_cluster
  ) && accumulate_pt_r == $past(
      link_result_record[TRACK_RECORD_PT_LSB+:PT_WIDTH]
  ));

  a_no_other_update :
  assert property (@(posedge clk) disable iff (!rst_n) !adds |=> !accumulate_valid_r);

  a_scan_before_handover :
  assert property (@(posedge clk) disable iff (!rst_n) handover |-> !scan_active);

  wire unused_bits = &{1'b0, link_result_record[TRACK_RECORD_WIDTH-1:PT_WIDTH]};

endmodule

bind fu_esum fu_formal_esum_filter_sva #(.TRACKS(TRACKS)) u_formal_filter_sva (.*);
