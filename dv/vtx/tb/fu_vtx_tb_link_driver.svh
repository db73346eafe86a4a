// =============================================================================
// fu_vtx_tb_link_driver.svh
// Valid-only track link source playing planned words
// =============================================================================
class fu_vtx_tb_link_driver;

  int                    link;
  int unsigned           seed;
  int unsigned           sent;
  bus_t                  bus;
  mailbox #(link_beat_t) beats;

  function new(int link_number, int unsigned link_seed, bus_t link_bus, mailbox#(link_beat_t) link_beats);
    link  = link_number;
    seed  = link_seed;
    bus   = link_bus;
    beats = link_beats;
    sent  = 0;
  endfunction

  // Between words the data and last lines carry random values, so any use of
  // them without tvalid shows up as a mismatch.
  task run();
    process     self_process;
    link_beat_t beat;
    bit         have;
    self_process = process::self();
    self_process.srandom(seed);
    have = 1'b0;
    forever begin
      @(posedge bus.clk);
      if (!have) have = beats.try_get(beat) != 0;
      if (have && beat.cycle <= bus.cycle) begin
        $fatal(1, "link %0d: word for cycle %0d missed", link, beat.cycle);
      end
      if (have && beat.cycle == bus.cycle + 1) begin
        bus.track_tdata[link]  <= beat.data;
        bus.track_tlast[link]  <= beat.last;
        bus.track_tvalid[link] <= 1'b1;
        have = 1'b0;
        sent++;
      end else begin
        bus.track_tdata[link]  <= {$urandom, $urandom};
        bus.track_tlast[link]  <= 1'($urandom);
        bus.track_tvalid[link] <= 1'b0;
      end
    end
  endtask

endclass
