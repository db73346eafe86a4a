// =============================================================================
// fu_ram_tb.sv
// Random test of the RAM wrapper and reset synchronizer
// =============================================================================
// Blocking assignments in clocked processes update the reference models, and
// each random draw uses only some of its bits.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module fu_ram_tb;

  // ---------------------------------------------------------------------------
  // Configurations
  // ---------------------------------------------------------------------------
  // Expected macro shapes come from the area rule of the wrapper, worked out
  // separately from the RTL. A zero depth means the array stays in flops.
  localparam int CONFIGS = 18;
  localparam int FIELDS = 5;
  localparam int DEPTH_FIELD = 0;
  localparam int WIDTH_FIELD = 1;
  localparam int ADDRESS_FIELD = 2;
  localparam int MACRO_DEPTH_FIELD = 3;
  localparam int MACRO_WIDTH_FIELD = 4;

  // verilog_format: off
  function automatic int config_field(input int index, input int field);
    int row[FIELDS];
    case (index)
      //             depth  width addr     macro
       0:      row = '{  64,    10,  6,  64,  64};
       1:      row = '{  64,    51,  6,  64,  64};
       2:      row = '{  64,    38,  6,  64,  64};
       3:      row = '{  32,    46,  5,  32,  46};
       4:      row = '{ 128,    36,  7, 128,  64};
       5:      row = '{ 128,    64,  7, 128,  64};
       6:      row = '{ 128,    22,  7, 128,  64};
       7:      row = '{1024,     8, 10, 128,  64};
       8:      row = '{ 100,    70,  7, 128,  64};
       9:      row = '{  16,     8,  5,   0,   0};
      10:      row = '{ 200,    30,  8, 128,  64};
      11:      row = '{  64,    48,  6,  64,  64};
      12:      row = '{  64,    21,  6,  64,  64};
      13:      row = '{ 256,    34,  8, 128,  64};
      14:      row = '{ 256,    64,  8, 128,  64};
      15:      row = '{ 256,   128,  8, 128,  64};
      16:      row = '{2048,    39, 11, 128,  64};
      17:      row = '{ 256,   256,  8, 128,  64};
      default: row = '{   0,     0,  0,   0,   0};
    endcase
    return row[field];
  endfunction
  // verilog_format: on

  localparam int MAXIMUM_WIDTH = 256;
  localparam int COLLISION_CONFIG = 1;
  localparam int COLLISION_CYCLE = 3000;
  localparam int RESET_TOGGLES = 400;
  localparam int RESET_HOLD_CASES = 6;

`ifdef FU_ASAP7_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif

  // ---------------------------------------------------------------------------
  // Clock, seed and run control
  // ---------------------------------------------------------------------------
  logic        clk;
  int unsigned seed;
  int unsigned cycles;
  bit          collide;
  bit          running;
  int unsigned cycle;
  int unsigned errors;
  int unsigned read_checks     [CONFIGS];
  int unsigned hold_checks     [CONFIGS];
  int unsigned reset_checks;
  bit          reset_test_done;

  initial begin
    clk             = 1'b0;
    seed            = 1;
    cycles          = 40000;
    running         = 1'b0;
    cycle           = 0;
    errors          = 0;
    reset_checks    = 0;
    reset_test_done = 1'b0;
    for (int index = 0; index < CONFIGS; index++) begin
      read_checks[index] = 0;
      hold_checks[index] = 0;
    end
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    collide = $test$plusargs("collide");
  end

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (running) begin
      cycle <= cycle + 1;
    end
  end

  function automatic int unsigned next_random(input int unsigned state);
    int unsigned value;
    value = state ^ (state << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    return value;
  endfunction

  task automatic report_error(input string message);
    errors++;
    if (errors <= 20) begin
      $display("%0t ERROR %s", $time, message);
    end
  endtask

  // ---------------------------------------------------------------------------
  // RAM instances and reference model
  // ---------------------------------------------------------------------------
  for (genvar config_index = 0; config_index < CONFIGS; config_index++) begin : g_config
    localparam int DEPTH = config_field(config_index, DEPTH_FIELD);
    localparam int WIDTH = config_field(config_index, WIDTH_FIELD);
    localparam int ADDRESS_WIDTH = config_field(config_index, ADDRESS_FIELD);
    localparam int ENTRIES = 2 ** ADDRESS_WIDTH;

    logic                     write_enable;
    logic [ADDRESS_WIDTH-1:0] write_address;
    logic [        WIDTH-1:0] write_data;
    logic                     read_enable;
    logic [ADDRESS_WIDTH-1:0] read_address;
    logic [        WIDTH-1:0] read_data;

    fu_ram_1r1w #(
        .DEPTH        (DEPTH),
        .WIDTH        (WIDTH),
        .ADDRESS_WIDTH(ADDRESS_WIDTH)
    ) u_ram_1r1w (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_data),
        .read_enable  (read_enable),
        .read_address (read_address),
        .read_data    (read_data)
    );

    logic        [WIDTH-1:0] reference      [ENTRIES];
    bit                      written        [ENTRIES];
    logic        [WIDTH-1:0] expected;
    bit                      expected_known;
    bit                      read_last;
    int unsigned             random_state;

    function automatic logic [WIDTH-1:0] random_data(inout int unsigned state);
      logic [MAXIMUM_WIDTH-1:0] word;
      for (int part = 0; part < MAXIMUM_WIDTH / 32; part++) begin
        state             = next_random(state);
        word[part*32+:32] = state;
      end
      return word[WIDTH-1:0];
    endfunction

    // Initial state and mapping
    initial begin
      int expected_depth;
      int expected_width;

      write_enable   = 1'b0;
      write_address  = '0;
      write_data     = '0;
      read_enable    = 1'b0;
      read_address   = '0;
      expected_known = 1'b0;
      read_last      = 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        written[entry] = 1'b0;
      end
      #1;
      random_state   = seed * 32'h9e37_79b9 + config_index * 32'h85eb_ca6b + 1;

      expected_depth = MACRO_BUILD ? config_field(config_index, MACRO_DEPTH_FIELD) : 0;
      expected_width = MACRO_BUILD ? config_field(config_index, MACRO_WIDTH_FIELD) : 0;
      if (u_ram_1r1w.MACRO_DEPTH != expected_depth || u_ram_1r1w.MACRO_WIDTH != expected_width) begin
        report_error($sformatf(
                     "1r1w %0dx%0d maps to %0dx%0d, expected %0dx%0d",
                     DEPTH,
                     WIDTH,
                     u_ram_1r1w.MACRO_DEPTH,
                     u_ram_1r1w.MACRO_WIDTH,
                     expected_depth,
                     expected_width
                     ));
      end

      $display("config %2d: %4dx%-3d macro %3dx%-3d", config_index, DEPTH, WIDTH,
               u_ram_1r1w.MACRO_DEPTH, u_ram_1r1w.MACRO_WIDTH);
    end

    // Check, model, drive
    always @(posedge clk) begin
      int unsigned                     fill;
      int unsigned                     draw;
      logic                            next_write_enable;
      logic        [ADDRESS_WIDTH-1:0] next_write_address;
      logic                            next_read_enable;
      logic        [ADDRESS_WIDTH-1:0] next_read_address;

      if (running) begin
        // Outputs of the previous edge
        if (expected_known) begin
          if (read_data !== expected) begin
            report_error($sformatf(
                         "1r1w %0dx%0d cycle %0d: read %h, expected %h",
                         DEPTH,
                         WIDTH,
                         cycle,
                         read_data,
                         expected
                         ));
          end
          if (read_last) read_checks[config_index]++;
          else hold_checks[config_index]++;
        end

        // Reference update for the inputs sampled at this edge
        read_last = read_enable;
        if (read_enable) begin
          expected       = reference[read_address];
          expected_known = written[read_address];
        end
        if (write_enable) begin
          reference[write_address] = write_data;
          written[write_address]   = 1'b1;
        end

        // Stimulus: a fill pass over every address, then random traffic
        fill = cycle;
        random_state = next_random(random_state);
        draw = random_state;
        if (fill < DEPTH) begin
          next_write_enable  = 1'b1;
          next_write_address = ADDRESS_WIDTH'(fill);
        end else begin
          next_write_enable  = draw[31];
          next_write_address = ADDRESS_WIDTH'(draw[23:0] % DEPTH);
        end

        random_state = next_random(random_state);
        draw = random_state;
        next_read_enable = draw[30:28] > 3'd2;
        next_read_address = ADDRESS_WIDTH'(draw[23:0] % DEPTH);
        if (next_write_enable && next_read_enable && next_read_address == next_write_address) begin
          if (collide && config_index == COLLISION_CONFIG && cycle >= COLLISION_CYCLE) begin
            $display("%0t collision injected on %0dx%0d", $time, DEPTH, WIDTH);
          end else begin
            next_read_enable = 1'b0;
          end
        end

        write_enable  <= next_write_enable;
        write_address <= next_write_address;
        write_data    <= random_data(random_state);
        read_enable   <= next_read_enable;
        read_address  <= next_read_address;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset synchronizer
  // ---------------------------------------------------------------------------
  // Both edges of rst_n_async pass two stages, so rst_n_sync changes only in
  // the time step of a rising edge, and from just after edge k to edge k + 1
  // it shows the level that rst_n_async had at edge k - 1. An assertion or a
  // release first sampled at edge E thus takes effect with edge E + 1.
  logic rst_n_async;
  wire  rst_n_sync;

  fu_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (rst_n_sync)
  );

  realtime     last_rise;
  logic        sampled_previous;
  logic        sampled_last;
  int unsigned sampled_edges;
  bit          reset_checking;
  string       reset_step;
  int unsigned sync_falls;
  int unsigned sync_rises;
  int unsigned pulse_counts     [2][RESET_HOLD_CASES];

  initial begin
    last_rise      = 0.0;
    sampled_edges  = 0;
    reset_checking = 1'b0;
    reset_step     = "power-on";
    sync_falls     = 0;
    sync_rises     = 0;
    pulse_counts   = '{default: 0};
  end

  // rst_n_async never changes in the time step of an edge, so this samples it
  // as the synchronizer's first stage does.
  always @(posedge clk) begin
    last_rise        = $realtime;
    sampled_previous = sampled_last;
    sampled_last     = rst_n_async;
    sampled_edges++;
  end

  task automatic expect_reset(input string position);
    if (sampled_edges < 2) return;
    reset_checks++;
    if (rst_n_sync !== sampled_previous) begin
      report_error($sformatf(
                   "reset synchronizer, %s, %s: rst_n_sync %b, expected %b, the level at the edge before the last",
                   reset_step,
                   position,
                   rst_n_sync,
                   sampled_previous
                   ));
    end
  endtask

  always @(rst_n_sync) begin
    if ($realtime != 0.0 && $realtime != last_rise) begin
      report_error($sformatf(
                   "reset synchronizer, %s: rst_n_sync changed to %b %0.2f ns after a rising edge",
                   reset_step,
                   rst_n_sync,
                   $realtime - last_rise
                   ));
    end
    if (reset_checking && rst_n_sync === 1'b0) sync_falls++;
    if (reset_checking && rst_n_sync === 1'b1) sync_rises++;
  end

  // Three points of every cycle: just after the edge, mid-cycle and just
  // before the next edge
  always @(posedge clk) begin
    if (reset_checking) begin
      #0.05;
      expect_reset("just after an edge");
      #4.9;
      expect_reset("mid-cycle");
      #5.0;
      expect_reset("just before an edge");
    end
  end

  // Each level is held for 0 to RESET_HOLD_CASES - 1 edges and changes at a
  // random point between two edges. A level held for no edge is a pulse that
  // no edge samples, and one held for one edge a pulse that one edge samples.
  initial begin : reset_test
    int unsigned reset_state;
    int unsigned draw;
    int unsigned edges;
    int unsigned offset;
    int unsigned previous_offset;

    rst_n_async = 1'b0;
    reset_state = seed * 32'h2545_f491 + 7;
    repeat (3) @(posedge clk);
    previous_offset = 0;
    reset_checking  = 1'b1;
    for (int toggle = 0; toggle < RESET_TOGGLES; toggle++) begin
      reset_state = next_random(reset_state);
      draw = reset_state;
      edges = draw[2:0] < 3'd2 ? 0 : draw[2:0] < 3'd4 ? 1 : 2 + (draw >> 3) % (RESET_HOLD_CASES - 2);
      // Offsets in hundredths of a nanosecond after the last edge, never on
      // an edge
      if (edges == 0 && previous_offset > 900) edges = 1;
      if (edges == 0) offset = previous_offset + 10 + (draw >> 8) % (990 - previous_offset);
      else offset = 5 + (draw >> 8) % 991;
      if (toggle != 0) pulse_counts[rst_n_async][edges]++;
      // Both delays are at least 0.05 ns
      /* verilator lint_off ZERODLY */
      if (edges == 0) begin
        #((offset - previous_offset) * 0.01);
      end else begin
        repeat (edges) @(posedge clk);
        #(offset * 0.01);
      end
      /* verilator lint_on ZERODLY */
      rst_n_async = ~rst_n_async;
      reset_step = $sformatf(
          "rst_n_async to %b %0.2f ns after an edge, %b held for %0d edges",
          rst_n_async,
          offset * 0.01,
          ~rst_n_async,
          edges
      );
      #0.01;
      expect_reset("just after the change");
      previous_offset = offset + 1;
    end
    repeat (3) @(posedge clk);
    #1;
    reset_checking  = 1'b0;
    reset_test_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    string build_name;
    string collision_note;

    #1;
    build_name     = MACRO_BUILD ? "macro" : "behavioural";
    collision_note = collide ? ", collision injected" : "";
    $display("fu_ram_tb: seed %0d, %0d cycles, %s build%s", seed, cycles, build_name,
             collision_note);
    repeat (2) @(posedge clk);
    running <= 1'b1;
    wait (cycle == cycles);
    wait (reset_test_done);

    for (int index = 0; index < CONFIGS; index++) begin
      if (read_checks[index] < 1000 || hold_checks[index] < 100) begin
        report_error($sformatf(
                     "1r1w %0dx%0d: only %0d read and %0d hold checks",
                     config_field(
                         index, DEPTH_FIELD
                     ),
                     config_field(
                         index, WIDTH_FIELD
                     ),
                     read_checks[index],
                     hold_checks[index]
                     ));
      end
    end
    if (reset_checks < 3 * RESET_TOGGLES) begin
      report_error($sformatf("only %0d reset synchronizer checks", reset_checks));
    end
    for (int level = 0; level < 2; level++) begin
      for (int edges = 0; edges < RESET_HOLD_CASES; edges++) begin
        if (pulse_counts[level][edges] < 5) begin
          report_error($sformatf(
                       "reset synchronizer: rst_n_async %0d held for %0d edges only %0d times",
                       level,
                       edges,
                       pulse_counts[level][edges]
                       ));
        end
      end
    end
    if (sync_falls < RESET_TOGGLES / 4 || sync_rises < RESET_TOGGLES / 4) begin
      report_error(
          $sformatf(
          "reset synchronizer: only %0d falls and %0d rises of rst_n_sync", sync_falls, sync_rises
          ));
    end

    if (errors != 0) begin
      $fatal(1, "fu_ram_tb FAIL: %0d errors", errors);
    end
    $display("fu_ram_tb PASS: %0d configurations, %0d reset checks", CONFIGS, reset_checks);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */

bind fu_ram_1r1w fu_ram_1r1w_checker #(
    .DEPTH        (DEPTH),
    .WIDTH        (WIDTH),
    .ADDRESS_WIDTH(ADDRESS_WIDTH)
) u_fu_ram_1r1w_checker (
    .clk          (clk),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (read_enable),
    .read_address (read_address)
);
