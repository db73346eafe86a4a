// =============================================================================
// fu_jet_tb_harness.svh
// Clock, reset, region drivers and fu_jet_top of a testbench
// =============================================================================
// Included in the body of a testbench top, which provides REGIONS, KEPT and
// a count_cycle function that writes each new cycle number to its interface
// before the edge that ends the cycle.

logic        clk = 1'b0;
int unsigned watchdog_limit = 32'hFFFF_FFFF;

fu_jet_tb_if #(.REGIONS(REGIONS)) jet_bus (.clk(clk));

// -----------------------------------------------------------------------------
// Clock and cycle count
// -----------------------------------------------------------------------------
// The first rising edge ends cycle 0, at time CYCLE_TIME, and the reset falls
// at time 1, before any edge. A cycle spans CYCLE_TIME steps, so rst_n can
// move at nine points between two edges.
initial begin : clock_run
  int unsigned cycle;
  cycle = 0;
  count_cycle(cycle);
  #CYCLE_TIME;
  clk = 1'b1;
  #HALF_CYCLE;
  clk = 1'b0;
  forever begin
    #HALF_CYCLE;
    cycle++;
    count_cycle(cycle);
    clk = 1'b1;
    #HALF_CYCLE;
    clk = 1'b0;
  end
end

// -----------------------------------------------------------------------------
// Jet engine
// -----------------------------------------------------------------------------
logic [REGIONS*64-1:0] region_tdata;
logic [   REGIONS-1:0] region_tvalid;
logic [   REGIONS-1:0] region_tlast;
logic [   REGIONS-1:0] region_tready;

always_comb begin
  for (int region = 0; region < REGIONS; region++) begin
    region_tdata[64*region+:64]    = jet_bus.region_tdata[region];
    region_tvalid[region]          = jet_bus.region_tvalid[region];
    region_tlast[region]           = jet_bus.region_tlast[region];
    jet_bus.region_tready[region] = region_tready[region];
  end
end

fu_jet_top #(
    .REGIONS(REGIONS),
    .KEPT   (KEPT)
) u_jet_engine (
    .clk          (clk),
    .rst_n        (jet_bus.rst_n),
    .region_tdata (region_tdata),
    .region_tvalid(region_tvalid),
    .region_tlast (region_tlast),
    .region_tready(region_tready),
    .jet_tdata    (jet_bus.jet_tdata),
    .jet_tvalid   (jet_bus.jet_tvalid),
    .jet_tlast    (jet_bus.jet_tlast),
    .apb_paddr    (jet_bus.apb_paddr),
    .apb_psel     (jet_bus.apb_psel),
    .apb_penable  (jet_bus.apb_penable),
    .apb_pwrite   (jet_bus.apb_pwrite),
    .apb_pwdata   (jet_bus.apb_pwdata),
    .apb_pstrb    (jet_bus.apb_pstrb),
    .apb_pprot    (jet_bus.apb_pprot),
    .apb_prdata   (jet_bus.apb_prdata),
    .apb_pready   (jet_bus.apb_pready),
    .apb_pslverr  (jet_bus.apb_pslverr),
    .irq          (jet_bus.irq)
);

fu_jet_tb_logger #(.REGIONS(REGIONS)) jet_logger (.bus(jet_bus));

function automatic void jet_log_open(string path, string test_name, int unsigned seed);
  string settings;
  settings = $sformatf("REGIONS=%0d KEPT=%0d test=%s seed=%0d", REGIONS, KEPT, test_name, seed);
  jet_logger.open(path, settings);
endfunction

// -----------------------------------------------------------------------------
// Watchdog
// -----------------------------------------------------------------------------
// The result monitor fails the run when an expected frame does not come.
// This limit catches a run whose sequence never reaches its END.
always @(posedge clk) begin
  if (jet_bus.cycle >= watchdog_limit) begin
    $fatal(1, "watchdog: test still running at cycle %0d", jet_bus.cycle);
  end
end

// -----------------------------------------------------------------------------
// Power-on window
// -----------------------------------------------------------------------------
// The flops hold their power-on values until rst_n has passed both
// synchronizer stages, with A + 1, the second edge that samples it low. Every
// check therefore starts at edge A + 2, the first edge at which the datasheet
// defines the outputs.
initial begin : power_on_window
  int unsigned low_edges;
  low_edges = 0;
  jet_bus.outputs_defined = 1'b0;
  $assertoff;
  while (low_edges < 2) begin
    @(posedge clk);
    if (!jet_bus.rst_n) begin
      low_edges++;
    end else if (low_edges != 0) begin
      $fatal(1, "power-on reset sampled low at one edge only, in cycle %0d", jet_bus.cycle - 1);
    end
  end
  @(negedge clk);
  $asserton;
  jet_bus.outputs_defined = 1'b1;
end

// -----------------------------------------------------------------------------
// Port edges
// -----------------------------------------------------------------------------
// Every output may change only in the time step of a rising edge of clk,
// where a neighbour on the same clock samples it. The monitor runs from time
// 0 whatever the assertion control, and the values set up at time 0 are no
// change.
time last_rise;

initial last_rise = 0;

always @(posedge clk) last_rise <= $time;

function automatic void port_moved(string port);
  if ($time != 0 && $time != last_rise) begin
    $fatal(1, "port edge: %s changed at time %0t, inside cycle %0d, away from a rising edge of clk", port, $time,
           ($time + time'(CYCLE_TIME) - 1) / time'(CYCLE_TIME) - 1);
  end
endfunction

always @(region_tready) port_moved("region_tready");
always @(jet_bus.jet_tdata) port_moved("jet_tdata");
always @(jet_bus.jet_tvalid) port_moved("jet_tvalid");
always @(jet_bus.jet_tlast) port_moved("jet_tlast");
always @(jet_bus.apb_prdata) port_moved("apb_prdata");
always @(jet_bus.apb_pready) port_moved("apb_pready");
always @(jet_bus.apb_pslverr) port_moved("apb_pslverr");
always @(jet_bus.irq) port_moved("irq");

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------
// rst_n moves only between edges. A point within a cycle counts the steps
// after the edge that starts the cycle, HALF_CYCLE being the falling clock
// edge.

// rst_n is low from time 1, and the edge ending cycle length samples it high
task automatic reset_start(int unsigned length);
  #1;
  jet_bus.rst_n = 1'b0;
  while (jet_bus.cycle + 1 < length) @(posedge clk);
  @(negedge clk);
  jet_bus.rst_n = 1'b1;
endtask

// Waits from a point between edges to the given point of a later cycle
task automatic reset_point(int unsigned cycle, int unsigned point);
  if (point == 0 || point >= CYCLE_TIME) $fatal(1, "reset point %0d of cycle %0d is on an edge", point, cycle);
  @(posedge clk);
  while (jet_bus.cycle + 1 < cycle) @(posedge clk);
  if (jet_bus.cycle + 1 != cycle) $fatal(1, "reset edge of cycle %0d planned after cycle %0d", cycle, jet_bus.cycle);
  repeat (point) #1;
endtask

// rst_n falls at point fall of cycle first, and rises at point rise of cycle
// first + length, so the edges ending cycles first to first + length - 1
// sample it low
task automatic reset_pulse(int unsigned first, int unsigned length, int unsigned fall, int unsigned rise);
  reset_point(first, fall);
  jet_bus.rst_n = 1'b0;
  reset_point(first + length, rise);
  jet_bus.rst_n = 1'b1;
endtask

// -----------------------------------------------------------------------------
// Region drivers, APB host and result monitor
// -----------------------------------------------------------------------------
fu_jet_tb_pkg::fu_jet_tb_region_driver  jet_drivers[REGIONS];
fu_jet_tb_pkg::fu_jet_tb_apb_host       jet_host;
fu_jet_tb_pkg::fu_jet_tb_result_monitor jet_monitor;

function automatic void jet_idle();
  jet_bus.rst_n       = 1'b1;
  jet_bus.apb_psel    = 1'b0;
  jet_bus.apb_penable = 1'b0;
  for (int region = 0; region < REGIONS; region++) begin
    jet_bus.region_tvalid[region] = 1'b0;
    jet_bus.region_tlast[region]  = 1'b0;
    jet_bus.region_tdata[region]  = 64'h0;
  end
endfunction

// Every driver and the host seed their own process, so the order in which
// they start does not change the stimulus.
task automatic jet_start(fu_jet_tb_pkg::fu_jet_tb_scenario scenario);
  for (int region = 0; region < REGIONS; region++) begin
    jet_drivers[region] = new(region, scenario.seed * 7 + 101 + 13 * region, jet_bus, scenario.beats[region],
                              scenario.hold, scenario.handshakes[region]);
  end
  jet_host    = new(scenario.seed * 7 + 307, jet_bus, scenario.apb_actions);
  jet_monitor = new(jet_bus, WATCHDOG_SLACK);
  jet_monitor.expect_frames(scenario.frames);
  for (int region = 0; region < REGIONS; region++) begin
    automatic logic [$clog2(REGIONS)-1:0] driven = $clog2(REGIONS)'(region);
    fork
      jet_drivers[driven].run();
    join_none
  end
  fork
    jet_host.run();
    jet_monitor.run();
  join_none
endtask

function automatic int unsigned jet_words_held();
  int unsigned held = 0;
  foreach (jet_drivers[region]) held += jet_drivers[region].held;
  return held;
endfunction

function automatic int unsigned jet_words_sent();
  int unsigned sent = 0;
  foreach (jet_drivers[region]) sent += jet_drivers[region].sent;
  return sent;
endfunction
