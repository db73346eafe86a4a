// =============================================================================
// fu_vtx_centroid_checker.sv
// Bound assertions for the vertex centroid
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_centroid_checker #(
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    input wire                                           clk,
    input wire                                           rst_n,
    input wire                                           peak_done,
    input wire [                                    1:0] peak_valid,
    input wire [                 VTX_POSITION_WIDTH-1:0] peak_position0,
    input wire [                 VTX_POSITION_WIDTH-1:0] peak_position1,
    input wire [                      VTX_SUM_WIDTH-1:0] peak_sum0,
    input wire [                      VTX_SUM_WIDTH-1:0] peak_sum1,
    input wire [VTX_WINDOW_MAXIMUM*VTX_GLOBAL_WIDTH-1:0] peak_bins0,
    input wire [VTX_WINDOW_MAXIMUM*VTX_GLOBAL_WIDTH-1:0] peak_bins1,
    input wire [                 VTX_EVENT_ID_WIDTH-1:0] peak_event_id,
    input wire [                     VTX_FLAG_WIDTH-1:0] peak_flags,
    input wire [                   VTX_WINDOW_WIDTH-1:0] peak_window,
    input wire [        OUTPUT_LINKS*VTX_MODE_WIDTH-1:0] peak_output_mode,
    input wire                                           centroid_done,
    input wire [                                    1:0] centroid_valid,
    input wire [                       VTX_Z0_WIDTH-1:0] centroid_z0_0,
    input wire [                       VTX_Z0_WIDTH-1:0] centroid_z0_1,
    input wire [                      VTX_SUM_WIDTH-1:0] centroid_sum0,
    input wire [                      VTX_SUM_WIDTH-1:0] centroid_sum1,
    input wire [                 VTX_EVENT_ID_WIDTH-1:0] centroid_event_id,
    input wire [                     VTX_FLAG_WIDTH-1:0] centroid_flags,
    input wire [        OUTPUT_LINKS*VTX_MODE_WIDTH-1:0] centroid_output_mode
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DONE_DELAY = VTX_CENTROID_DONE_OFFSET - VTX_PEAK_DONE_OFFSET;

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  integer peak_age;
  reg     peak_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_age  <= 0;
      peak_seen <= 1'b0;
    end else begin
      peak_age <= peak_done ? 1 : peak_age + 1;
      if (peak_done) begin
        peak_seen <= 1'b1;
      end
    end
  end

  a_done_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      centroid_done == (peak_seen && peak_age == DONE_DELAY));

  // The peak results must hold until the centroid has taken them.
  a_peak_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      peak_done && peak_seen |-> peak_age > DONE_DELAY);

  a_results_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !centroid_done |-> $stable(
      centroid_valid
  ) && $stable(
      centroid_z0_0
  ) && $stable(
      centroid_z0_1
  ) && $stable(
      centroid_sum0
  ) && $stable(
      centroid_sum1
  ) && $stable(
      centroid_event_id
  ) && $stable(
      centroid_flags
  ) && $stable(
      centroid_output_mode
  ));

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  a_descriptor_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      centroid_done |-> centroid_valid == peak_valid && centroid_event_id == peak_event_id
                        && centroid_flags == peak_flags && centroid_output_mode == peak_output_mode);

  a_sums_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      centroid_done |-> centroid_sum0 == (peak_valid[0] ? peak_sum0 : '0)
                        && centroid_sum1 == (peak_valid[1] ? peak_sum1 : '0));

  a_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      centroid_done |-> (peak_valid[0] || centroid_z0_0 == '0) && (peak_valid[1] || centroid_z0_1 == '0));

  // Integer rule of the datasheet, with the reciprocal from its formula
  function automatic integer expected_z0(input integer position, input integer sum,
                                         input [VTX_WINDOW_MAXIMUM*VTX_GLOBAL_WIDTH-1:0] window);
    longint moment;
    longint reciprocal;
    longint divisor;
    integer fraction;
    integer exponent;
    integer normal;
    integer offset;
    integer z8;
    integer z;
    begin
      moment = 0;
      for (offset = 1; offset < VTX_WINDOW_MAXIMUM; offset = offset + 1) begin
        moment = moment + longint'(offset) * longint'(window[offset*VTX_GLOBAL_WIDTH+:VTX_GLOBAL_WIDTH]);
      end
      exponent = 0;
      for (offset = 0; offset < VTX_SUM_WIDTH; offset = offset + 1) begin
        if (((sum >> offset) & 1) != 0) exponent = offset;
      end
      normal = (exponent <= 8) ? (sum << (8 - exponent)) : (sum >> (exponent - 8));
      divisor = 2 * (longint'(normal) - 256) + 513;
      reciprocal = ((longint'(1) << 25) + divisor) / (2 * divisor);
      fraction = int'((moment * reciprocal) >>> (exponent + 10));
      z8 = 32 * position - 4084 + fraction;
      z = (z8 + 4) >>> 3;
      if (z > 511) z = 511;
      if (z < -511) z = -511;
      expected_z0 = z;
    end
  endfunction

  wire signed [31:0] z0_0 = 32'(signed'(centroid_z0_0));
  wire signed [31:0] z0_1 = 32'(signed'(centroid_z0_1));
  wire signed [31:0] expected_0 = expected_z0(int'(peak_position0), int'(peak_sum0), peak_bins0);
  wire signed [31:0] expected_1 = expected_z0(int'(peak_position1), int'(peak_sum1), peak_bins1);

  // Independent of the rule, z0 lies within the centres of the window's bins.
  wire signed [31:0] lowest_0 = 4 * int'(peak_position0) - 510;
  wire signed [31:0] lowest_1 = 4 * int'(peak_position1) - 510;
  wire signed [31:0] highest_0 = lowest_0 + 4 * (int'(peak_window) - 1);
  wire signed [31:0] highest_1 = lowest_1 + 4 * (int'(peak_window) - 1);

  a_z0_0_rule :
  assert property (@(posedge clk) disable iff (!rst_n) centroid_done && peak_valid[0] |-> z0_0 == expected_0);

  a_z0_1_rule :
  assert property (@(posedge clk) disable iff (!rst_n) centroid_done && peak_valid[1] |-> z0_1 == expected_1);

  a_z0_0_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      centroid_done && peak_valid[0] |-> z0_0 >= lowest_0 && z0_0 <= highest_0);

  a_z0_1_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      centroid_done && peak_valid[1] |-> z0_1 >= lowest_1 && z0_1 <= highest_1);

endmodule

bind fu_vtx_centroid fu_vtx_centroid_checker #(.OUTPUT_LINKS(OUTPUT_LINKS)) u_checker (.*);
