// =============================================================================
// tb_top.sv
// Top-level testbench of fu_top
// =============================================================================
module tb_top;
  import fu_tb_pkg::*;

  parameter int TRACKS = 30;
  parameter int HADRONIC = 20;
  parameter int EM = 15;
  parameter int MUONS = 4;
  parameter int PAIR_UNITS = 16;
  parameter int LINK_LANES = 20;
  parameter int CANDIDATES = 32;

  localparam int unsigned WATCHDOG_MARGIN = 20000;
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned CLOCK_PERIOD = 100;
  localparam int unsigned PORT_REPORT_LIMIT = 20;

  logic          clk = 1'b0;
  time           rise_time = 0;
  int unsigned   watchdog_limit = 32'hFFFF_FFFF;
  int unsigned   initial_reset_cycles = 0;
  bit            initial_reset_done = 1'b0;
  reset_action_t reset_queue                    [$];

  fu_tb_if bus (.clk(clk));

  // ---------------------------------------------------------------------------
  // Clock and cycle count
  // ---------------------------------------------------------------------------
  // The first rising edge ends cycle 0, at time CLOCK_PERIOD, and edge k ends
  // cycle k. The reset falls half a cycle before it, so edge 0 is the first
  // that samples rst_n low, and every flop holds its reset value from cycle 2
  // on, whatever random value the simulator gave it.
  initial begin
    bus.cycle = 0;
    #CLOCK_PERIOD;
    rise_time = $time;
    clk       = 1'b1;
    #(CLOCK_PERIOD / 2);
    clk = 1'b0;
    forever begin
      #(CLOCK_PERIOD / 2);
      bus.cycle = bus.cycle + 1;
      rise_time = $time;
      clk       = 1'b1;
      #(CLOCK_PERIOD / 2);
      clk = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Power-on window
  // ---------------------------------------------------------------------------
  // The flops keep their power-on values until the first reset has passed both
  // synchronizer stages with edge A + 1. Assertions and the sink start at edge
  // A + 2, the first edge at which the outputs are defined.
  initial begin : power_on_window
    bus.outputs_defined = 1'b0;
    $assertoff;
    do @(posedge clk); while (bus.rst_n !== 1'b0);
    @(posedge clk);
    @(negedge clk);
    $asserton;
    bus.outputs_defined = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  fu_top #(
      .TRACKS    (TRACKS),
      .HADRONIC  (HADRONIC),
      .EM        (EM),
      .MUONS     (MUONS),
      .PAIR_UNITS(PAIR_UNITS),
      .LINK_LANES(LINK_LANES),
      .CANDIDATES(CANDIDATES)
  ) dut (
      .clk            (clk),
      .rst_n          (bus.rst_n),
      .track_tdata    (bus.link_tdata[LINK_TRACK]),
      .track_tvalid   (bus.link_tvalid[LINK_TRACK]),
      .track_tlast    (bus.link_tlast[LINK_TRACK]),
      .hadronic_tdata (bus.link_tdata[LINK_HADRONIC]),
      .hadronic_tvalid(bus.link_tvalid[LINK_HADRONIC]),
      .hadronic_tlast (bus.link_tlast[LINK_HADRONIC]),
      .em_tdata       (bus.link_tdata[LINK_EM]),
      .em_tvalid      (bus.link_tvalid[LINK_EM]),
      .em_tlast       (bus.link_tlast[LINK_EM]),
      .muon_tdata     (bus.link_tdata[LINK_MUON]),
      .muon_tvalid    (bus.link_tvalid[LINK_MUON]),
      .muon_tlast     (bus.link_tlast[LINK_MUON]),
      .vertex_tdata   (bus.link_tdata[LINK_VERTEX]),
      .vertex_tvalid  (bus.link_tvalid[LINK_VERTEX]),
      .vertex_tlast   (bus.link_tlast[LINK_VERTEX]),
      .out_tdata      (bus.out_tdata),
      .out_tvalid     (bus.out_tvalid),
      .out_tready     (bus.out_tready),
      .out_tlast      (bus.out_tlast),
      .apb_paddr      (bus.apb_paddr),
      .apb_psel       (bus.apb_psel),
      .apb_penable    (bus.apb_penable),
      .apb_pwrite     (bus.apb_pwrite),
      .apb_pwdata     (bus.apb_pwdata),
      .apb_pstrb      (bus.apb_pstrb),
      .apb_pprot      (bus.apb_pprot),
      .apb_prdata     (bus.apb_prdata),
      .apb_pready     (bus.apb_pready),
      .apb_pslverr    (bus.apb_pslverr),
      .irq            (bus.irq)
  );

  fu_tb_logger logger (.bus(bus));

  // ---------------------------------------------------------------------------
  // Port-edge monitor
  // ---------------------------------------------------------------------------
  // Every output of fu_top may change only in the time step of a rising edge
  // of clk, at power-on and at a reset too. The values given at time 0 are not
  // a change.
  int unsigned port_changes_off_edge = 0;

  function automatic void port_changed(string port, string value);
    if ($time == 0 || $time == rise_time) return;
    port_changes_off_edge++;
    if (port_changes_off_edge <= PORT_REPORT_LIMIT && rise_time == 0) begin
      $display("port monitor: %s changed to %s at time %0t, before the first rising edge", port, value, $time);
    end else if (port_changes_off_edge <= PORT_REPORT_LIMIT) begin
      $display("port monitor: %s changed to %s at time %0t, %0t after the rising edge that ended cycle %0d", port,
               value, $time, $time - rise_time, bus.cycle);
    end
  endfunction

  always @(bus.out_tdata) port_changed("out_tdata", $sformatf("%016h", bus.out_tdata));
  always @(bus.out_tvalid) port_changed("out_tvalid", $sformatf("%b", bus.out_tvalid));
  always @(bus.out_tlast) port_changed("out_tlast", $sformatf("%b", bus.out_tlast));
  always @(bus.apb_prdata) port_changed("apb_prdata", $sformatf("%08h", bus.apb_prdata));
  always @(bus.apb_pready) port_changed("apb_pready", $sformatf("%b", bus.apb_pready));
  always @(bus.apb_pslverr) port_changed("apb_pslverr", $sformatf("%b", bus.apb_pslverr));
  always @(bus.irq) port_changed("irq", $sformatf("%b", bus.irq));

  // ---------------------------------------------------------------------------
  // Reset control and watchdog
  // ---------------------------------------------------------------------------
  // rst_n changes in the time step of edge k - 1 just after it, or percent of
  // a cycle after that edge, so that edge k is the first to sample the new
  // level. A reset is low at edges A to A + length - 1, and both of its
  // changes come at the same point of their cycles.
  task automatic drive_rst_n(int unsigned cycle, int unsigned percent, logic level);
    if (bus.cycle + 1 > cycle || (bus.cycle + 1 == cycle && $time != rise_time)) begin
      $fatal(1, "reset: rst_n %0b planned for edge %0d, now past edge %0d", level, cycle, bus.cycle);
    end
    while (bus.cycle + 1 < cycle) @(posedge clk);
    if (percent == 0) begin
      bus.rst_n <= level;
    end else begin
      // percent is 1 to 99 here, so the delay is never zero
      /* verilator lint_off ZERODLY */
      #(percent * CLOCK_PERIOD / 100);
      /* verilator lint_on ZERODLY */
      bus.rst_n = level;
    end
  endtask

  initial begin : reset_control
    reset_action_t action;
    bus.rst_n = 1'b1;
    #(CLOCK_PERIOD / 2);
    bus.rst_n = 1'b0;
    wait (initial_reset_cycles != 0);
    repeat (initial_reset_cycles) @(posedge clk);
    bus.rst_n <= 1'b1;
    @(posedge clk);
    initial_reset_done = 1'b1;
    forever begin
      wait (reset_queue.size() != 0);
      action = reset_queue.pop_front();
      drive_rst_n(action.cycle, action.percent, 1'b0);
      drive_rst_n(action.cycle + action.length, action.percent, 1'b1);
    end
  end

  always @(posedge clk) begin
    if (bus.cycle >= watchdog_limit) begin
      $fatal(1, "watchdog: test still running at cycle %0d", bus.cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Traffic planning
  // ---------------------------------------------------------------------------
  // Every frame of an event goes between the previous planned close and its
  // own planned close, and at least one link puts its last word on the close.
  function automatic int unsigned plan_traffic(fu_tb_scenario scenario, fu_tb_link_driver drivers[LINK_COUNT],
                                               fu_tb_apb_host host, int unsigned traffic_start);
    int unsigned       previous_close;
    int unsigned       close;
    int unsigned       first;
    int unsigned       count;
    int unsigned       positions      [         $];
    int                candidates     [         $];
    logic        [2:0] pick;
    bit                closing        [LINK_COUNT];
    bit                burst;
    bit                forced;
    apb_action_t       action;

    previous_close = traffic_start;
    foreach (scenario.events[event_index]) begin
      fu_tb_event current = scenario.events[event_index];
      close  = previous_close + current.gap;
      first  = previous_close + 1 + current.quiet;

      forced = 1'b0;
      candidates.delete();
      for (int link = 0; link < LINK_COUNT; link++) begin
        closing[link] = current.closing[link];
        forced |= current.closing[link];
        if (current.word_count(link) != 0 && !current.fixed[link]) candidates.push_back(link);
      end
      if (!forced && candidates.size() != 0) begin
        pick = 3'(candidates[$urandom_range(candidates.size()-1)]);
        closing[pick] = 1'b1;
        foreach (candidates[index]) begin
          if ($urandom_range(7) == 0) closing[candidates[index]] = 1'b1;
        end
      end

      for (int link = 0; link < LINK_COUNT; link++) begin
        if (current.calo_aligned && link == LINK_EM) continue;
        count = current.word_count(link);
        burst = current.burst[link] || $urandom_range(3) == 0;
        if (current.calo_aligned && link == LINK_HADRONIC) begin
          if (current.word_count(LINK_EM) > count) count = current.word_count(LINK_EM);
          drivers[link].plan_positions(count, first, close, closing[LINK_HADRONIC] || closing[LINK_EM],
                                       burst || current.burst[LINK_EM], positions);
          drivers[LINK_EM].add_frame(current.words[LINK_EM], current.lasts[LINK_EM], positions, current.word_count(
                                     LINK_EM));
        end else if (current.fixed[link]) begin
          drivers[link].plan_positions(count, first, 32'(int'(close) + current.fixed_end[link]), 1'b1, 1'b1,
                                       positions);
        end else begin
          drivers[link].plan_positions(count, first, close, closing[link], burst, positions);
        end
        drivers[link].add_frame(current.words[link], current.lasts[link], positions, current.word_count(link));
      end

      foreach (current.apb_actions[index]) begin
        action = current.apb_actions[index];
        action.cycle = int'(close) + current.apb_offsets[index] > int'(traffic_start) ?
            int'(close) + current.apb_offsets[index] : traffic_start + 1;
        host.push(action);
      end
      foreach (current.reset_offsets[index]) begin
        reset_queue.push_back('{cycle: int'(close) + current.reset_offsets[index],
                              length: current.reset_lengths[index], percent: current.reset_percents[index]});
      end
      current.planned_close = close;
      previous_close = close;
    end
    return previous_close;
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin : sequence_run
    fu_tb_scenario           scenario;
    fu_tb_link_driver        drivers       [LINK_COUNT];
    fu_tb_sink               sink;
    fu_tb_apb_host           host;
    process                  self_process;
    string                   scenario_path;
    string                   log_path;
    int unsigned             traffic_start;
    int unsigned             last_close;
    logic             [15:0] final_reads   [         5];

    bus.out_tready  = 1'b1;
    bus.apb_psel    = 1'b0;
    bus.apb_penable = 1'b0;
    for (int link = 0; link < LINK_COUNT; link++) begin
      bus.link_tvalid[link] = 1'b0;
      bus.link_tlast[link]  = 1'b0;
      bus.link_tdata[link]  = 64'h0;
    end

    if (!$value$plusargs("scenario=%s", scenario_path)) $fatal(1, "no +scenario=<file> given");
    if (!$value$plusargs("log=%s", log_path)) log_path = "sim.log";
    scenario = new();
    scenario.load(scenario_path);

    self_process = process::self();
    self_process.srandom(scenario.seed);
    for (int link = 0; link < LINK_COUNT; link++) begin
      drivers[link] = new(link, scenario.seed * 7 + 101 + 13 * link, bus);
    end
    sink = new(scenario.seed * 7 + 211, bus, scenario.sink_profile);
    host = new(scenario.seed * 7 + 307, bus);
    foreach (scenario.events[index]) begin
      if (scenario.events[index].has_stall) begin
        sink.set_event_profile(scenario.events[index].event_id, scenario.events[index].stall);
      end
    end

    logger.open(log_path, $sformatf(
                {
                  "TRACKS=%0d HADRONIC=%0d EM=%0d MUONS=%0d PAIR_UNITS=%0d LINK_LANES=%0d CANDIDATES=%0d ",
                  "test=%s seed=%0d events=%0d"
                },
                TRACKS,
                HADRONIC,
                EM,
                MUONS,
                PAIR_UNITS,
                LINK_LANES,
                CANDIDATES,
                scenario.test_name,
                scenario.seed,
                scenario.events.size()
                ));
    for (int link = 0; link < LINK_COUNT; link++) begin
      automatic logic [2:0] driven = 3'(link);
      fork
        drivers[driven].run();
      join_none
    end
    fork
      sink.run();
      host.run();
    join_none

    // Reset and configuration
    initial_reset_cycles = scenario.reset_cycles == 0 ? 1 : scenario.reset_cycles;
    wait (initial_reset_done);
    repeat (SETTLE_CYCLES) @(posedge clk);
    foreach (scenario.configuration[index]) host.push(scenario.configuration[index]);
    host.wait_idle();
    repeat (SETTLE_CYCLES) @(posedge clk);

    // Traffic and drain
    traffic_start  = bus.cycle;
    last_close     = plan_traffic(scenario, drivers, host, traffic_start);
    foreach (scenario.events[index]) begin
      foreach (scenario.events[index].ready_low_offsets[window]) begin
        sink.add_low_window(32'(int'(scenario.events[index].planned_close) +
                                scenario.events[index].ready_low_offsets[window]),
                            scenario.events[index].ready_low_lengths[window]);
      end
    end
    watchdog_limit = last_close + scenario.drain_cycles + WATCHDOG_MARGIN;
    while (bus.cycle < last_close + scenario.drain_cycles) @(posedge clk);
    host.wait_idle();

    // Final status
    final_reads = '{ADDRESS_STICKY, ADDRESS_EVENT_COUNT, ADDRESS_DROP_COUNT, ADDRESS_DISCARD_COUNT, ADDRESS_STATUS};
    foreach (final_reads[index]) begin
      host.push('{cycle: 0, write: 1'b0, address: final_reads[index], data: 32'h0, strobe: 4'h0, check: 1'b0,
                  expected: 32'h0});
    end
    host.wait_idle();
    repeat (SETTLE_CYCLES) @(posedge clk);
    logger.finish();

    $display(
        "test %s seed %0d: %0d events (%0d closes expected), traffic from cycle %0d, last planned close %0d, end %0d",
        scenario.test_name, scenario.seed, scenario.events.size(), scenario.expected_closes, traffic_start, last_close,
        bus.cycle);
    for (int index = host.completed.size() - $size(final_reads); index < host.completed.size(); index++) begin
      $display("  read %04h = %08h", host.completed[index].address, host.completed[index].data);
    end
    if (host.check_failures != 0) $fatal(1, "%0d APB reads differ from the scenario", host.check_failures);
    if (port_changes_off_edge != 0) begin
      $fatal(1, "port monitor: %0d output changes away from a rising edge of clk", port_changes_off_edge);
    end
    $finish;
  end

endmodule
