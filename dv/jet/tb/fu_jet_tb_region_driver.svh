// =============================================================================
// fu_jet_tb_region_driver.svh
// Region link source playing planned correlator frames
// =============================================================================
class fu_jet_tb_region_driver;

  int                          region;
  int unsigned                 seed;
  int unsigned                 sent;
  bus_t                        bus;
  mailbox #(link_beat_t)       beats;

  // rst_n sampled at the last two edges
  local logic            [1:0] released;

  function new(int region_number, int unsigned region_seed, bus_t region_bus, mailbox#(link_beat_t) region_beats);
    region   = region_number;
    seed     = region_seed;
    bus      = region_bus;
    beats    = region_beats;
    sent     = 0;
    released = 2'b00;
  endfunction

  // region_tready comes from the two-stage reset synchronizer, so it is high
  // in a cycle when rst_n was high at the two edges before it and still is.
  local function void check_ready();
    logic expected;
    expected = bus.rst_n && released[0] && released[1];
    if (bus.region_tready[region] !== expected) begin
      $fatal(1, "region %0d: region_tready %b in cycle %0d, expected %0d", region, bus.region_tready[region],
             bus.cycle, expected);
    end
    if (bus.region_tvalid[region] && !bus.region_tready[region]) begin
      $fatal(1, "region %0d: word sent in cycle %0d while region_tready is low", region, bus.cycle);
    end
    released = {released[0], bus.rst_n};
  endfunction

  // Between words the data and last lines carry random values, so any use of
  // them without tvalid shows up as a mismatch. A word is presented only in a
  // cycle whose region_tready is already known to be high, and the scenario
  // keeps words out of the cycles in which a reset starts.
  task run();
    process     self_process;
    link_beat_t beat;
    bit         have;
    self_process = process::self();
    self_process.srandom(seed);
    have = 1'b0;
    forever begin
      @(posedge bus.clk);
      check_ready();
      if (!have) have = beats.try_get(beat) != 0;
      if (have && beat.cycle <= bus.cycle) begin
        $fatal(1, "region %0d: word for cycle %0d missed", region, beat.cycle);
      end
      if (have && beat.cycle == bus.cycle + 1) begin
        if (!(released[0] && released[1])) begin
          $fatal(1, "region %0d: word planned for cycle %0d while region_tready is low", region, beat.cycle);
        end
        bus.region_tdata[region]  <= beat.data;
        bus.region_tlast[region]  <= beat.last;
        bus.region_tvalid[region] <= 1'b1;
        have = 1'b0;
        sent++;
      end else begin
        bus.region_tdata[region]  <= {$urandom, $urandom};
        bus.region_tlast[region]  <= 1'($urandom);
        bus.region_tvalid[region] <= 1'b0;
      end
    end
  endtask

endclass
