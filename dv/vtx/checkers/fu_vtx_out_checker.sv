// =============================================================================
// fu_vtx_out_checker.sv
// Bound assertions for the vertex output links
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_out_checker #(
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   centroid_done,
    input wire [                            1:0] centroid_valid,
    input wire [               VTX_Z0_WIDTH-1:0] centroid_z0_0,
    input wire [               VTX_Z0_WIDTH-1:0] centroid_z0_1,
    input wire [              VTX_SUM_WIDTH-1:0] centroid_sum0,
    input wire [              VTX_SUM_WIDTH-1:0] centroid_sum1,
    input wire [         VTX_EVENT_ID_WIDTH-1:0] centroid_event_id,
    input wire [             VTX_FLAG_WIDTH-1:0] centroid_flags,
    input wire [OUTPUT_LINKS*VTX_MODE_WIDTH-1:0] centroid_output_mode,
    input wire [OUTPUT_LINKS*VTX_WORD_WIDTH-1:0] vertex_tdata,
    input wire [               OUTPUT_LINKS-1:0] vertex_tvalid,
    input wire [               OUTPUT_LINKS-1:0] vertex_tlast,
    input wire                                   out_event_done,
    input wire [         VTX_EVENT_ID_WIDTH-1:0] out_event_id,
    input wire [             VTX_FLAG_WIDTH-1:0] out_event_flags,
    input wire [       VTX_OUT_VERTEX_WIDTH-1:0] out_event_vertex,
    input wire [              VTX_SUM_WIDTH-1:0] out_event_sum0,
    input wire [              VTX_SUM_WIDTH-1:0] out_event_sum1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HEADER_DELAY = VTX_OUT_HEADER_OFFSET - VTX_CENTROID_DONE_OFFSET;
  localparam VERTEX_DELAY = VTX_LATENCY - VTX_CENTROID_DONE_OFFSET;

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  integer centroid_age;
  reg     centroid_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centroid_age  <= 0;
      centroid_seen <= 1'b0;
    end else begin
      centroid_age <= centroid_done ? 1 : centroid_age + 1;
      if (centroid_done) begin
        centroid_seen <= 1'b1;
      end
    end
  end

  wire header_cycle = centroid_seen && (centroid_age == HEADER_DELAY);
  wire vertex_cycle = centroid_seen && (centroid_age == VERTEX_DELAY);

  // The synchronized reset changes just after a rising edge and clears the
  // output flops at once, so every edge that samples it low sees them clear.
  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> vertex_tvalid == '0 && vertex_tlast == '0);

  a_valid_in_frame_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      vertex_tvalid == {OUTPUT_LINKS{header_cycle || vertex_cycle}});

  a_last_on_vertex_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      vertex_tlast == {OUTPUT_LINKS{vertex_cycle}});

  a_event_done :
  assert property (@(posedge clk) disable iff (!rst_n) out_event_done == vertex_cycle);

  // The centroid results hold until the frame has left.
  a_centroid_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      centroid_done && centroid_seen |-> centroid_age > VERTEX_DELAY);

  // ---------------------------------------------------------------------------
  // Words
  // ---------------------------------------------------------------------------
  wire [VTX_OUT_VERTEX_WIDTH-1:0] expected_vertex = {
    centroid_valid[1], centroid_z0_1, 5'b00000, centroid_valid[0], centroid_z0_0
  };

  genvar link;
  generate
    for (link = 0; link < OUTPUT_LINKS; link = link + 1) begin : g_link
      wire [VTX_WORD_WIDTH-1:0] word = vertex_tdata[link*VTX_WORD_WIDTH+:VTX_WORD_WIDTH];
      wire [VTX_WORD_WIDTH-1:0] expected_header = {
        1'b1,
        1'b0,
        centroid_sum1,
        centroid_sum0,
        centroid_flags,
        centroid_output_mode[link*VTX_MODE_WIDTH+:VTX_MODE_WIDTH],
        centroid_event_id
      };

      a_header_word :
      assert property (@(posedge clk) disable iff (!rst_n) header_cycle |-> word == expected_header);

      a_vertex_word :
      assert property (@(posedge clk) disable iff (!rst_n)
          vertex_cycle |-> word == {{(VTX_WORD_WIDTH - VTX_OUT_VERTEX_WIDTH) {1'b0}}, expected_vertex});
    end
  endgenerate

  a_event_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_event_done |-> out_event_id == centroid_event_id && out_event_flags == centroid_flags
                         && out_event_vertex == expected_vertex && out_event_sum0 == centroid_sum0
                         && out_event_sum1 == centroid_sum1);

endmodule

bind fu_vtx_out fu_vtx_out_checker #(.OUTPUT_LINKS(OUTPUT_LINKS)) u_checker (.*);
