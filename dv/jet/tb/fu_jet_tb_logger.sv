// =============================================================================
// fu_jet_tb_logger.sv
// Port monitor writing the log for the model check
// =============================================================================
module fu_jet_tb_logger #(
    parameter int REGIONS = 18
) (
    fu_jet_tb_if bus
);

  int          file = 0;
  string       settings;
  logic        previous_reset;
  logic        previous_irq;
  bit          irq_logged;
  int unsigned setup_cycle;
  int unsigned output_words;

  // ---------------------------------------------------------------------------
  // Start and end
  // ---------------------------------------------------------------------------
  function automatic void open(string path, string test_settings);
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "cannot open log %s", path);
    settings     = test_settings;
    output_words = 0;
  endfunction

  function automatic void finish();
    $fdisplay(file, "%0d END", bus.cycle);
    $fclose(file);
    file = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-edge sampling
  // ---------------------------------------------------------------------------
  // Every line carries the number of the cycle whose port values it shows.
  // The outputs are defined from the cycle after the power-on reset has
  // reached every flop, so the cycles before it log only the reset. Every IN
  // line is a transfer, a word with region_tready high.
  always @(posedge bus.clk) begin
    if (file != 0 && bus.cycle == 0) begin
      $fdisplay(file, "0 CONFIG %s", settings);
      $fdisplay(file, "0 RESET %0d", bus.rst_n);
      previous_reset <= bus.rst_n;
      irq_logged     <= 1'b0;
      setup_cycle    <= 0;
    end else if (file != 0) begin
      if (bus.rst_n != previous_reset) $fdisplay(file, "%0d RESET %0d", bus.cycle, bus.rst_n);
      previous_reset <= bus.rst_n;
      if (bus.apb_psel && !bus.apb_penable) setup_cycle <= bus.cycle;
      if (bus.outputs_defined) begin
        for (int region = 0; region < REGIONS; region++) begin
          if (bus.region_tvalid[region] && bus.region_tready[region]) begin
            $fdisplay(file, "%0d IN %0d %016h %0d", bus.cycle, region, bus.region_tdata[region],
                      bus.region_tlast[region]);
          end
        end
        if (bus.apb_psel && bus.apb_penable && bus.apb_pready) begin
          $fdisplay(file, "%0d APB %s %04h %08h %01h %0d %0d", bus.cycle, bus.apb_pwrite ? "W" : "R", bus.apb_paddr,
                    bus.apb_pwrite ? bus.apb_pwdata : bus.apb_prdata, bus.apb_pstrb, bus.apb_pslverr, setup_cycle);
        end
        if (bus.jet_tvalid) $fdisplay(file, "%0d OUT 0 %016h %0d", bus.cycle, bus.jet_tdata, bus.jet_tlast);
        output_words <= output_words + 32'(bus.jet_tvalid);
        if (!irq_logged || bus.irq != previous_irq) $fdisplay(file, "%0d IRQ %0d", bus.cycle, bus.irq);
        irq_logged   <= 1'b1;
        previous_irq <= bus.irq;
      end
      // A failed assertion stops the simulator without closing the log
      $fflush(file);
    end
  end

endmodule
