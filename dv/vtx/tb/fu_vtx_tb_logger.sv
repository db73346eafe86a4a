// =============================================================================
// fu_vtx_tb_logger.sv
// Port monitor writing the log for the model check
// =============================================================================
module fu_vtx_tb_logger #(
    parameter int TRACK_LINKS  = 18,
    parameter int OUTPUT_LINKS = 3
) (
    fu_vtx_tb_if bus
);

  localparam int RESET_STAGES = 2;

  int          file = 0;
  string       settings;
  int          first_reset;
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

  function automatic int unsigned valid_count();
    int unsigned count = 0;
    for (int link = 0; link < OUTPUT_LINKS; link++) count += 32'(bus.vertex_tvalid[link]);
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-edge sampling
  // ---------------------------------------------------------------------------
  // Every line carries the number of the cycle whose port values it shows.
  // The flops hold the simulator's power-on values until the first reset has
  // passed both synchronizer stages, so the outputs are logged from the
  // second cycle after the first one that ends with rst_n low.
  function automatic bit outputs_defined();
    return first_reset >= 0 && int'(bus.cycle) >= first_reset + RESET_STAGES;
  endfunction

  always @(posedge bus.clk) begin
    if (file != 0 && bus.cycle == 0) begin
      $fdisplay(file, "0 CONFIG %s", settings);
      $fdisplay(file, "0 RESET %0d", bus.rst_n);
      first_reset    <= bus.rst_n ? -1 : 0;
      previous_reset <= bus.rst_n;
      irq_logged     <= 1'b0;
      setup_cycle    <= 0;
    end else if (file != 0) begin
      if (bus.rst_n != previous_reset) $fdisplay(file, "%0d RESET %0d", bus.cycle, bus.rst_n);
      if (first_reset < 0 && !bus.rst_n) first_reset <= int'(bus.cycle);
      for (int link = 0; link < TRACK_LINKS; link++) begin
        if (bus.track_tvalid[link]) begin
          $fdisplay(file, "%0d IN %0d %016h %0d", bus.cycle, link, bus.track_tdata[link], bus.track_tlast[link]);
        end
      end
      if (bus.apb_psel && !bus.apb_penable) setup_cycle <= bus.cycle;
      if (outputs_defined()) begin
        if (bus.apb_psel && bus.apb_penable && bus.apb_pready) begin
          $fdisplay(file, "%0d APB %s %04h %08h %01h %0d %0d", bus.cycle, bus.apb_pwrite ? "W" : "R", bus.apb_paddr,
                    bus.apb_pwrite ? bus.apb_pwdata : bus.apb_prdata, bus.apb_pstrb, bus.apb_pslverr, setup_cycle);
        end
        for (int link = 0; link < OUTPUT_LINKS; link++) begin
          if (bus.vertex_tvalid[link]) begin
            $fdisplay(file, "%0d OUT %0d %016h %0d", bus.cycle, link, bus.vertex_tdata[link], bus.vertex_tlast[link]);
          end
        end
        output_words <= output_words + valid_count();
        if (!irq_logged || bus.irq != previous_irq) $fdisplay(file, "%0d IRQ %0d", bus.cycle, bus.irq);
        irq_logged   <= 1'b1;
        previous_irq <= bus.irq;
      end
      previous_reset <= bus.rst_n;
    end
  end

endmodule
