// =============================================================================
// fu_vtx_top_checker.sv
// Bound assertions for the fixed latency of the vertex finder
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_top_checker #(
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   in_close,
    input wire [         VTX_EVENT_ID_WIDTH-1:0] in_close_event_id,
    input wire [       VTX_FRONT_FLAG_WIDTH-1:0] in_close_flags,
    input wire [OUTPUT_LINKS*VTX_MODE_WIDTH-1:0] in_close_output_mode,
    input wire [OUTPUT_LINKS*VTX_WORD_WIDTH-1:0] vertex_tdata,
    input wire [               OUTPUT_LINKS-1:0] vertex_tvalid,
    input wire [               OUTPUT_LINKS-1:0] vertex_tlast
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MODE_BUS_WIDTH = OUTPUT_LINKS * VTX_MODE_WIDTH;

  // C is the cycle VTX_CLOSE_OFFSET before in_close. The header word leaves
  // in C + L - 1 and the vertex word in C + L.
  localparam VERTEX_DELAY = VTX_LATENCY - VTX_CLOSE_OFFSET;
  localparam HEADER_DELAY = VERTEX_DELAY - 1;
  localparam SLOTS = 4;

  // ---------------------------------------------------------------------------
  // Close history
  // ---------------------------------------------------------------------------
  reg [VERTEX_DELAY:1] close_history;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_history <= '0;
    end else begin
      close_history <= {close_history[VERTEX_DELAY-1:1], in_close};
    end
  end

  wire header_cycle = close_history[HEADER_DELAY];
  wire vertex_cycle = close_history[VERTEX_DELAY];

  a_close_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_close |-> close_history[VTX_EVENT_INTERVAL-1:1] == '0);

  a_valid_at_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      vertex_tvalid == {OUTPUT_LINKS{header_cycle || vertex_cycle}});

  a_last_at_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      vertex_tlast == {OUTPUT_LINKS{vertex_cycle}});

  // ---------------------------------------------------------------------------
  // Event descriptor of each frame
  // ---------------------------------------------------------------------------
  reg [  VTX_EVENT_ID_WIDTH-1:0] slot_event_id   [0:SLOTS-1];
  reg [VTX_FRONT_FLAG_WIDTH-1:0] slot_flags      [0:SLOTS-1];
  reg [      MODE_BUS_WIDTH-1:0] slot_output_mode[0:SLOTS-1];
  reg [       $clog2(SLOTS)-1:0] write_slot;
  reg [       $clog2(SLOTS)-1:0] read_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot <= '0;
      read_slot  <= '0;
    end else begin
      if (in_close) begin
        slot_event_id[write_slot]    <= in_close_event_id;
        slot_flags[write_slot]       <= in_close_flags;
        slot_output_mode[write_slot] <= in_close_output_mode;
        write_slot                   <= write_slot + 1'b1;
      end
      if (vertex_cycle) begin
        read_slot <= read_slot + 1'b1;
      end
    end
  end

  genvar link;
  generate
    for (link = 0; link < OUTPUT_LINKS; link = link + 1) begin : g_link
      wire [VTX_WORD_WIDTH-1:0] word = vertex_tdata[link*VTX_WORD_WIDTH+:VTX_WORD_WIDTH];

      a_header_of_closed_event :
      assert property (@(posedge clk) disable iff (!rst_n)
          header_cycle |-> word[VTX_HEADER_BIT]
                           && word[VTX_OUT_HEADER_ID_LSB+:VTX_EVENT_ID_WIDTH] == slot_event_id[read_slot]
                           && word[VTX_OUT_HEADER_FLAGS_LSB+:VTX_FRONT_FLAG_WIDTH] == slot_flags[read_slot]
                           && word[VTX_OUT_HEADER_MODE_LSB+:VTX_MODE_WIDTH]
                              == slot_output_mode[read_slot][link*VTX_MODE_WIDTH+:VTX_MODE_WIDTH]);

      a_vertex_word_follows :
      assert property (@(posedge clk) disable iff (!rst_n) vertex_cycle |-> !word[VTX_HEADER_BIT]);
    end
  endgenerate

endmodule

bind fu_vtx_top fu_vtx_top_checker #(
    .OUTPUT_LINKS(OUTPUT_LINKS)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .in_close            (in_close),
    .in_close_event_id   (in_close_event_id),
    .in_close_flags      (in_close_flags),
    .in_close_output_mode(in_close_output_mode),
    .vertex_tdata        (vertex_tdata),
    .vertex_tvalid       (vertex_tvalid),
    .vertex_tlast        (vertex_tlast)
);
