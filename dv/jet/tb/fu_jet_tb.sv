// =============================================================================
// fu_jet_tb.sv
// Top-level testbench of fu_jet_top
// =============================================================================
module fu_jet_tb;
  import fu_jet_tb_pkg::*;

  localparam int unsigned WATCHDOG_MARGIN = 2000;
  localparam int unsigned WATCHDOG_SLACK = 64;

  function automatic void count_cycle(int unsigned cycle);
    jet_bus.cycle = cycle;
  endfunction

  `include "fu_jet_tb_harness.svh"

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin : sequence_run
    fu_jet_tb_scenario scenario;
    process            self_process;
    string             scenario_path;
    string             log_path;
    int unsigned       sent;

    jet_idle();

    if (!$value$plusargs("scenario=%s", scenario_path)) $fatal(1, "no +scenario=<file> given");
    if (!$value$plusargs("log=%s", log_path)) log_path = "sim.log";
    scenario = new();
    scenario.load(scenario_path);
    watchdog_limit = scenario.end_cycle + WATCHDOG_MARGIN;

    self_process   = process::self();
    self_process.srandom(scenario.seed);
    jet_start(scenario);
    jet_log_open(log_path, scenario.test_name, scenario.seed);

    reset_start(scenario.reset_cycles);
    foreach (scenario.resets[index]) begin
      reset_pulse(scenario.resets[index].cycle, scenario.resets[index].length, scenario.resets[index].fall,
                  scenario.resets[index].rise);
    end

    while (jet_bus.cycle < scenario.end_cycle) @(posedge clk);
    jet_logger.finish();

    sent = jet_words_sent();
    $display("test %s seed %0d: %0d of %0d words sent, %0d APB transfers (%0d late), %0d output words in %0d frames",
             scenario.test_name, scenario.seed, sent, scenario.beat_count, jet_host.completed, jet_host.late,
             jet_monitor.words_seen, jet_monitor.frames_seen);
    if (scenario.hold) $display("test %s: words held %0d cycles in all", scenario.test_name, jet_words_held());
    foreach (jet_drivers[region]) begin
      if (jet_drivers[region].handshakes.size() != 0) begin
        $fatal(1, "region %0d: handshake check of cycle %0d not reached", region,
               jet_drivers[region].handshakes[0].cycle);
      end
    end
    $display("test %s: %0d of %0d expected frames seen, end %0d", scenario.test_name, jet_monitor.frames_matched,
             scenario.frames.size(), jet_bus.cycle);
    if (sent != scenario.beat_count) $fatal(1, "%0d planned words were not sent", scenario.beat_count - sent);
    if (scenario.apb_actions.num() != 0) $fatal(1, "%0d APB transfers were not run", scenario.apb_actions.num());
    jet_monitor.finish(jet_bus.cycle);
    $finish;
  end

endmodule
