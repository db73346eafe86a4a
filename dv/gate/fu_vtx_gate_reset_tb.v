// =============================================================================
// fu_vtx_gate_reset_tb.v
// Vertex finder netlist control outputs through reset
// =============================================================================
`timescale 1ns / 10ps
`include "fu_vtx_defaults.vh"

module fu_vtx_gate_reset_tb;

  // The run script sets both to the sizes of the netlist
  parameter TRACK_LINKS = `FU_VTX_TRACK_LINKS;
  parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS;

  localparam WORD_WIDTH = 64;
  localparam CONTROL_OUTPUTS = 2 * OUTPUT_LINKS + 3;

  wire                               clk;
  wire                               rst_n;
  reg  [ TRACK_LINKS*WORD_WIDTH-1:0] track_tdata;
  reg  [            TRACK_LINKS-1:0] track_tvalid;
  reg  [            TRACK_LINKS-1:0] track_tlast;
  wire [                       15:0] apb_paddr;
  wire                               apb_psel;
  wire                               apb_penable;
  wire                               apb_pwrite;
  wire [                       31:0] apb_pwdata;
  wire [                        3:0] apb_pstrb;
  wire [                        2:0] apb_pprot;

  wire [OUTPUT_LINKS*WORD_WIDTH-1:0] vertex_tdata;
  wire [           OUTPUT_LINKS-1:0] vertex_tvalid;
  wire [           OUTPUT_LINKS-1:0] vertex_tlast;
  wire [                       31:0] apb_prdata;
  wire                               apb_pready;
  wire                               apb_pslverr;
  wire                               irq;

  // The netlist may drive several output bits from one net, as it does when
  // the output links share their valid and last flops. Each bit is forced on
  // its own copy here, so that a forced bit changes no other.
  wire [           OUTPUT_LINKS-1:0] seen_tvalid = vertex_tvalid;
  wire [           OUTPUT_LINKS-1:0] seen_tlast = vertex_tlast;

  fu_vtx_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .track_tdata  (track_tdata),
      .track_tvalid (track_tvalid),
      .track_tlast  (track_tlast),
      .vertex_tdata (vertex_tdata),
      .vertex_tvalid(vertex_tvalid),
      .vertex_tlast (vertex_tlast),
      .apb_paddr    (apb_paddr),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .irq          (irq)
  );

  fu_gate_reset_host #(
      .CONTROL_OUTPUTS  (CONTROL_OUTPUTS),
      .ADDRESS_WIDTH    (16),
      .ADDRESS_CONFIG_ID(16'h0018)
  ) host (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_paddr  (apb_paddr),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .control    ({seen_tvalid, seen_tlast, apb_pready, apb_pslverr, irq})
  );

  // ---------------------------------------------------------------------------
  // Idle links
  // ---------------------------------------------------------------------------
  initial begin
    track_tdata  = {TRACK_LINKS * WORD_WIDTH{1'b0}};
    track_tvalid = {TRACK_LINKS{1'b0}};
    track_tlast  = {TRACK_LINKS{1'b0}};
  end

  // ---------------------------------------------------------------------------
  // Forced unknown output
  // ---------------------------------------------------------------------------
  // +force_x=N forces control output N to X, so that a run shows the check
  // failing on it. N counts the host's control vector from its top bit, so
  // outputs 1 to OUTPUT_LINKS are vertex_tvalid from the highest link down,
  // the next OUTPUT_LINKS are vertex_tlast, then apb_pready, apb_pslverr
  // and irq.
  integer force_x;

  initial begin
    if (!$value$plusargs("force_x=%d", force_x)) begin
      force_x = 0;
    end
    if (force_x < 0 || force_x > CONTROL_OUTPUTS) begin
      force_x = 0;
    end
    if (force_x == CONTROL_OUTPUTS - 2) begin
      force apb_pready = 1'bx;
    end else if (force_x == CONTROL_OUTPUTS - 1) begin
      force apb_pslverr = 1'bx;
    end else if (force_x == CONTROL_OUTPUTS) begin
      force irq = 1'bx;
    end
    if (force_x != 0) begin
      $display("gate reset: forced control output %0d to X", force_x);
    end
  end

  // A forced bit needs a constant index, so each link reads the argument
  genvar link;
  generate
    for (link = 0; link < OUTPUT_LINKS; link = link + 1) begin : g_force
      initial begin : force_link
        integer selected;
        if (!$value$plusargs("force_x=%d", selected)) begin
          selected = 0;
        end
        if (selected == OUTPUT_LINKS - link) begin
          force seen_tvalid[link] = 1'bx;
        end else if (selected == 2 * OUTPUT_LINKS - link) begin
          force seen_tlast[link] = 1'bx;
        end
      end
    end
  endgenerate

endmodule
