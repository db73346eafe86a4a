// =============================================================================
// fu_gate_reset_tb.v
// Control outputs of the gate netlist through reset
// =============================================================================
`timescale 1ns / 10ps

module fu_gate_reset_tb;

  localparam RESET_CYCLES = 8;
  localparam UNKNOWN_CYCLES = 1;
  localparam CHECK_CYCLES = 200;
  localparam READ_CYCLE = 40;
  localparam READ_LIMIT = 8;
  localparam ADDRESS_CONFIG_ID = 16'h001C;
  localparam CONTROL_OUTPUTS = 5;

  reg         clk;
  reg         rst_n;
  reg  [63:0] link_tdata;
  reg         link_tvalid;
  reg         link_tlast;
  reg         out_tready;
  reg  [15:0] apb_paddr;
  reg         apb_psel;
  reg         apb_penable;
  reg         apb_pwrite;
  reg  [31:0] apb_pwdata;
  reg  [ 3:0] apb_pstrb;
  reg  [ 2:0] apb_pprot;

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

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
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
  end

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------
  wire    [CONTROL_OUTPUTS-1:0] control = {out_tvalid, out_tlast, apb_pready, apb_pslverr, irq};

  reg     [               31:0] expected_config_id;
  integer                       cycle;
  integer                       failures;
  integer                       unknown_cycles;
  integer                       waited;
  reg                           read_done;

  task check_control;
    begin
      if (^control === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10) begin
          $display("cycle %0d: control outputs {out_tvalid, out_tlast, apb_pready, apb_pslverr, irq} = %b",
                   cycle, control);
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("config_id=%h", expected_config_id)) begin
      $display("gate reset: no +config_id given");
      $display("gate reset: FAIL");
      $finish;
    end
    failures       = 0;
    unknown_cycles = 0;
    read_done      = 1'b0;
    rst_n          = 1'b0;
    link_tdata     = 64'd0;
    link_tvalid    = 1'b0;
    link_tlast     = 1'b0;
    out_tready     = 1'b1;
    apb_paddr      = 16'd0;
    apb_psel       = 1'b0;
    apb_penable    = 1'b0;
    apb_pwrite     = 1'b0;
    apb_pwdata     = 32'd0;
    apb_pstrb      = 4'd0;
    apb_pprot      = 3'd0;

    // In reset from time zero, every flop starts unknown. The reset passes
    // both synchronizer stages with the second rising edge, so the outputs
    // are checked from the falling edge after it.
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle >= UNKNOWN_CYCLES) begin
        check_control;
      end
    end
    rst_n = 1'b1;

    // Out of reset with idle inputs, and one register read
    for (cycle = RESET_CYCLES; cycle < RESET_CYCLES + CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_control;
      if (cycle == RESET_CYCLES + READ_CYCLE) begin
        apb_paddr = ADDRESS_CONFIG_ID;
        apb_psel  = 1'b1;
      end else if (cycle == RESET_CYCLES + READ_CYCLE + 1) begin
        apb_penable = 1'b1;
        waited      = 0;
        while (apb_pready !== 1'b1 && waited < READ_LIMIT) begin
          @(negedge clk);
          cycle  = cycle + 1;
          waited = waited + 1;
          check_control;
        end
        if (apb_pready !== 1'b1) begin
          $display("cycle %0d: CONFIG_ID read not ready after %0d cycles", cycle, READ_LIMIT);
          failures = failures + 1;
        end else if (apb_pslverr !== 1'b0 || apb_prdata !== expected_config_id) begin
          $display("cycle %0d: CONFIG_ID read %h pslverr %b, expected %h", cycle, apb_prdata,
                   apb_pslverr, expected_config_id);
          failures = failures + 1;
        end else begin
          read_done = 1'b1;
        end
        @(posedge clk);
        #0.1;
        apb_psel    = 1'b0;
        apb_penable = 1'b0;
      end
    end

    if (unknown_cycles != 0) begin
      $display("gate reset: control outputs unknown in %0d cycles", unknown_cycles);
      failures = failures + 1;
    end
    if (!read_done) begin
      failures = failures + 1;
    end
    $display("gate reset: %0d cycles checked, force_x %0d, %0d failures", cycle, force_x, failures);
    if (failures == 0) begin
      $display("gate reset: PASS");
    end else begin
      $display("gate reset: FAIL");
    end
    $finish;
  end

endmodule
