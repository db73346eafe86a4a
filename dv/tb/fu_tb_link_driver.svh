// =============================================================================
// fu_tb_link_driver.svh
// Valid-only input link source, one per link
// =============================================================================
class fu_tb_link_driver;

  int                link;
  string             name;
  int unsigned       seed;
  virtual fu_tb_if   bus;
  local link_beat_t  beats        [$];
  local int unsigned planned_last;

  function new(int link_number, int unsigned link_seed, virtual fu_tb_if link_bus);
    link         = link_number;
    name         = LINK_NAMES[link_number];
    seed         = link_seed;
    bus          = link_bus;
    planned_last = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Frame placement
  // ---------------------------------------------------------------------------
  // Places count words in the cycles first to close, in increasing order. A
  // closing frame puts its last word on close. A burst frame has no gaps.
  function void plan_positions(int unsigned count, int unsigned first, int unsigned close, bit closing, bit burst,
                               ref int unsigned positions[$]);
    int unsigned window;
    int unsigned last;
    int unsigned start;
    int unsigned needed;
    int unsigned remaining;

    positions.delete();
    if (count == 0) return;
    if (close < first || count > close - first + 1) begin
      $fatal(1, "%s link: %0d words do not fit in cycles %0d to %0d", name, count, first, close);
    end
    window = close - first + 1;

    if (closing) last = close;
    else last = first + count - 1 + $urandom_range(window - count);
    if (count == 1) begin
      positions.push_back(last);
      return;
    end

    if (burst) start = last - count + 1;
    else start = first + $urandom_range(last - first + 1 - count);
    positions.push_back(start);

    needed    = count - 2;
    remaining = last - start - 1;
    for (int unsigned cycle = start + 1; cycle < last && needed > 0; cycle++) begin
      if ($urandom_range(remaining - 1) < needed) begin
        positions.push_back(cycle);
        needed--;
      end
      remaining--;
    end
    positions.push_back(last);
  endfunction

  function void add_frame(ref logic [63:0] words[$], ref logic lasts[$], input int unsigned positions[$],
                          input int unsigned word_count);
    for (int unsigned index = 0; index < word_count; index++) begin
      if (positions[index] <= planned_last) begin
        $fatal(1, "%s link: word planned for cycle %0d after cycle %0d", name, positions[index], planned_last);
      end
      beats.push_back('{cycle: positions[index], data: words[index], last: lasts[index]});
      planned_last = positions[index];
    end
  endfunction

  function int unsigned last_planned_cycle();
    return planned_last;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle drive
  // ---------------------------------------------------------------------------
  // Between words the data and last lines carry random values, so any use of
  // them without tvalid shows up as a mismatch.
  task run();
    process self_process;
    self_process = process::self();
    self_process.srandom(seed);
    forever begin
      @(posedge bus.clk);
      if (beats.size() != 0 && beats[0].cycle <= bus.cycle) begin
        $fatal(1, "%s link: word for cycle %0d missed", name, beats[0].cycle);
      end
      if (beats.size() != 0 && beats[0].cycle == bus.cycle + 1) begin
        bus.link_tdata[link]  <= beats[0].data;
        bus.link_tlast[link]  <= beats[0].last;
        bus.link_tvalid[link] <= 1'b1;
        void'(beats.pop_front());
      end else begin
        bus.link_tdata[link]  <= {$urandom, $urandom};
        bus.link_tlast[link]  <= 1'($urandom);
        bus.link_tvalid[link] <= 1'b0;
      end
    end
  endtask

endclass
