// =============================================================================
// fu_jet_gate_reset_tb.v
// Jet engine netlist control outputs through reset
// =============================================================================
`timescale 1ns / 10ps
`include "fu_jet_defaults.vh"

module fu_jet_gate_reset_tb #(
    parameter REGIONS = `FU_JET_REGIONS
);

  `include "fu_jet_csr_map.vh"

  localparam WORD_WIDTH = 64;
  localparam CONTROL_OUTPUTS = REGIONS + 5;

  wire                             clk;
  wire                             rst_n;
  reg  [   REGIONS*WORD_WIDTH-1:0] region_tdata;
  reg  [              REGIONS-1:0] region_tvalid;
  reg  [              REGIONS-1:0] region_tlast;
  wire [JET_APB_ADDRESS_WIDTH-1:0] apb_paddr;
  wire                             apb_psel;
  wire                             apb_penable;
  wire                             apb_pwrite;
  wire [                     31:0] apb_pwdata;
  wire [                      3:0] apb_pstrb;
  wire [                      2:0] apb_pprot;

  wire [              REGIONS-1:0] region_tready;
  wire [           WORD_WIDTH-1:0] jet_tdata;
  wire                             jet_tvalid;
  wire                             jet_tlast;
  wire [                     31:0] apb_prdata;
  wire                             apb_pready;
  wire                             apb_pslverr;
  wire                             irq;

  // The netlist's fu_jet_top has no parameters. It is built at REGIONS, which
  // the run script passes to this bench.
  fu_jet_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .region_tdata (region_tdata),
      .region_tvalid(region_tvalid),
      .region_tlast (region_tlast),
      .region_tready(region_tready),
      .jet_tdata    (jet_tdata),
      .jet_tvalid   (jet_tvalid),
      .jet_tlast    (jet_tlast),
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
      .ADDRESS_WIDTH    (JET_APB_ADDRESS_WIDTH),
      .ADDRESS_CONFIG_ID(JET_ADDR_CONFIG_ID)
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
      .control    ({region_tready, jet_tvalid, jet_tlast, apb_pready, apb_pslverr, irq})
  );

  // ---------------------------------------------------------------------------
  // Idle links
  // ---------------------------------------------------------------------------
  initial begin
    region_tdata  = {REGIONS * WORD_WIDTH{1'b0}};
    region_tvalid = {REGIONS{1'b0}};
    region_tlast  = {REGIONS{1'b0}};
  end

  // ---------------------------------------------------------------------------
  // Forced unknown output
  // ---------------------------------------------------------------------------
  // +force_x=N forces control output N to X, so that a run shows the check
  // failing on it. Outputs 1 to REGIONS are the bits of region_tready from
  // bit 0, then jet_tvalid, jet_tlast, apb_pready, apb_pslverr and irq.
  integer force_x;

  initial begin
    if (!$value$plusargs("force_x=%d", force_x)) begin
      force_x = 0;
    end
    if (force_x < 0 || force_x > CONTROL_OUTPUTS) begin
      force_x = 0;
    end
    case (force_x - REGIONS)
      1: force jet_tvalid = 1'bx;
      2: force jet_tlast = 1'bx;
      3: force apb_pready = 1'bx;
      4: force apb_pslverr = 1'bx;
      5: force irq = 1'bx;
      default: ;
    endcase
    if (force_x != 0) begin
      $display("gate reset: forced control output %0d to X", force_x);
    end
  end

  // Each bit of region_tready reads the argument itself, as a forced bit
  // select must be constant
  genvar region;
  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_force_ready
      integer forced;

      initial begin
        if ($value$plusargs("force_x=%d", forced) && forced == region + 1) begin
          force region_tready[region] = 1'bx;
        end
      end
    end
  endgenerate

endmodule
