// =============================================================================
// fu_vtx_out.v
// Vertex frame on every output link at fixed latency
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_out #(
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    input wire clk,
    input wire rst_n,

    input wire                                   centroid_done,
    input wire [                            1:0] centroid_valid,
    input wire [               VTX_Z0_WIDTH-1:0] centroid_z0_0,
    input wire [               VTX_Z0_WIDTH-1:0] centroid_z0_1,
    input wire [              VTX_SUM_WIDTH-1:0] centroid_sum0,
    input wire [              VTX_SUM_WIDTH-1:0] centroid_sum1,
    input wire [         VTX_EVENT_ID_WIDTH-1:0] centroid_event_id,
    input wire [             VTX_FLAG_WIDTH-1:0] centroid_flags,
    input wire [OUTPUT_LINKS*VTX_MODE_WIDTH-1:0] centroid_output_mode,

    output reg [OUTPUT_LINKS*VTX_WORD_WIDTH-1:0] vertex_tdata,
    output reg [               OUTPUT_LINKS-1:0] vertex_tvalid,
    output reg [               OUTPUT_LINKS-1:0] vertex_tlast,

    output reg                             out_event_done,
    output wire [  VTX_EVENT_ID_WIDTH-1:0] out_event_id,
    output wire [      VTX_FLAG_WIDTH-1:0] out_event_flags,
    output wire [VTX_OUT_VERTEX_WIDTH-1:0] out_event_vertex,
    output wire [       VTX_SUM_WIDTH-1:0] out_event_sum0,
    output wire [       VTX_SUM_WIDTH-1:0] out_event_sum1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PHASE_WIDTH = 3;
  localparam HEADER_RESERVED_BIT = VTX_HEADER_BIT - 1;

  `include "fu_vtx_phase.vh"

  localparam HEADER_DELAY = VTX_OUT_HEADER_OFFSET - VTX_CENTROID_DONE_OFFSET - 1;
  localparam [PHASE_WIDTH-1:0] HEADER_PHASE = phase_value(HEADER_DELAY);
  localparam [PHASE_WIDTH-1:0] VERTEX_PHASE = phase_value(HEADER_DELAY + 1);
  localparam [PHASE_WIDTH-1:0] END_PHASE = phase_value(HEADER_DELAY + 2);

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  reg                    phase_active;
  reg  [PHASE_WIDTH-1:0] phase_count;

  wire                   header_load = phase_active & (phase_count == HEADER_PHASE);
  wire                   vertex_load = phase_active & (phase_count == VERTEX_PHASE);
  wire                   frame_end = phase_active & (phase_count == END_PHASE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_active <= 1'b0;
      phase_count  <= {PHASE_WIDTH{1'b0}};
    end else if (centroid_done) begin
      phase_active <= 1'b1;
      phase_count  <= {{(PHASE_WIDTH - 1) {1'b0}}, 1'b1};
    end else if (phase_active) begin
      phase_active <= ~frame_end;
      phase_count  <= phase_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame words
  // ---------------------------------------------------------------------------
  wire [VTX_OUT_VERTEX_WIDTH-1:0] vertex_field;

  assign vertex_field[VTX_OUT_Z0_0_LSB+:VTX_Z0_WIDTH] = centroid_z0_0;
  assign vertex_field[VTX_OUT_VALID0_BIT] = centroid_valid[0];
  assign vertex_field[VTX_OUT_VALID0_BIT+1+:VTX_OUT_Z0_1_LSB-VTX_OUT_VALID0_BIT-1] =
      {(VTX_OUT_Z0_1_LSB - VTX_OUT_VALID0_BIT - 1) {1'b0}};
  assign vertex_field[VTX_OUT_Z0_1_LSB+:VTX_Z0_WIDTH] = centroid_z0_1;
  assign vertex_field[VTX_OUT_VALID1_BIT] = centroid_valid[1];

  wire [VTX_WORD_WIDTH-1:0] vertex_word = {
    {(VTX_WORD_WIDTH - VTX_OUT_VERTEX_WIDTH) {1'b0}}, vertex_field
  };

  genvar link;
  generate
    for (link = 0; link < OUTPUT_LINKS; link = link + 1) begin : g_link
      wire [VTX_WORD_WIDTH-1:0] header_word;

      assign header_word[VTX_OUT_HEADER_ID_LSB+:VTX_EVENT_ID_WIDTH] = centroid_event_id;
      assign header_word[VTX_OUT_HEADER_MODE_LSB+:VTX_MODE_WIDTH] =
          centroid_output_mode[link*VTX_MODE_WIDTH+:VTX_MODE_WIDTH];
      assign header_word[VTX_OUT_HEADER_FLAGS_LSB+:VTX_FLAG_WIDTH] = centroid_flags;
      assign header_word[VTX_OUT_HEADER_SUM0_LSB+:VTX_SUM_WIDTH] = centroid_sum0;
      assign header_word[VTX_OUT_HEADER_SUM1_LSB+:VTX_SUM_WIDTH] = centroid_sum1;
      assign header_word[HEADER_RESERVED_BIT] = 1'b0;
      assign header_word[VTX_HEADER_BIT] = 1'b1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vertex_tdata[link*VTX_WORD_WIDTH+:VTX_WORD_WIDTH] <= {VTX_WORD_WIDTH{1'b0}};
          vertex_tvalid[link]                               <= 1'b0;
          vertex_tlast[link]                                <= 1'b0;
        end else if (header_load) begin
          vertex_tdata[link*VTX_WORD_WIDTH+:VTX_WORD_WIDTH] <= header_word;
          vertex_tvalid[link]                               <= 1'b1;
          vertex_tlast[link]                                <= 1'b0;
        end else if (vertex_load) begin
          vertex_tdata[link*VTX_WORD_WIDTH+:VTX_WORD_WIDTH] <= vertex_word;
          vertex_tvalid[link]                               <= 1'b1;
          vertex_tlast[link]                                <= 1'b1;
        end else if (frame_end) begin
          vertex_tdata[link*VTX_WORD_WIDTH+:VTX_WORD_WIDTH] <= {VTX_WORD_WIDTH{1'b0}};
          vertex_tvalid[link]                               <= 1'b0;
          vertex_tlast[link]                                <= 1'b0;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Event record
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_event_done <= 1'b0;
    end else begin
      out_event_done <= vertex_load;
    end
  end

  assign out_event_id     = centroid_event_id;
  assign out_event_flags  = centroid_flags;
  assign out_event_vertex = vertex_field;
  assign out_event_sum0   = centroid_sum0;
  assign out_event_sum1   = centroid_sum1;

endmodule
