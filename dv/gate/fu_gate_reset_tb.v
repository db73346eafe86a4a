// =============================================================================
// fu_gate_reset_tb.v
// Correlator netlist control outputs through reset
// =============================================================================
`timescale 1ns / 10ps

module fu_gate_reset_tb;

  localparam CONTROL_OUTPUTS = 5;

  wire        clk;
  wire        rst_n;
  reg  [63:0] link_tdata;
  reg         link_tvalid;
  reg         link_tlast;
  reg         out_tready;
  wire [15:0] apb_paddr;
  wire        apb_psel;
  wire        apb_penable;
  wire        apb_pwrite;
  wire [31:0] apb_pwdata;
  wire [ 3:0] apb_pstrb;
  wire [ 2:0] apb_pprot;

  wire [63:0] out_tdata;
  wire        out_tvalid;
  wire        out_tlast;
  wire [31:0] apb_prdata;
  wire        apb_pready;
  wire        apb_pslverr;
  wire        irq;

  fu_top dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .track_tdata    (link_tdata),
      .track_tvalid   (link_tvalid),
      .track_tlast    (link_tlast),
      .hadronic_tdata (link_tdata),
      .hadronic_tvalid(link_tvalid),
      .hadronic_tlast (link_tlast),
      .em_tdata       (link_tdata),
      .em_tvalid      (link_tvalid),
      .em_tlast       (link_tlast),
      .muon_tdata     (link_tdata),
      .muon_tvalid    (link_tvalid),
      .muon_tlast     (link_tlast),
      .vertex_tdata   (link_tdata),
      .vertex_tvalid  (link_tvalid),
      .vertex_tlast   (link_tlast),
      .out_tdata      (out_tdata),
      .out_tvalid     (out_tvalid),
      .out_tready     (out_tready),
      .out_tlast      (out_tlast),
      .apb_paddr      (apb_paddr),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq)
  );

  fu_gate_reset_host #(
      .CONTROL_OUTPUTS  (CONTROL_OUTPUTS),
      .ADDRESS_WIDTH    (16),
      .ADDRESS_CONFIG_ID(16'h001C)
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
      .control    ({out_tvalid, out_tlast, apb_pready, apb_pslverr, irq})
  );

  // ---------------------------------------------------------------------------
  // Idle links
  // ---------------------------------------------------------------------------
  initial begin
    link_tdata  = 64'd0;
    link_tvalid = 1'b0;
    link_tlast  = 1'b0;
    out_tready  = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Forced unknown output
  // ---------------------------------------------------------------------------
  // +force_x=N forces control output N to X, so that a run shows the check
  // failing on it.
  integer force_x;

  initial begin
    if (!$value$plusargs("force_x=%d", force_x)) begin
      force_x = 0;
    end
    case (force_x)
      1:       force out_tvalid = 1'bx;
      2:       force out_tlast = 1'bx;
      3:       force apb_pready = 1'bx;
      4:       force apb_pslverr = 1'bx;
      5:       force irq = 1'bx;
      default: force_x = 0;
    endcase
    if (force_x != 0) begin
      $display("gate reset: forced control output %0d to X", force_x);
    end
  end

endmodule
