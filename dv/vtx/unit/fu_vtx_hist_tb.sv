// =============================================================================
// fu_vtx_hist_tb.sv
// Unit test of the partial histogram against a reference
// =============================================================================
// The reference applies every track at its histogram stage cycle, exactly as
// the datasheet adds it, and clears a bank at its header. The stimulus keeps
// the unit's input contract: a header opens the fill bank's frame after every
// flip, and the merge reads only the other bank, three or more cycles after
// its last track or header. Blocking assignments in the stimulus tasks
// update the reference, and random draws and bank indices use only some of
// their bits.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module fu_vtx_hist_tb;

  localparam int BINS = 256;
  localparam int WORDS = 52;
  localparam int LANES = 5;
  localparam int PARTIAL_WIDTH = 12;
  localparam int PARTIAL_MAXIMUM = 4095;
  localparam int WORD_WIDTH = LANES * PARTIAL_WIDTH;
  localparam int SETTLE_CYCLES = 3;
  localparam int NEVER = -1000;

  // ---------------------------------------------------------------------------
  // Clock, run control and counters
  // ---------------------------------------------------------------------------
  logic        clk;
  // The reset is asynchronous in the unit and sampled by the checker
  /* verilator lint_off SYNCASYNCNET */
  logic        rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  int          cycle = 0;
  int unsigned seed = 1;
  int unsigned random_cycles = 60000;
  int unsigned errors = 0;
  int unsigned read_checks = 0;
  int unsigned saturate_checks = 0;
  int unsigned tracks_added = 0;
  int unsigned saturating_tracks = 0;
  int unsigned cancelled_tracks = 0;
  int unsigned landed_across_flip = 0;
  int unsigned spacing_hits[1:5];
  int unsigned merges = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The unit's flops hold unknown values until the first rising edge with
  // rst_n low resets them. Assertions run from the next edge, the first at
  // which the outputs are defined.
  initial begin : power_on
    $assertoff;
    do @(posedge clk); while (rst_n);
    @(negedge clk);
    $asserton;
  end

  task automatic report_error(input string message);
    errors++;
    if (errors <= 30) $display("cycle %0d ERROR %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                    in_hist_object = 1'b0;
  logic                    in_hist_header = 1'b0;
  logic [            15:0] in_hist_pt = '0;
  logic [             3:0] in_hist_quality = '0;
  logic [             5:0] in_hist_word = '0;
  logic [             2:0] in_hist_lane = '0;
  logic                    in_fill_bank = 1'b0;
  logic [             3:0] csr_quality_min = '0;
  logic [            15:0] csr_pt_min = '0;
  logic [            15:0] csr_pt_cap = 16'hFFFF;
  logic                    merge_read_enable = 1'b0;
  logic [             5:0] merge_read_word = '0;
  logic                    merge_read_bank = 1'b0;
  logic [  WORD_WIDTH-1:0] hist_read_data;
  logic [             1:0] hist_saturate;

  fu_vtx_hist dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_hist_object   (in_hist_object),
      .in_hist_header   (in_hist_header),
      .in_hist_pt       (in_hist_pt),
      .in_hist_quality  (in_hist_quality),
      .in_hist_word     (in_hist_word),
      .in_hist_lane     (in_hist_lane),
      .in_fill_bank     (in_fill_bank),
      .csr_quality_min  (csr_quality_min),
      .csr_pt_min       (csr_pt_min),
      .csr_pt_cap       (csr_pt_cap),
      .merge_read_enable(merge_read_enable),
      .merge_read_word  (merge_read_word),
      .merge_read_bank  (merge_read_bank),
      .hist_read_data   (hist_read_data),
      .hist_saturate    (hist_saturate)
  );

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  int          reference_bin      [2][BINS];
  bit          reference_saturate [2];
  int          last_activity      [2];
  int          last_track_cycle   [2];
  int          last_track_bin     [2];

  function automatic void reference_clear(input int bank);
    for (int bin = 0; bin < BINS; bin++) reference_bin[bank][bin] = 0;
    reference_saturate[bank] = 1'b0;
  endfunction

  function automatic int track_weight(input logic [15:0] pt, input logic [3:0] quality,
                                      input logic [3:0] quality_min, input logic [15:0] pt_min,
                                      input logic [15:0] pt_cap);
    int pt_value = int'(pt);
    int cap_value = int'(pt_cap);
    if (quality < quality_min || pt < pt_min) return -1;
    return (pt_value < cap_value ? pt_value : cap_value) >> 1;
  endfunction

  function automatic logic [WORD_WIDTH-1:0] reference_word(input int bank, input int word);
    logic [WORD_WIDTH-1:0] packed_word = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (word * LANES + lane < BINS) begin
        packed_word[lane*PARTIAL_WIDTH+:PARTIAL_WIDTH] = PARTIAL_WIDTH'(reference_bin[bank][word*LANES+lane]);
      end
    end
    return packed_word;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          header;
    bit          object;
    logic [15:0] pt;
    logic [3:0]  quality;
    int          bin;
  } operation_t;

  bit                    fill_bank = 1'b0;
  bit                    need_header = 1'b1;
  bit                    merge_active = 1'b0;
  bit                    merge_bank = 1'b0;
  int                    merge_word = 0;
  bit                    merge_random = 1'b0;
  int                    merge_remaining = 0;
  bit                    read_pending = 1'b0;
  logic [WORD_WIDTH-1:0] read_expected;
  int                    read_word_pending;
  bit                    read_bank_pending;
  bit                    release_pending = 1'b0;
  logic [3:0]            next_quality_min = '0;
  logic [15:0]           next_pt_min = '0;
  logic [15:0]           next_pt_cap = 16'hFFFF;

  function automatic operation_t idle_operation();
    operation_t operation;
    operation.header  = 1'b0;
    operation.object  = 1'b0;
    operation.pt      = 16'($urandom);
    operation.quality = 4'($urandom);
    operation.bin     = int'($urandom_range(0, BINS - 1));
    return operation;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  // Outputs of the cycle are checked at the falling edge, then the inputs of
  // the cycle are driven and the reference takes them, as the edge ending the
  // cycle does.
  task automatic tick(input operation_t operation);
    int  weight;
    int  exact;
    int  bank;
    int  word;
    bit  reading;
    @(negedge clk);
    cycle++;
    if (release_pending) begin
      rst_n           = 1'b1;
      release_pending = 1'b0;
    end

    // Checks of this cycle's outputs
    if (read_pending) begin
      read_checks++;
      if (hist_read_data !== read_expected) begin
        report_error($sformatf("bank %0d word %0d read %h, expected %h", read_bank_pending, read_word_pending,
                               hist_read_data, read_expected));
      end
      read_pending = 1'b0;
    end
    for (int check_bank = 0; check_bank < 2; check_bank++) begin
      if (cycle - last_activity[check_bank] > SETTLE_CYCLES) begin
        saturate_checks++;
        if (hist_saturate[check_bank] !== reference_saturate[check_bank]) begin
          report_error($sformatf("bank %0d saturate flag %b, expected %b", check_bank, hist_saturate[check_bank],
                                 reference_saturate[check_bank]));
        end
      end
    end

    // Contract of the stimulus itself
    if (operation.object && need_header && !operation.header) $fatal(1, "testbench: track before the header");
    if (operation.object && operation.header) $fatal(1, "testbench: header and track in one cycle");
    if (merge_active && merge_bank == fill_bank) $fatal(1, "testbench: flip during a merge");

    // Configuration, track and header
    csr_quality_min = next_quality_min;
    csr_pt_min      = next_pt_min;
    csr_pt_cap      = next_pt_cap;
    bank = int'(fill_bank);
    in_fill_bank   = fill_bank;
    in_hist_header = operation.header;
    in_hist_object = operation.object;
    in_hist_pt     = operation.pt;
    in_hist_quality = operation.quality;
    in_hist_word   = 6'(operation.bin / LANES);
    in_hist_lane   = 3'(operation.bin % LANES);
    if (operation.header) begin
      if (last_track_cycle[bank] == cycle - 1) cancelled_tracks++;
      if (last_track_cycle[1-bank] == cycle - 1) landed_across_flip++;
      reference_clear(bank);
      last_activity[bank] = cycle;
      need_header = 1'b0;
    end
    if (operation.object) begin
      weight = track_weight(operation.pt, operation.quality, csr_quality_min, csr_pt_min, csr_pt_cap);
      last_activity[bank] = cycle;
      if (weight >= 0) begin
        for (int spacing = 1; spacing <= 5; spacing++) begin
          if (last_track_cycle[bank] == cycle - spacing && last_track_bin[bank] / LANES == operation.bin / LANES) begin
            spacing_hits[spacing]++;
          end
        end
        exact = reference_bin[bank][operation.bin] + weight;
        if (exact > PARTIAL_MAXIMUM) begin
          reference_bin[bank][operation.bin] = PARTIAL_MAXIMUM;
          reference_saturate[bank] = 1'b1;
          saturating_tracks++;
        end else begin
          reference_bin[bank][operation.bin] = exact;
        end
        tracks_added++;
        last_track_cycle[bank] = cycle;
        last_track_bin[bank] = operation.bin;
      end
    end

    // Merge read of the other bank
    reading = merge_active;
    merge_read_enable = reading;
    if (reading) begin
      word = merge_random ? int'($urandom_range(0, WORDS - 1)) : merge_word;
      if (merge_bank == fill_bank || cycle - last_activity[merge_bank] < SETTLE_CYCLES) begin
        $fatal(1, "testbench: merge read of bank %0d too early", merge_bank);
      end
      merge_read_word   = 6'(word);
      merge_read_bank   = merge_bank;
      read_expected     = reference_word(int'(merge_bank), word);
      read_word_pending = word;
      read_bank_pending = merge_bank;
      read_pending      = 1'b1;
      merge_word++;
      merge_remaining--;
      if (merge_remaining == 0) begin
        merge_active = 1'b0;
        merges++;
      end
    end else begin
      merge_read_word = 6'($urandom);
      merge_read_bank = 1'($urandom);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  task automatic idle(input int count);
    for (int index = 0; index < count; index++) tick(idle_operation());
  endtask

  task automatic header();
    operation_t operation = idle_operation();
    operation.header = 1'b1;
    tick(operation);
  endtask

  task automatic track(input int bin, input int pt, input int quality = 15);
    operation_t operation = idle_operation();
    operation.object  = 1'b1;
    operation.bin     = bin;
    operation.pt      = 16'(pt);
    operation.quality = 4'(quality);
    tick(operation);
  endtask

  task automatic set_config(input int quality_min, input int pt_min, input int pt_cap);
    next_quality_min = 4'(quality_min);
    next_pt_min      = 16'(pt_min);
    next_pt_cap      = 16'(pt_cap);
  endtask

  // The flip shows in the next cycle, as in_fill_bank after an accept edge
  task automatic flip();
    fill_bank   = !fill_bank;
    need_header = 1'b1;
  endtask

  task automatic start_merge(input bit random_words = 1'b0);
    merge_active    = 1'b1;
    merge_bank      = !fill_bank;
    merge_word      = 0;
    merge_random    = random_words;
    merge_remaining = WORDS;
  endtask

  task automatic wait_merge_end();
    while (merge_active) tick(idle_operation());
  endtask

  // Flip, open the next frame in the new bank and read the old bank whole
  // at the earliest cycle that the contract allows.
  task automatic close_and_merge(input int header_delay = 0);
    int earliest;
    wait_merge_end();
    flip();
    idle(header_delay);
    header();
    earliest = last_activity[!fill_bank] + SETTLE_CYCLES;
    while (cycle + 1 < earliest) tick(idle_operation());
    start_merge();
    wait_merge_end();
  endtask

  task automatic reset_pulse(input int length);
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    in_hist_object = 1'b0;
    in_hist_header = 1'b0;
    merge_read_enable = 1'b0;
    read_pending = 1'b0;
    merge_active = 1'b0;
    for (int index = 1; index < length; index++) begin
      @(negedge clk);
      cycle++;
    end
    reference_clear(0);
    reference_clear(1);
    for (int bank = 0; bank < 2; bank++) begin
      last_activity[bank] = NEVER;
      last_track_cycle[bank] = NEVER;
    end
    need_header = 1'b1;
    // The next tick releases the reset together with its inputs
    release_pending = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed sequences
  // ---------------------------------------------------------------------------
  task automatic directed_untouched();
    // Both banks read zero after reset whatever the RAM holds
    start_merge();
    header();
    track(3, 40);
    wait_merge_end();
    flip();
    header();
    idle(3);
    start_merge();
    wait_merge_end();
    flip();
    header();
    track(100, 10);
    track(255, 22);
    track(0, 8);
    close_and_merge();
  endtask

  task automatic directed_spacing();
    set_config(0, 0, 65535);
    for (int spacing = 1; spacing <= 5; spacing++) begin
      int base = 10 * spacing;
      // Same bin
      track(base, 2 * spacing + 1);
      idle(spacing - 1);
      track(base, 100 + spacing);
      // Same word, other lane
      track(base + 5 * 11 - (base % 5), 64);
      idle(spacing - 1);
      track(base + 5 * 11 - (base % 5) + 2, 66);
      // Word a, word b, word a
      track(base + 1, 30);
      idle(spacing - 1);
      track(base + 101, 32);
      idle(spacing - 1);
      track(base + 1, 34);
    end
    // Chains on one bin and one word
    for (int index = 0; index < 8; index++) track(200, 11 + index);
    for (int index = 0; index < 10; index++) track(205 + index % 5, 7 + index);
    // Interleaved words
    for (int index = 0; index < 12; index++) track((index % 2 != 0) ? 17 : 142, 9 + index);
    for (int index = 0; index < 12; index++) track((index % 3 == 0) ? 60 : (index % 3 == 1) ? 61 : 66, 13);
    for (int index = 0; index < 12; index++) track(((index / 2) % 2 != 0) ? 90 : 96, 5 + index);
    close_and_merge();
  endtask

  task automatic directed_saturation();
    set_config(0, 0, 65535);
    header();
    track(10, 8000);  // 4000
    track(10, 190);  // 4095 exactly, no flag
    track(10, 0);  // adds zero
    track(10, 1);  // adds zero
    idle(4);
    track(10, 2);  // one over 4,095
    track(11, 65535);  // 32,767 in one track
    track(11, 65535);
    track(12, 8190);  // 4095 exactly
    idle(4);
    close_and_merge();
    // Flag of the new bank only
    track(30, 9000);
    idle(5);
    track(31, 4000);
    track(31, 4000);
    track(31, 4000);
    idle(5);
    // A replaced frame clears its own bank's flag and keeps the other
    header();
    idle(5);
    track(32, 10);
    close_and_merge();
    // Both banks saturated, then one header
    track(40, 9000);
    idle(4);
    flip();
    header();
    track(41, 9000);
    idle(5);
    header();
    idle(5);
    start_merge();
    wait_merge_end();
    idle(2);
    close_and_merge();
  endtask

  task automatic directed_flip_in_flight();
    set_config(0, 0, 65535);
    header();
    // Same word in the two cycles before the flip and the same word in the
    // new bank right after its header
    track(77, 20);
    track(77, 22);
    flip();
    header();
    track(77, 24);
    track(77, 26);
    idle(1);
    start_merge();
    wait_merge_end();
    // Flip with the header two cycles later
    track(78, 40);
    track(79, 42);
    flip();
    idle(2);
    header();
    track(79, 44);
    start_merge();
    wait_merge_end();
    // Header at the flip cancelling nothing, then a replaced frame that
    // cancels the track just before it
    track(150, 60);
    header();
    track(150, 62);
    track(151, 64);
    track(152, 66);
    header();
    track(152, 68);
    idle(2);
    track(153, 70);
    track(153, 72);
    idle(1);
    header();
    track(153, 74);
    close_and_merge();
  endtask

  task automatic directed_selection();
    header();
    set_config(5, 100, 300);
    track(20, 400, 4);  // quality below
    track(20, 99, 5);  // pT below
    track(20, 100, 5);  // weight 50
    track(21, 300, 15);  // at the cap, 150
    track(21, 301, 15);  // above the cap, 150
    track(22, 65535, 15);
    set_config(0, 0, 301);
    track(23, 400, 0);  // odd cap, 150
    track(23, 0, 0);  // zero weight
    set_config(0, 0, 0);
    track(24, 1000, 15);  // cap zero
    set_config(15, 65535, 65535);
    track(25, 65534, 15);
    track(25, 65535, 14);
    track(25, 65535, 15);  // 32,767
    // A new configuration in every cycle
    for (int index = 0; index < 20; index++) begin
      set_config(index % 4, 8 * (index % 3), 40 + 30 * (index % 5));
      track(60 + index % 3, 20 + 17 * index, index % 16);
    end
    set_config(0, 0, 65535);
    close_and_merge();
  endtask

  task automatic directed_merge_while_filling();
    set_config(0, 0, 65535);
    for (int index = 0; index < 40; index++) track(index * 5 % BINS, 30 + index);
    flip();
    header();
    idle(2);
    start_merge();
    // Tracks of the fill bank on the words being read
    for (int index = 0; index < WORDS; index++) track((index + 1) * 5 % BINS, 50 + index);
    wait_merge_end();
    close_and_merge();
  endtask

  task automatic directed_reset();
    header();
    track(5, 500);
    track(5, 500);
    reset_pulse(3);
    // A track in the first cycle after the reset
    header();
    track(6, 70);
    idle(2);
    flip();
    header();
    idle(3);
    start_merge();
    wait_merge_end();
    close_and_merge();
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  int hot_words[4];

  function automatic int random_bin();
    int word;
    if ($urandom_range(0, 99) < 70) begin
      word = hot_words[$urandom_range(0, 3)];
    end else begin
      word = int'($urandom_range(0, WORDS - 1));
    end
    if (word == WORDS - 1) return BINS - 1;
    return word * LANES + int'($urandom_range(0, LANES - 1));
  endfunction

  function automatic logic [15:0] random_pt();
    int choice = int'($urandom_range(0, 99));
    if (choice < 60) return 16'($urandom_range(0, 200));
    if (choice < 90) return 16'($urandom_range(0, 2000));
    return 16'($urandom);
  endfunction

  task automatic random_traffic(input int unsigned count);
    int unsigned end_cycle = cycle + count;
    int          flip_after = 0;
    while (cycle < end_cycle) begin
      operation_t operation = idle_operation();
      int         choice = int'($urandom_range(0, 99));
      if ($urandom_range(0, 199) == 0) begin
        for (int index = 0; index < 4; index++) hot_words[index] = int'($urandom_range(0, WORDS - 1));
      end
      if ($urandom_range(0, 9) == 0) begin
        set_config($urandom_range(0, 99) < 70 ? 0 : int'($urandom_range(0, 15)),
                   $urandom_range(0, 99) < 70 ? 0 : int'($urandom_range(0, 300)),
                   $urandom_range(0, 99) < 50 ? 65535 : int'($urandom_range(0, 3000)));
      end
      if (!merge_active && flip_after <= 0 && $urandom_range(0, 39) == 0) begin
        flip();
        flip_after = int'($urandom_range(3, 90));
      end
      flip_after--;
      if (need_header) begin
        if (choice < 60) operation.header = 1'b1;
      end else if (choice < 2) begin
        operation.header = 1'b1;
      end else if (choice < 75) begin
        operation.object = 1'b1;
        operation.bin = random_bin();
        operation.pt = random_pt();
      end
      if (!merge_active && cycle + 1 - last_activity[!fill_bank] >= SETTLE_CYCLES
          && $urandom_range(0, 7) == 0) begin
        start_merge($urandom_range(0, 3) == 0);
      end
      tick(operation);
    end
    wait_merge_end();
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    process self_process;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", random_cycles));
    self_process = process::self();
    self_process.srandom(seed);
    for (int index = 1; index <= 5; index++) spacing_hits[index] = 0;
    for (int index = 0; index < 4; index++) hot_words[index] = index * 13;
    reference_clear(0);
    reference_clear(1);
    for (int bank = 0; bank < 2; bank++) begin
      last_activity[bank] = NEVER;
      last_track_cycle[bank] = NEVER;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    directed_untouched();
    directed_spacing();
    directed_saturation();
    directed_flip_in_flight();
    directed_selection();
    directed_merge_while_filling();
    directed_reset();
    random_traffic(random_cycles);
    idle(4);

    $display("fu_vtx_hist_tb: seed %0d, %0d cycles, %0d tracks added, %0d saturating, %0d merges", seed, cycle,
             tracks_added, saturating_tracks, merges);
    $display("fu_vtx_hist_tb: %0d read checks, %0d flag checks, %0d tracks cancelled by a header, %0d landed across a flip",
             read_checks, saturate_checks, cancelled_tracks, landed_across_flip);
    $display("fu_vtx_hist_tb: same-word pairs at spacing 1 to 5: %0d %0d %0d %0d %0d", spacing_hits[1],
             spacing_hits[2], spacing_hits[3], spacing_hits[4], spacing_hits[5]);
    if (read_checks == 0 || saturate_checks == 0 || saturating_tracks == 0 || cancelled_tracks == 0
        || landed_across_flip == 0) begin
      report_error("a check class was never exercised");
    end
    for (int spacing = 1; spacing <= 5; spacing++) begin
      if (spacing_hits[spacing] == 0) report_error($sformatf("no same-word pair at spacing %0d", spacing));
    end
    if (errors == 0) $display("fu_vtx_hist_tb PASS");
    else $display("fu_vtx_hist_tb FAIL: %0d errors", errors);
    $finish;
  end

endmodule
