// =============================================================================
// fu_vtx_tb.sv
// Top-level testbench of fu_vtx_top
// =============================================================================
module fu_vtx_tb;
  import fu_vtx_tb_pkg::*;

  localparam int unsigned WATCHDOG_MARGIN = 2000;

  logic        clk = 1'b0;
  int unsigned watchdog_limit = 32'hFFFF_FFFF;

  fu_vtx_tb_if #(
      .TRACK_LINKS (TRACK_LINKS),
      .OUTPUT_LINKS(OUTPUT_LINKS)
  ) bus (
      .clk(clk)
  );

  // ---------------------------------------------------------------------------
  // Clock and cycle count
  // ---------------------------------------------------------------------------
  // The first rising edge ends cycle 0, at time 2. The reset falls at time 1,
  // before any edge.
  initial begin
    bus.cycle = 0;
    #2;
    clk = 1'b1;
    #1;
    clk = 1'b0;
    forever begin
      #1;
      bus.cycle = bus.cycle + 1;
      clk = 1'b1;
      #1;
      clk = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic [TRACK_LINKS*64-1:0]  track_tdata;
  logic [ TRACK_LINKS-1:0]    track_tvalid;
  logic [ TRACK_LINKS-1:0]    track_tlast;
  logic [OUTPUT_LINKS*64-1:0] vertex_tdata;
  logic [OUTPUT_LINKS-1:0]    vertex_tvalid;
  logic [OUTPUT_LINKS-1:0]    vertex_tlast;

  always_comb begin
    for (int link = 0; link < TRACK_LINKS; link++) begin
      track_tdata[64*link+:64] = bus.track_tdata[link];
      track_tvalid[link]       = bus.track_tvalid[link];
      track_tlast[link]        = bus.track_tlast[link];
    end
    for (int link = 0; link < OUTPUT_LINKS; link++) begin
      bus.vertex_tdata[link]  = vertex_tdata[64*link+:64];
      bus.vertex_tvalid[link] = vertex_tvalid[link];
      bus.vertex_tlast[link]  = vertex_tlast[link];
    end
  end

  fu_vtx_top #(
      .TRACK_LINKS (TRACK_LINKS),
      .LINK_TRACKS (LINK_TRACKS),
      .OUTPUT_LINKS(OUTPUT_LINKS)
  ) dut (
      .clk          (clk),
      .rst_n        (bus.rst_n),
      .track_tdata  (track_tdata),
      .track_tvalid (track_tvalid),
      .track_tlast  (track_tlast),
      .vertex_tdata (vertex_tdata),
      .vertex_tvalid(vertex_tvalid),
      .vertex_tlast (vertex_tlast),
      .apb_paddr    (bus.apb_paddr),
      .apb_psel     (bus.apb_psel),
      .apb_penable  (bus.apb_penable),
      .apb_pwrite   (bus.apb_pwrite),
      .apb_pwdata   (bus.apb_pwdata),
      .apb_pstrb    (bus.apb_pstrb),
      .apb_pprot    (bus.apb_pprot),
      .apb_prdata   (bus.apb_prdata),
      .apb_pready   (bus.apb_pready),
      .apb_pslverr  (bus.apb_pslverr),
      .irq          (bus.irq)
  );

  fu_vtx_tb_logger #(
      .TRACK_LINKS (TRACK_LINKS),
      .OUTPUT_LINKS(OUTPUT_LINKS)
  ) logger (
      .bus(bus)
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (bus.cycle >= watchdog_limit) begin
      $fatal(1, "watchdog: test still running at cycle %0d", bus.cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Both edges of rst_n fall in the middle of a cycle, away from the clock,
  // so the assertion acts asynchronously and the release reaches the
  // synchronizer at the next rising edge. rst_n is low in cycles first to
  // first + length - 1.
  task automatic reset_pulse(int unsigned first, int unsigned length);
    while (bus.cycle + 1 < first) @(posedge clk);
    @(negedge clk);
    bus.rst_n = 1'b0;
    while (bus.cycle + 1 < first + length) @(posedge clk);
    @(negedge clk);
    bus.rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin : sequence_run
    fu_vtx_tb_scenario     scenario;
    fu_vtx_tb_link_driver  drivers      [TRACK_LINKS];
    fu_vtx_tb_apb_host     host;
    process                self_process;
    string                 scenario_path;
    string                 log_path;
    int unsigned           sent;

    bus.rst_n       = 1'b1;
    bus.apb_psel    = 1'b0;
    bus.apb_penable = 1'b0;
    for (int link = 0; link < TRACK_LINKS; link++) begin
      bus.track_tvalid[link] = 1'b0;
      bus.track_tlast[link]  = 1'b0;
      bus.track_tdata[link]  = 64'h0;
    end

    if (!$value$plusargs("scenario=%s", scenario_path)) $fatal(1, "no +scenario=<file> given");
    if (!$value$plusargs("log=%s", log_path)) log_path = "sim.log";
    scenario = new();
    scenario.load(scenario_path);
    watchdog_limit = scenario.end_cycle + WATCHDOG_MARGIN;

    self_process = process::self();
    self_process.srandom(scenario.seed);
    for (int link = 0; link < TRACK_LINKS; link++) begin
      drivers[link] = new(link, scenario.seed * 7 + 101 + 13 * link, bus, scenario.beats[link]);
    end
    host = new(scenario.seed * 7 + 307, bus, scenario.apb_actions);

    logger.open(log_path, $sformatf("TRACK_LINKS=%0d LINK_TRACKS=%0d OUTPUT_LINKS=%0d test=%s seed=%0d", TRACK_LINKS,
                                    LINK_TRACKS, OUTPUT_LINKS, scenario.test_name, scenario.seed));
    for (int link = 0; link < TRACK_LINKS; link++) begin
      automatic logic [4:0] driven = 5'(link);
      fork
        drivers[driven].run();
      join_none
    end
    fork
      host.run();
    join_none

    #1;
    bus.rst_n = 1'b0;
    while (bus.cycle + 1 < scenario.reset_cycles) @(posedge clk);
    @(negedge clk);
    bus.rst_n = 1'b1;
    foreach (scenario.resets[index]) reset_pulse(scenario.resets[index].cycle, scenario.resets[index].length);

    while (bus.cycle < scenario.end_cycle) @(posedge clk);
    logger.finish();

    sent = 0;
    foreach (drivers[link]) sent += drivers[link].sent;
    $display("test %s seed %0d: %0d of %0d words sent, %0d APB transfers (%0d late), %0d output words, end %0d",
             scenario.test_name, scenario.seed, sent, scenario.beat_count, host.completed, host.late,
             logger.output_words, bus.cycle);
    if (sent != scenario.beat_count) $fatal(1, "%0d planned words were not sent", scenario.beat_count - sent);
    if (scenario.apb_actions.num() != 0) $fatal(1, "%0d APB transfers were not run", scenario.apb_actions.num());
    $finish;
  end

endmodule
