// =============================================================================
// fu_vtx_tb_harness.svh
// Clock, reset, track drivers and fu_vtx_top of a testbench
// =============================================================================
// Included in the body of a testbench top, which provides TRACK_LINKS,
// LINK_TRACKS, OUTPUT_LINKS and a count_cycle function that writes each new
// cycle number to its interfaces before the edge that ends the cycle.

logic        clk = 1'b0;
int unsigned watchdog_limit = 32'hFFFF_FFFF;

fu_vtx_tb_if #(
    .TRACK_LINKS (TRACK_LINKS),
    .OUTPUT_LINKS(OUTPUT_LINKS)
) vertex_bus (
    .clk(clk)
);

// -----------------------------------------------------------------------------
// Clock and cycle count
// -----------------------------------------------------------------------------
// A cycle lasts CLOCK_STEPS time steps, so a reset can fall or rise at any
// step inside a cycle. The first rising edge ends cycle 0, at time
// CLOCK_STEPS. The reset falls at time 1, before any edge.
localparam int unsigned CLOCK_HIGH = fu_vtx_tb_pkg::CLOCK_STEPS / 2;

initial begin : clock_run
  int unsigned cycle;
  cycle = 0;
  count_cycle(cycle);
  #(fu_vtx_tb_pkg::CLOCK_STEPS);
  clk = 1'b1;
  #(CLOCK_HIGH);
  clk = 1'b0;
  forever begin
    #(fu_vtx_tb_pkg::CLOCK_STEPS - CLOCK_HIGH);
    cycle++;
    count_cycle(cycle);
    clk = 1'b1;
    #(CLOCK_HIGH);
    clk = 1'b0;
  end
end

// -----------------------------------------------------------------------------
// Vertex finder
// -----------------------------------------------------------------------------
logic [TRACK_LINKS*64-1:0]  track_tdata;
logic [ TRACK_LINKS-1:0]    track_tvalid;
logic [ TRACK_LINKS-1:0]    track_tlast;
logic [OUTPUT_LINKS*64-1:0] vertex_tdata;
logic [OUTPUT_LINKS-1:0]    vertex_tvalid;
logic [OUTPUT_LINKS-1:0]    vertex_tlast;

always_comb begin
  for (int link = 0; link < TRACK_LINKS; link++) begin
    track_tdata[64*link+:64] = vertex_bus.track_tdata[link];
    track_tvalid[link]       = vertex_bus.track_tvalid[link];
    track_tlast[link]        = vertex_bus.track_tlast[link];
  end
  for (int link = 0; link < OUTPUT_LINKS; link++) begin
    vertex_bus.vertex_tdata[link]  = vertex_tdata[64*link+:64];
    vertex_bus.vertex_tvalid[link] = vertex_tvalid[link];
    vertex_bus.vertex_tlast[link]  = vertex_tlast[link];
  end
end

fu_vtx_top #(
    .TRACK_LINKS (TRACK_LINKS),
    .LINK_TRACKS (LINK_TRACKS),
    .OUTPUT_LINKS(OUTPUT_LINKS)
) u_vertex_finder (
    .clk          (clk),
    .rst_n        (vertex_bus.rst_n),
    .track_tdata  (track_tdata),
    .track_tvalid (track_tvalid),
    .track_tlast  (track_tlast),
    .vertex_tdata (vertex_tdata),
    .vertex_tvalid(vertex_tvalid),
    .vertex_tlast (vertex_tlast),
    .apb_paddr    (vertex_bus.apb_paddr),
    .apb_psel     (vertex_bus.apb_psel),
    .apb_penable  (vertex_bus.apb_penable),
    .apb_pwrite   (vertex_bus.apb_pwrite),
    .apb_pwdata   (vertex_bus.apb_pwdata),
    .apb_pstrb    (vertex_bus.apb_pstrb),
    .apb_pprot    (vertex_bus.apb_pprot),
    .apb_prdata   (vertex_bus.apb_prdata),
    .apb_pready   (vertex_bus.apb_pready),
    .apb_pslverr  (vertex_bus.apb_pslverr),
    .irq          (vertex_bus.irq)
);

fu_vtx_tb_logger #(
    .TRACK_LINKS (TRACK_LINKS),
    .OUTPUT_LINKS(OUTPUT_LINKS)
) vertex_logger (
    .bus(vertex_bus)
);

function automatic void vertex_log_open(string path, string test_name, int unsigned seed);
  string settings;
  settings = $sformatf(
      "TRACK_LINKS=%0d LINK_TRACKS=%0d OUTPUT_LINKS=%0d test=%s seed=%0d",
      TRACK_LINKS,
      LINK_TRACKS,
      OUTPUT_LINKS,
      test_name,
      seed
  );
  vertex_logger.open(path, settings);
endfunction

// -----------------------------------------------------------------------------
// Watchdog
// -----------------------------------------------------------------------------
always @(posedge clk) begin
  if (vertex_bus.cycle >= watchdog_limit) begin
    $fatal(1, "watchdog: test still running at cycle %0d", vertex_bus.cycle);
  end
end

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------
// Both edges of rst_n fall inside a cycle, away from the rising clock edge,
// so each edge of rst_n reaches the synchronizer at the next rising edge.

// rst_n is low from time 1 to the middle of cycle length, so it is sampled
// low at edges 0 to length - 1
task automatic reset_start(int unsigned length);
  #1;
  vertex_bus.rst_n = 1'b0;
  while (vertex_bus.cycle + 1 < length) @(posedge clk);
  @(negedge clk);
  vertex_bus.rst_n = 1'b1;
endtask

// rst_n falls fall steps into cycle first and rises rise steps into cycle
// first + length, so it is sampled low at edges first to first + length - 1.
// Both steps are checked to lie inside the cycle, so neither delay is zero.
/* verilator lint_off ZERODLY */
task automatic reset_pulse(int unsigned first, int unsigned length, int unsigned fall = CLOCK_HIGH,
                           int unsigned rise = CLOCK_HIGH);
  if (vertex_bus.cycle + 1 >= first || length == 0 || fall == 0 || fall >= fu_vtx_tb_pkg::CLOCK_STEPS
      || rise == 0 || rise >= fu_vtx_tb_pkg::CLOCK_STEPS) begin
    $fatal(1, "reset of %0d cycles at cycle %0d, steps %0d and %0d, cannot be driven from cycle %0d", length,
           first, fall, rise, vertex_bus.cycle + 1);
  end
  while (vertex_bus.cycle + 1 < first) @(posedge clk);
  #(fall);
  vertex_bus.rst_n = 1'b0;
  while (vertex_bus.cycle + 1 < first + length) @(posedge clk);
  #(rise);
  vertex_bus.rst_n = 1'b1;
endtask
/* verilator lint_on ZERODLY */

// -----------------------------------------------------------------------------
// Track drivers and APB host
// -----------------------------------------------------------------------------
fu_vtx_tb_pkg::fu_vtx_tb_link_driver vertex_drivers[TRACK_LINKS];
fu_vtx_tb_pkg::fu_vtx_tb_apb_host    vertex_host;

function automatic void vertex_idle();
  vertex_bus.rst_n       = 1'b1;
  vertex_bus.apb_psel    = 1'b0;
  vertex_bus.apb_penable = 1'b0;
  for (int link = 0; link < TRACK_LINKS; link++) begin
    vertex_bus.track_tvalid[link] = 1'b0;
    vertex_bus.track_tlast[link]  = 1'b0;
    vertex_bus.track_tdata[link]  = 64'h0;
  end
endfunction

// Every driver and the host seed their own process, so the order in which
// they start does not change the stimulus.
task automatic vertex_start(int unsigned seed, mailbox#(fu_vtx_tb_pkg::link_beat_t) beats[TRACK_LINKS],
                            mailbox#(fu_vtx_tb_pkg::apb_action_t) actions);
  for (int link = 0; link < TRACK_LINKS; link++) begin
    vertex_drivers[link] = new(link, seed * 7 + 101 + 13 * link, vertex_bus, beats[link]);
  end
  vertex_host = new(seed * 7 + 307, vertex_bus, actions);
  for (int link = 0; link < TRACK_LINKS; link++) begin
    automatic logic [$clog2(TRACK_LINKS)-1:0] driven = $clog2(TRACK_LINKS)'(link);
    fork
      vertex_drivers[driven].run();
    join_none
  end
  fork
    vertex_host.run();
  join_none
endtask

function automatic int unsigned vertex_words_sent();
  int unsigned sent = 0;
  foreach (vertex_drivers[link]) sent += vertex_drivers[link].sent;
  return sent;
endfunction
