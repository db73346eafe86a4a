// =============================================================================
// fu_gate_reset_host.v
// Clock, reset and register read of the reset benches
// =============================================================================
`timescale 1ns / 10ps

module fu_gate_reset_host #(
    parameter CONTROL_OUTPUTS   = 1,
    parameter ADDRESS_WIDTH     = 16,
    parameter ADDRESS_CONFIG_ID = 16'h0018
) (
    output reg                        clk,
    output reg                        rst_n,
    output reg  [  ADDRESS_WIDTH-1:0] apb_paddr,
    output reg                        apb_psel,
    output reg                        apb_penable,
    output reg                        apb_pwrite,
    output reg  [               31:0] apb_pwdata,
    output reg  [                3:0] apb_pstrb,
    output reg  [                2:0] apb_pprot,
    input  wire [               31:0] apb_prdata,
    input  wire                       apb_pready,
    input  wire                       apb_pslverr,
    input  wire [CONTROL_OUTPUTS-1:0] control
);

  localparam RESET_CYCLES = 8;
  localparam UNKNOWN_CYCLES = 1;
  localparam CHECK_CYCLES = 200;
  localparam READ_CYCLE = 40;
  localparam READ_LIMIT = 8;

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------
  reg     [31:0] expected_config_id;
  integer        cycle;
  integer        checked_cycles;
  integer        failures;
  integer        unknown_cycles;
  integer        waited;
  reg            read_done;

  task check_control;
    begin
      checked_cycles = checked_cycles + 1;
      if (^control === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10) begin
          $display("cycle %0d: control outputs %b", cycle, control);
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
    checked_cycles = 0;
    unknown_cycles = 0;
    read_done      = 1'b0;
    rst_n          = 1'b0;
    apb_paddr      = {ADDRESS_WIDTH{1'b0}};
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
    $display("gate reset: %0d cycles checked, %0d control outputs, CONFIG_ID %h, %0d failures",
             checked_cycles, CONTROL_OUTPUTS, expected_config_id, failures);
    if (failures == 0) begin
      $display("gate reset: PASS");
    end else begin
      $display("gate reset: FAIL");
    end
    $finish;
  end

endmodule
