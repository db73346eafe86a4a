// =============================================================================
// fu_jet_tb_region_driver.svh
// Region link source playing planned correlator frames
// =============================================================================
class fu_jet_tb_region_driver;

  int                          region;
  int unsigned                 seed;
  int unsigned                 sent;
  int unsigned                 held;
  bit                          hold;
  bus_t                        bus;
  mailbox #(link_beat_t)       beats;
  handshake_expect_t           handshakes [$];

  // rst_n sampled at the last two edges
  local logic            [1:0] released;
  local bit                    presenting;

  function new(int region_number, int unsigned region_seed, bus_t region_bus, mailbox#(link_beat_t) region_beats,
               bit hold_words, handshake_expect_t region_handshakes[$]);
    region     = region_number;
    seed       = region_seed;
    bus        = region_bus;
    beats      = region_beats;
    hold       = hold_words;
    handshakes = region_handshakes;
    sent       = 0;
    held       = 0;
    released   = 2'b00;
    presenting = 1'b0;
  endfunction

  // region_tready is the synchronized reset, so in each cycle it shows rst_n
  // as sampled at the edge two before.
  local function void check_ready();
    logic expected;
    expected = released[1];
    if (bus.outputs_defined && bus.region_tready[region] !== expected) begin
      $fatal(1, "region %0d: region_tready %b in cycle %0d, expected %0d", region, bus.region_tready[region],
             bus.cycle, expected);
    end
    if (!hold && bus.region_tvalid[region] && !bus.region_tready[region]) begin
      $fatal(1, "region %0d: word sent in cycle %0d while region_tready is low", region, bus.cycle);
    end
    released = {released[0], bus.rst_n};
  endfunction

  // A word presented in a cycle is transferred with the edge ending it when
  // region_tready is high, and is otherwise held, so the driver's view of a
  // transfer is the value of region_tready at that edge.
  local function void check_handshake(bit taken);
    if (handshakes.size() == 0 || handshakes[0].cycle != bus.cycle) return;
    if (!presenting) begin
      $fatal(1, "region %0d: no word presented in cycle %0d, whose transfer the test checks", region, bus.cycle);
    end
    if (taken != handshakes[0].taken) begin
      $fatal(1, "region %0d: word of cycle %0d %s with the edge ending it, expected %s", region, bus.cycle,
             taken ? "transferred" : "not transferred", handshakes[0].taken ? "transferred" : "held");
    end
    void'(handshakes.pop_front());
  endfunction

  // Between words the data and last lines carry random values, so any use of
  // them without tvalid shows up as a mismatch. Without hold a word is
  // presented only in a cycle whose region_tready is already known to be
  // high. With hold the driver acts as a correlator's output: a word is
  // presented from its planned cycle and held until it is transferred, and
  // the words planned behind it follow back to back.
  task run();
    process     self_process;
    link_beat_t beat;
    bit         have;
    bit         taken;
    self_process = process::self();
    self_process.srandom(seed);
    have = 1'b0;
    forever begin
      @(posedge bus.clk);
      check_ready();
      taken = presenting && bus.region_tready[region];
      if (handshakes.size() != 0 && handshakes[0].cycle < bus.cycle) begin
        $fatal(1, "region %0d: handshake check of cycle %0d missed", region, handshakes[0].cycle);
      end
      check_handshake(taken);
      if (taken) begin
        presenting = 1'b0;
        sent++;
      end else if (presenting) begin
        held++;
        continue;
      end
      if (!have) have = beats.try_get(beat) != 0;
      if (have && !hold && beat.cycle <= bus.cycle) begin
        $fatal(1, "region %0d: word for cycle %0d missed", region, beat.cycle);
      end
      if (have && beat.cycle <= bus.cycle + 1) begin
        if (!hold && !released[1]) begin
          $fatal(1, "region %0d: word planned for cycle %0d while region_tready is low", region, beat.cycle);
        end
        bus.region_tdata[region]  <= beat.data;
        bus.region_tlast[region]  <= beat.last;
        bus.region_tvalid[region] <= 1'b1;
        presenting = 1'b1;
        have       = 1'b0;
      end else begin
        bus.region_tdata[region]  <= {$urandom, $urandom};
        bus.region_tlast[region]  <= 1'($urandom);
        bus.region_tvalid[region] <= 1'b0;
      end
    end
  endtask

endclass
