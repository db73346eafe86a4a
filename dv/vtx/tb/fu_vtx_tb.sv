// =============================================================================
// fu_vtx_tb.sv
// Top-level testbench of fu_vtx_top
// =============================================================================
module fu_vtx_tb;
  import fu_vtx_tb_pkg::*;

  localparam int unsigned WATCHDOG_MARGIN = 2000;

  function automatic void count_cycle(int unsigned cycle);
    vertex_bus.cycle = cycle;
  endfunction

  `include "fu_vtx_tb_harness.svh"

  // ---------------------------------------------------------------------------
  // Power-on
  // ---------------------------------------------------------------------------
  // The flops hold unknown values until edge A + 1, A the first edge that
  // samples rst_n low. Assertions run from edge A + 2, the first at which
  // the datasheet defines the outputs.
  initial begin : power_on
    $assertoff;
    do @(posedge clk); while (vertex_bus.rst_n);
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin : sequence_run
    fu_vtx_tb_scenario scenario;
    process            self_process;
    string             scenario_path;
    string             log_path;
    int unsigned       sent;

    vertex_idle();

    if (!$value$plusargs("scenario=%s", scenario_path)) $fatal(1, "no +scenario=<file> given");
    if (!$value$plusargs("log=%s", log_path)) log_path = "sim.log";
    scenario = new();
    scenario.load(scenario_path);
    watchdog_limit = scenario.end_cycle + WATCHDOG_MARGIN;

    self_process   = process::self();
    self_process.srandom(scenario.seed);
    vertex_start(scenario.seed, scenario.beats, scenario.apb_actions);
    vertex_log_open(log_path, scenario.test_name, scenario.seed);

    reset_start(scenario.reset_cycles);
    foreach (scenario.resets[index]) begin
      reset_pulse(scenario.resets[index].cycle, scenario.resets[index].length, scenario.resets[index].fall,
                  scenario.resets[index].rise);
    end

    while (vertex_bus.cycle < scenario.end_cycle) @(posedge clk);
    vertex_logger.finish();

    sent = vertex_words_sent();
    $display("test %s seed %0d: %0d of %0d words sent, %0d APB transfers (%0d late), %0d output words, end %0d",
             scenario.test_name, scenario.seed, sent, scenario.beat_count, vertex_host.completed, vertex_host.late,
             vertex_logger.output_words, vertex_bus.cycle);
    if (sent != scenario.beat_count) $fatal(1, "%0d planned words were not sent", scenario.beat_count - sent);
    if (scenario.apb_actions.num() != 0) $fatal(1, "%0d APB transfers were not run", scenario.apb_actions.num());
    $finish;
  end

endmodule
