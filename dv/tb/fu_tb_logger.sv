// =============================================================================
// fu_tb_logger.sv
// Simulation log writer for the reference model
// =============================================================================
module fu_tb_logger (
    fu_tb_if bus
);
  import fu_tb_pkg::*;

  localparam int RESET_STAGES = 2;

  int    file = 0;
  string settings;
  int    first_reset;
  logic  previous_reset;
  logic  previous_ready;
  logic  previous_valid;
  logic  previous_irq;

  // ---------------------------------------------------------------------------
  // Start and end
  // ---------------------------------------------------------------------------
  function automatic void open(string path, string test_settings);
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "cannot open log %s", path);
    settings = test_settings;
  endfunction

  function automatic void finish();
    $fdisplay(file, "%0d END", bus.cycle);
    $fclose(file);
    file = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-edge sampling
  // ---------------------------------------------------------------------------
  // The flops keep the simulator's power-on values until the first reset has
  // passed both synchronizer stages, so the outputs are logged from edge
  // A + 2, where edge A is the first that samples rst_n low. The edges before
  // it log only the inputs.
  function automatic bit outputs_defined();
    return first_reset >= 0 && int'(bus.cycle) >= first_reset + RESET_STAGES;
  endfunction

  always @(posedge bus.clk) begin
    if (file != 0 && bus.cycle == 0) begin
      $fdisplay(file, "0 RESET %0d", bus.rst_n);
      $fdisplay(file, "0 CONFIG %s", settings);
      $fdisplay(file, "0 READY %0d", bus.out_tready);
      first_reset    <= bus.rst_n ? -1 : 0;
      previous_reset <= bus.rst_n;
      previous_ready <= bus.out_tready;
      previous_valid <= 1'b0;
      previous_irq   <= 1'b0;
    end else if (file != 0) begin
      if (bus.rst_n != previous_reset) $fdisplay(file, "%0d RESET %0d", bus.cycle, bus.rst_n);
      if (first_reset < 0 && !bus.rst_n) first_reset <= int'(bus.cycle);
      if (bus.out_tready != previous_ready) $fdisplay(file, "%0d READY %0d", bus.cycle, bus.out_tready);
      for (int link = 0; link < LINK_COUNT; link++) begin
        if (bus.link_tvalid[link]) begin
          $fdisplay(file, "%0d IN %s %016h %0d", bus.cycle, LINK_NAMES[link], bus.link_tdata[link],
                    bus.link_tlast[link]);
        end
      end
      if (outputs_defined()) begin
        if (bus.apb_psel && bus.apb_penable && bus.apb_pready) begin
          $fdisplay(file, "%0d APB %s %04h %08h %01h %0d", bus.cycle, bus.apb_pwrite ? "W" : "R", bus.apb_paddr,
                    bus.apb_pwrite ? bus.apb_pwdata : bus.apb_prdata, bus.apb_pstrb, bus.apb_pslverr);
        end
        if (bus.out_tvalid && !previous_valid) $fdisplay(file, "%0d PRESENT %016h", bus.cycle, bus.out_tdata);
        if (bus.out_tvalid && bus.out_tready) begin
          $fdisplay(file, "%0d OUT %016h %0d", bus.cycle, bus.out_tdata, bus.out_tlast);
        end
        if (bus.irq != previous_irq) $fdisplay(file, "%0d IRQ %0d", bus.cycle, bus.irq);
        previous_valid <= bus.out_tvalid;
        previous_irq   <= bus.irq;
      end
      previous_reset <= bus.rst_n;
      previous_ready <= bus.out_tready;
    end
  end

endmodule
