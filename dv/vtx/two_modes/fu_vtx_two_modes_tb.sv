// =============================================================================
// fu_vtx_two_modes_tb.sv
// Vertex finder feeding a barrel and an endcap correlator
// =============================================================================
// Output link 0 of fu_vtx_top drives the vertex link of correlator A and
// output link 1 that of correlator B, wire for wire. Each design writes its
// own log in the format of its model's checker.
module fu_vtx_two_modes_tb;

  localparam int TRACK_LINKS = fu_vtx_tb_pkg::TRACK_LINKS;
  localparam int LINK_TRACKS = fu_vtx_tb_pkg::LINK_TRACKS;
  localparam int OUTPUT_LINKS = fu_vtx_tb_pkg::OUTPUT_LINKS;
  localparam int CORRELATORS = 2;
  localparam int OBJECT_LINKS = 4;
  localparam int VERTEX_LINK = fu_tb_pkg::LINK_VERTEX;
  localparam int WATCHDOG_MARGIN = 2000;
  localparam int REPORT_LIMIT = 10;

  // Every bus counts cycles as in the testbench whose logger reads it
  function automatic void count_cycle(int unsigned cycle);
    vertex_bus.cycle        = cycle;
    correlator_bus[0].cycle = cycle;
    correlator_bus[1].cycle = cycle;
  endfunction

  `include "fu_vtx_tb_harness.svh"

  // ---------------------------------------------------------------------------
  // Power-on window
  // ---------------------------------------------------------------------------
  // The flops hold power-on values until the second edge with rst_n low, so
  // the assertions and the link checks start with the edge after it.
  bit outputs_defined = 1'b0;

  initial begin : power_on_window
    $assertoff;
    do @(posedge clk); while (vertex_bus.rst_n);
    @(posedge clk);
    @(negedge clk);
    $asserton;
    outputs_defined = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Correlators
  // ---------------------------------------------------------------------------
  // The vertex link of correlator c is output link c of the vertex finder.
  // The bus copy only feeds the correlator's logger. The correlators share
  // the power-on reset and keep running through every later reset of the
  // vertex finder.
  fu_tb_if correlator_bus[CORRELATORS] (.clk(clk));
  virtual fu_tb_if correlator_vif[CORRELATORS];
  bit power_on_done = 1'b0;

  assign correlator_bus[0].rst_n = vertex_bus.rst_n || power_on_done;
  assign correlator_bus[1].rst_n = vertex_bus.rst_n || power_on_done;

  for (genvar index = 0; index < CORRELATORS; index++) begin : g_correlator
    always_comb begin
      correlator_bus[index].link_tdata[VERTEX_LINK]  = vertex_tdata[64*index+:64];
      correlator_bus[index].link_tvalid[VERTEX_LINK] = vertex_tvalid[index];
      correlator_bus[index].link_tlast[VERTEX_LINK]  = vertex_tlast[index];
    end

    assign correlator_bus[index].out_tready = 1'b1;

    fu_top u_correlator (
        .clk            (clk),
        .rst_n          (correlator_bus[index].rst_n),
        .track_tdata    (correlator_bus[index].link_tdata[fu_tb_pkg::LINK_TRACK]),
        .track_tvalid   (correlator_bus[index].link_tvalid[fu_tb_pkg::LINK_TRACK]),
        .track_tlast    (correlator_bus[index].link_tlast[fu_tb_pkg::LINK_TRACK]),
        .hadronic_tdata (correlator_bus[index].link_tdata[fu_tb_pkg::LINK_HADRONIC]),
        .hadronic_tvalid(correlator_bus[index].link_tvalid[fu_tb_pkg::LINK_HADRONIC]),
        .hadronic_tlast (correlator_bus[index].link_tlast[fu_tb_pkg::LINK_HADRONIC]),
        .em_tdata       (correlator_bus[index].link_tdata[fu_tb_pkg::LINK_EM]),
        .em_tvalid      (correlator_bus[index].link_tvalid[fu_tb_pkg::LINK_EM]),
        .em_tlast       (correlator_bus[index].link_tlast[fu_tb_pkg::LINK_EM]),
        .muon_tdata     (correlator_bus[index].link_tdata[fu_tb_pkg::LINK_MUON]),
        .muon_tvalid    (correlator_bus[index].link_tvalid[fu_tb_pkg::LINK_MUON]),
        .muon_tlast     (correlator_bus[index].link_tlast[fu_tb_pkg::LINK_MUON]),
        .vertex_tdata   (vertex_tdata[64*index+:64]),
        .vertex_tvalid  (vertex_tvalid[index]),
        .vertex_tlast   (vertex_tlast[index]),
        .out_tdata      (correlator_bus[index].out_tdata),
        .out_tvalid     (correlator_bus[index].out_tvalid),
        .out_tready     (correlator_bus[index].out_tready),
        .out_tlast      (correlator_bus[index].out_tlast),
        .apb_paddr      (correlator_bus[index].apb_paddr),
        .apb_psel       (correlator_bus[index].apb_psel),
        .apb_penable    (correlator_bus[index].apb_penable),
        .apb_pwrite     (correlator_bus[index].apb_pwrite),
        .apb_pwdata     (correlator_bus[index].apb_pwdata),
        .apb_pstrb      (correlator_bus[index].apb_pstrb),
        .apb_pprot      (correlator_bus[index].apb_pprot),
        .apb_prdata     (correlator_bus[index].apb_prdata),
        .apb_pready     (correlator_bus[index].apb_pready),
        .apb_pslverr    (correlator_bus[index].apb_pslverr),
        .irq            (correlator_bus[index].irq)
    );

    fu_tb_logger u_logger (.bus(correlator_bus[index]));
  end

  // ---------------------------------------------------------------------------
  // Vertex link checks
  // ---------------------------------------------------------------------------
  // A word is driven at an edge when the link holds it at the end of that
  // edge's time step, and a correlator takes it whole when it samples the
  // same word at the next edge. The word check takes the sampled value at
  // each edge, and the change check replaces it with every change in the
  // edge's time step. Every change of a vertex link signal must fall in the
  // time step of a rising edge. The checks start with the power-on window's
  // end, because the outputs are unknown before.
  time                        last_rise;
  logic [OUTPUT_LINKS*64-1:0] driven_tdata;
  logic [OUTPUT_LINKS-1:0]    driven_tvalid;
  logic [OUTPUT_LINKS-1:0]    driven_tlast;
  int unsigned                words_whole       [CORRELATORS];
  int unsigned                words_altered     [CORRELATORS];
  int unsigned                words_withdrawn   [CORRELATORS];
  int unsigned                off_edge_changes;

  function automatic void take_driven();
    driven_tdata  = vertex_tdata;
    driven_tvalid = vertex_tvalid;
    driven_tlast  = vertex_tlast;
  endfunction

  initial begin : edge_time
    last_rise = 0;
    forever begin
      @(posedge clk);
      last_rise = $time;
    end
  end

  initial begin : change_check
    off_edge_changes = 0;
    forever begin
      @(vertex_tdata, vertex_tvalid, vertex_tlast);
      if (outputs_defined && ($time != last_rise || !clk)) begin
        off_edge_changes++;
        if (off_edge_changes <= REPORT_LIMIT) begin
          $display("link check: vertex link changed at time %0t in cycle %0d, away from a rising edge (tvalid %b%s%b)",
                   $time, vertex_bus.cycle + 1, vertex_tvalid, " tlast ", vertex_tlast);
        end
      end else begin
        take_driven();
      end
    end
  end

  initial begin : word_check
    for (int link = 0; link < CORRELATORS; link++) begin
      words_whole[link]     = 0;
      words_altered[link]   = 0;
      words_withdrawn[link] = 0;
    end
    wait (outputs_defined);
    take_driven();
    forever begin
      @(posedge clk);
      for (int link = 0; link < CORRELATORS; link++) begin
        if (vertex_tvalid[link] && driven_tvalid[link] && vertex_tlast[link] == driven_tlast[link]
            && vertex_tdata[64*link+:64] == driven_tdata[64*link+:64]) begin
          words_whole[link]++;
        end else if (vertex_tvalid[link]) begin
          words_altered[link]++;
          if (words_altered[link] <= REPORT_LIMIT) begin
            $display("link check: correlator %0d took %016h tlast %0d in cycle %0d, driven %016h tvalid %0d tlast %0d",
                     link, vertex_tdata[64*link+:64], vertex_tlast[link], vertex_bus.cycle,
                     driven_tdata[64*link+:64], driven_tvalid[link], driven_tlast[link]);
          end
        end else if (driven_tvalid[link]) begin
          words_withdrawn[link]++;
          if (words_withdrawn[link] <= REPORT_LIMIT) begin
            $display("link check: word %016h tlast %0d driven for cycle %0d on link %0d was withdrawn before its edge",
                     driven_tdata[64*link+:64], driven_tlast[link], vertex_bus.cycle, link);
          end
        end
      end
      take_driven();
    end
  end

  function automatic void link_report();
    bit passed = off_edge_changes == 0;
    for (int link = 0; link < CORRELATORS; link++) begin
      $display("link check: correlator %0d took %0d words whole, %0d altered, %0d withdrawn before their edge", link,
               words_whole[link], words_altered[link], words_withdrawn[link]);
      if (words_altered[link] != 0 || words_withdrawn[link] != 0 || words_whole[link] == 0) passed = 1'b0;
    end
    $display("link check: %0d vertex link changes away from a rising edge", off_edge_changes);
    $display("link check: %s", passed ? "pass" : "FAIL");
  endfunction

  // ---------------------------------------------------------------------------
  // Resets of the vertex finder alone
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned first;
    int unsigned length;
    int unsigned fall;
    int unsigned rise;
  } vertex_reset_t;

  vertex_reset_t vertex_resets[$];

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------
  // V cycle link data last: vertex finder track link word
  // X cycle a|b link data last: correlator object link word (0 track to 3 muon)
  // A cycle v|a|b W address data strobes, or A cycle v|a|b R address
  // R cycle length fall rise: rst_n of the vertex finder alone is low at
  // edges cycle to cycle + length - 1, and falls and rises that many time
  // steps after the edge that starts its cycle, away from both clock edges
  // TEST name, SEED n, RESET_CYCLES n, END cycle
  string                                  test_name = "unnamed";
  int unsigned                            seed = 1;
  int unsigned                            reset_cycles = 8;
  int unsigned                            end_cycle = 0;
  int unsigned                            planned_words = 0;
  mailbox #(fu_vtx_tb_pkg::link_beat_t)   vertex_beats          [TRACK_LINKS];
  mailbox #(fu_vtx_tb_pkg::apb_action_t)  vertex_apb;
  fu_tb_pkg::link_beat_t                  object_beats          [CORRELATORS][OBJECT_LINKS][$];
  fu_tb_pkg::apb_action_t                 correlator_apb        [CORRELATORS][$];

  function automatic int correlator_index(string name, string line);
    if (name == "a") return 0;
    if (name == "b") return 1;
    $fatal(1, "scenario: bad correlator name in %s", line);
    return 0;
  endfunction

  task automatic load(string path);
    int          file;
    string       line;
    string       kind;
    string       target;
    string       access;
    int unsigned cycle;
    int unsigned link;
    int unsigned length;
    int unsigned fall;
    int unsigned rise;
    logic        last;
    logic [63:0] data;
    logic [31:0] word;
    logic [15:0] address;
    logic [3:0]  strobes;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open scenario %s", path);
    while ($fgets(line, file) > 0) begin
      if ($sscanf(line, "%s", kind) != 1 || kind.substr(0, 0) == "#") continue;
      case (kind)
        "TEST": void'($sscanf(line, "TEST %s", test_name));
        "SEED": void'($sscanf(line, "SEED %d", seed));
        "RESET_CYCLES": void'($sscanf(line, "RESET_CYCLES %d", reset_cycles));
        "END": void'($sscanf(line, "END %d", end_cycle));
        "V": begin
          if ($sscanf(line, "V %d %d %h %d", cycle, link, data, last) != 4 || link >= TRACK_LINKS) begin
            $fatal(1, "scenario: bad line %s", line);
          end
          void'(vertex_beats[link].try_put('{cycle: cycle, data: data, last: last}));
          planned_words++;
        end
        "X": begin
          if ($sscanf(line, "X %d %s %d %h %d", cycle, target, link, data, last) != 5 || link >= OBJECT_LINKS) begin
            $fatal(1, "scenario: bad line %s", line);
          end
          object_beats[correlator_index(target, line)][link].push_back('{cycle: cycle, data: data, last: last});
          planned_words++;
        end
        "A": begin
          if ($sscanf(line, "A %d %s %s", cycle, target, access) != 3) $fatal(1, "scenario: bad line %s", line);
          if (access == "W") begin
            if ($sscanf(line, "A %d %s %s %h %h %h", cycle, target, access, address, word, strobes) != 6) begin
              $fatal(1, "scenario: bad line %s", line);
            end
          end else if (access == "R") begin
            if ($sscanf(line, "A %d %s %s %h", cycle, target, access, address) != 4) begin
              $fatal(1, "scenario: bad line %s", line);
            end
          end else begin
            $fatal(1, "scenario: bad access in %s", line);
          end
          if (target == "v") begin
            void'(vertex_apb.try_put('{cycle: cycle, write: access == "W", address: address,
                                      data: access == "W" ? word : 32'h0, strobe: access == "W" ? strobes : 4'h0}));
          end else begin
            correlator_apb[correlator_index(target, line)].push_back('{
                cycle: cycle, write: access == "W", address: address, data: access == "W" ? word : 32'h0,
                strobe: access == "W" ? strobes : 4'h0, check: 1'b0, expected: 32'h0});
          end
        end
        "R": begin
          if ($sscanf(line, "R %d %d %d %d", cycle, length, fall, rise) != 4) $fatal(1, "scenario: bad line %s", line);
          if (length < 2 || fall == 0 || rise == 0 || fall >= fu_vtx_tb_pkg::CLOCK_STEPS
              || rise >= fu_vtx_tb_pkg::CLOCK_STEPS || 2 * fall == fu_vtx_tb_pkg::CLOCK_STEPS
              || 2 * rise == fu_vtx_tb_pkg::CLOCK_STEPS) begin
            $fatal(1, "scenario: reset away from both clock edges and two or more edges long expected in %s", line);
          end
          if (vertex_resets.size() != 0 && cycle <= vertex_resets[$].first + vertex_resets[$].length) begin
            $fatal(1, "scenario: reset before the end of the previous one in %s", line);
          end
          vertex_resets.push_back('{first: cycle, length: length, fall: fall, rise: rise});
        end
        default: $fatal(1, "scenario: line not understood: %s", line);
      endcase
    end
    $fclose(file);
    if (end_cycle == 0) $fatal(1, "scenario %s has no END line", path);
    if (vertex_resets.size() != 0 && vertex_resets[0].first <= reset_cycles) begin
      $fatal(1, "scenario %s: a reset of the vertex finder before the end of the power-on reset", path);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin : sequence_run
    fu_tb_pkg::fu_tb_link_driver object_drivers  [CORRELATORS] [OBJECT_LINKS];
    fu_tb_pkg::fu_tb_apb_host    correlator_hosts[CORRELATORS];
    string                       scenario_path;
    string                       log_prefix;
    int unsigned                 sent;

    vertex_idle();
    for (int link = 0; link < TRACK_LINKS; link++) begin
      vertex_beats[link] = new();
    end
    vertex_apb = new();
    correlator_vif[0] = correlator_bus[0];
    correlator_vif[1] = correlator_bus[1];
    for (int index = 0; index < CORRELATORS; index++) begin
      for (int link = 0; link < OBJECT_LINKS; link++) begin
        correlator_vif[index].link_tvalid[link] = 1'b0;
        correlator_vif[index].link_tlast[link]  = 1'b0;
        correlator_vif[index].link_tdata[link]  = 64'h0;
      end
    end

    if (!$value$plusargs("scenario=%s", scenario_path)) $fatal(1, "no +scenario=<file> given");
    if (!$value$plusargs("logs=%s", log_prefix)) log_prefix = "two_modes";
    load(scenario_path);
    watchdog_limit = end_cycle + WATCHDOG_MARGIN;

    // Drivers and hosts
    vertex_start(seed, vertex_beats, vertex_apb);
    for (int index = 0; index < CORRELATORS; index++) begin
      correlator_hosts[index] = new(seed * 11 + 17 * index + 5, correlator_vif[index]);
      foreach (correlator_apb[index][action]) correlator_hosts[index].push(correlator_apb[index][action]);
      for (int link = 0; link < OBJECT_LINKS; link++) begin
        logic [63:0] words[$];
        logic        lasts[$];
        int unsigned positions[$];
        words.delete();
        lasts.delete();
        positions.delete();
        object_drivers[index][link] = new(link, seed * 13 + 29 * index + 3 * link, correlator_vif[index]);
        foreach (object_beats[index][link][beat]) begin
          words.push_back(object_beats[index][link][beat].data);
          lasts.push_back(object_beats[index][link][beat].last);
          positions.push_back(object_beats[index][link][beat].cycle);
        end
        if (words.size() != 0) object_drivers[index][link].add_frame(words, lasts, positions, words.size());
      end
    end

    vertex_log_open({log_prefix, "_vertex.log"}, test_name, seed);
    g_correlator[0].u_logger.open({log_prefix, "_barrel.log"}, $sformatf(
                                  "TRACKS=30 HADRONIC=20 EM=15 MUONS=4 CANDIDATES=32 test=%s_barrel seed=%0d",
                                  test_name, seed));
    g_correlator[1].u_logger.open({log_prefix, "_endcap.log"}, $sformatf(
                                  "TRACKS=30 HADRONIC=20 EM=15 MUONS=4 CANDIDATES=32 test=%s_endcap seed=%0d",
                                  test_name, seed));

    fork
      correlator_hosts[0].run();
      correlator_hosts[1].run();
    join_none
    for (int index = 0; index < CORRELATORS; index++) begin
      for (int link = 0; link < OBJECT_LINKS; link++) begin
        automatic logic correlator = 1'(index);
        automatic logic [1:0] driven = 2'(link);
        fork
          object_drivers[correlator][driven].run();
        join_none
      end
    end

    reset_start(reset_cycles);
    power_on_done = 1'b1;
    fork
      foreach (vertex_resets[index]) begin
        reset_pulse(vertex_resets[index].first, vertex_resets[index].length, vertex_resets[index].fall,
                    vertex_resets[index].rise);
      end
    join_none

    while (vertex_bus.cycle < end_cycle) @(posedge clk);
    vertex_logger.finish();
    g_correlator[0].u_logger.finish();
    g_correlator[1].u_logger.finish();

    sent = vertex_words_sent();
    $display("test %s seed %0d: %0d vertex finder words sent, %0d resets of the vertex finder, end cycle %0d",
             test_name, seed, sent, vertex_resets.size(), vertex_bus.cycle);
    link_report();
    if (vertex_apb.num() != 0) $fatal(1, "%0d vertex finder APB transfers were not run", vertex_apb.num());
    for (int index = 0; index < CORRELATORS; index++) begin
      if (!correlator_hosts[index].idle()) $fatal(1, "correlator %0d APB transfers were not run", index);
    end
    $finish;
  end

endmodule
