# Fusilier-PF

Fusilier-PF is a set of fixed-latency trigger blocks for a collider trigger ASIC, in Verilog-2005 RTL with SystemVerilog testbenches run in Verilator. Each block is a separate top level that builds and tests alone.

| Block | Top level | Status |
|---|---|---|
| Particle-flow and PUPPI correlator | fu_top | Complete at the full and the reduced size. Every target is met, the layout unit by unit at the reduced size, and the synthesized netlist of the reduced fu_top passes the gate-level run (see the known issues) |
| Vertex finder | fu_vtx_top | Complete. Every target is met, the layout at the reduced size of 4 track links, and the synthesized netlist of that build passes the gate-level run (see the known issues) |
| Jet and missing-energy engine | fu_jet_top | Built and tested at the full and the reduced size, laid out unit by unit at the reduced size, and the synthesized netlist of the reduced build passes the gate-level run. It misses its cell target and its reduced-build size (see the known issues) |

The correlator works on one detector region. It takes tracks, hadronic clusters, EM clusters, muons and a vertex word on five valid-only AXI4-Stream links, and emits up to 32 PUPPI-weighted candidates per event, sorted by pT, on one AXI4-Stream output. It accepts an event every 63 cycles at 425 MHz and emits each one 296 cycles after its last input word.

The vertex finder takes the tracks of the whole detector on 18 valid-only track links, fills a pT-weighted histogram of track z0, and reports the two strongest vertices of every event with their centroids. Each event's result leaves on three output links as a two-word frame in the layout of the correlator's vertex link, and each link carries its own mode field, so one vertex finder feeds correlators of different modes. It accepts an event every 63 cycles and emits each one 84 cycles after its last input word. It shares only the RAM and reset wrappers with the correlator.

The jet and missing-energy engine takes the output frames of 18 correlators, one a detector region, on 18 AXI4-Stream links. It keeps the 8 highest-pT candidates of each region that pass its type and pT cuts, builds up to 10 seeded-cone jets over the whole detector in a single pass in global pT order, and computes MET, the scalar pT sum, HT and MHT with magnitudes and angles from a CORDIC. Each event's result leaves on one output link as a frame of 3 to 13 words. It accepts an event every 63 cycles and emits each one 196 cycles after its last input word. It shares only the RAM and reset wrappers with the other blocks.

Each block has its own ``rst_n`` and can be reset alone while the blocks that it feeds or that feed it keep running. The reset synchronizer takes both edges of ``rst_n`` through two stages, so every output port of a block changes only just after a rising edge of ``clk``, at a reset as at any other time, and a neighbour on the same clock takes each word whole or not at all. Each datasheet's reset section says what a neighbour sees.

## Correlator block diagram

```
            +-------+     +---------+     +---------+     +----------+     +---------+     +--------+
 track ---->|       |---->| fu_link |--+->| fu_esum |---->| fu_puppi |---->|         |     |        |
 hadronic ->|       |     +---------+  |  +---------+     +----------+     |         |     |        |
 em ------->| fu_in |                  |                    ^              | fu_sort |---->| fu_out |--> out
 muon ----->|       |------------------|-> clusters         | references   |         |     |        |
 vertex --->|       |                  |  +---------+       |              |         |     |        |
            +-------+                  +->|  fu_pv  |-------+--------------+         |     |        |
                |                         +---------+        charged keys  +---------+     +--------+
                | bank latch                                                                   | retire
                v                                                                              |
 apb <---->+--------+ configuration banks and tables to every unit                             |
           | fu_csr |<-----------------------------------------------------------------------+
           +--------+--> irq
```

Every unit runs a fixed program per event, whatever the occupancy, and hands the event on at a fixed offset. The only flow control is at the output port. doc/microarchitecture.rst gives the schedule and the stores.

## Vertex finder block diagram

```
 track[0] --->+-----------+    +-------------+
 track[1] --->|           |--->| fu_vtx_hist |--+
    ...       | fu_vtx_in |    | one a link, |  |  +--------------+  +-------------+  +-----------------+  +------------+
 track[17] -->|           |--->| two banks   |--+->| fu_vtx_merge |->| fu_vtx_peak |->| fu_vtx_centroid |->| fu_vtx_out |--> vertex[0..2]
              +-----------+    +-------------+     +--------------+  +-------------+  +-----------------+  +------------+
                  ^  close, bank flip, descriptor                                                                 |
 apb <---->+------------+  active configuration                                                                   |
           | fu_vtx_csr |<---------------------------------------------------------------------------- event done
           +------------+--> irq
```

Each link fills its own partial histogram, two banks of 52 words of five 12-bit bins in register-file macros, with one read-modify-write per cycle and forwarding. The merge reads the 18 banks of an accepted event in lockstep and adds them in five pipelined adder trees, and the peak search and centroids follow at fixed offsets. doc/vtx_microarchitecture.rst gives the schedule, the internal interfaces and each unit's stages.

## Jet engine block diagram

```
 region[0] --->+-----------+    +---------------+    +-------------+    +----------------+    +-------------+    +------------+
 region[1] --->|           |--->| fu_jet_store  |--->| fu_jet_seed |--->| fu_jet_cluster |--->| fu_jet_sums |--->| fu_jet_out |--> jet
    ...        | fu_jet_in |    | one a region, |    | merge tree, |    | 30 cone units, |    | jet sort,   |    +------------+
 region[17] -->|           |--->| four banks,   |--->| seed rule,  |    | 3 MET lanes,   |    | HT, CORDIC  |          |
               +-----------+    | two copies    |--->| 10 cones    |    | MHT on lane 0  |    +-------------+          |
                   ^            +---------------+    +-------------+    +----------------+                             |
 apb <---->+------------+  active configuration, close, descriptor                                                    |
           | fu_jet_csr |<----------------------------------------------------------------------------------- event done
           +------------+--> irq
```

Each region keeps its candidates in four banks of a register-file macro, written in two copies so that the seeding of one event overlaps the clustering of the one before. A binary tree of two-input merge nodes gives one kept candidate a cycle in global pT order, and each is tested against the seeds made so far and against the candidates still in flight ahead of it. The clustering pass reads three candidates a cycle and tests each against all ten seeds, while three MET lanes turn the same candidates into vector sums. doc/jet_microarchitecture.rst gives the schedule, the stores and bank lifetimes, the internal interfaces and each unit's stages.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Correlator datasheet: ports, framing, word formats, arithmetic, registers, errors and reset |
| doc/microarchitecture.rst | Correlator units, schedule, internal interfaces and stores |
| doc/formal.rst | Correlator proofs, their harnesses, depths and results |
| doc/test_plan.rst | Correlator tests, coverage and cover points |
| doc/vtx_interface.rst | Vertex finder datasheet: ports, framing, histogram, vertex search, centroid, configuration, registers, errors and reset |
| doc/vtx_microarchitecture.rst | Vertex finder units, schedule, internal interfaces and registers |
| doc/vtx_formal.rst | Vertex finder proofs, their harnesses, depths and results |
| doc/vtx_test_plan.rst | Vertex finder tests, coverage and cover points |
| doc/jet_interface.rst | Jet engine datasheet: ports, framing, keeping rule, cone test, seeds and jets, sums bit for bit, configuration, result frame, registers, errors and reset |
| doc/jet_microarchitecture.rst | Jet engine units, schedule, stores and bank lifetimes, internal interfaces, area |
| doc/jet_formal.rst | Jet engine proofs, their harnesses, depths and results |
| doc/jet_test_plan.rst | Jet engine tests, coverage and cover points |
| doc/design_review.rst | Review findings of the three plans, fixes and the tests that cover them |
| sw/fu_regs.h, sw/fu_vtx_regs.h, sw/fu_jet_regs.h | Register headers for software |

## Running

The test command, as CI runs it, is

```
make check
```

It runs ``make lint elab test coverage formal mutants`` for each of the three blocks, the three side by side, the correlator and the jet engine with three eighths of the cores each and the vertex finder with the rest. It needs Verilator 5, Yosys with read_slang and eqy, SymbiYosys with yices and bitwuzla, slang, Python 3 with NumPy, and gcc on the path. The targets are listed below. The combined targets (lint, elab, test, coverage, formal, mutants) run every block that has the step, the vtx- targets run the vertex finder alone and the jet- targets the jet engine alone.

| Target | What it runs |
|---|---|
| lint | Verilator -Wall and slang on the correlator's full-size and reduced builds and on the vertex finder |
| elab | Yosys read_slang on every top, checks for latches, loops, undriven and multiply driven nets, and the reset structure of ``syn/reset_check.tcl``: every asynchronous reset pin is driven straight from a flop without asynchronous reset (the synchronizer's second stage), ``rst_n`` drives only the D input of such a flop, and every reset value is a constant |
| test | Both blocks' model self-tests, unit testbenches (the correlator's linker, PUPPI and sorter also at the reduced size), top-level suites (the correlator's at full and at reduced size), accuracy and throughput runs, and the vertex finder's two-mode test |
| test-top | The correlator suite of dv/tests/tests.list against its bit-exact model, JOBS tests at a time |
| test-reduced | The same suite at the reduced size of ``syn/reduced.mk``, against the model built for the same parameters, with each test that cannot apply skipped and named |
| accuracy | PUPPI weights of the RTL against the NumPy float model on pile-up samples |
| throughput | 10,000 back-to-back correlator events, every one compared with the model, latency measured |
| coverage | Line and branch coverage of both blocks' RTL over their suites, and the test plans' cover points |
| formal | SymbiYosys proofs of both blocks at small sizes, listed in doc/formal.rst and doc/vtx_formal.rst |
| mutants | The deliberate one-line RTL bugs of dv/mutants/mutants.tsv and dv/vtx/mutants/mutants.tsv, each run against its test |
| vtx-test-top | The vertex finder suite of dv/vtx/tests.list against its bit-exact model |
| vtx-test-unit | The fu_vtx_hist unit testbench with flop RAMs and with the macro models |
| vtx-two-modes | Two output links in two modes feeding two correlators, each checked by its own model, and a second run in which the vertex finder alone is reset three times in mid-traffic while both correlators keep running |
| vtx-accuracy | Vertex centroids of the RTL against the NumPy float model on pile-up samples |
| vtx-throughput | 10,000 generated vertex finder events at one close every 63 cycles in one stream from one reset, every one compared with the model, latency measured |
| synth | synth-correlator, vtx-synth and jet-synth side by side, failing when any block misses a target (not run in CI) |
| synth-correlator, vtx-synth | Yosys synthesis of one block at full size for ASAP7 with RAM macros, flattened for the cell targets and with unit boundaries for the split and the slow-corner timing with OpenSTA (not run in CI) |
| pnr | Every block's layouts through ``syn/orfs/run_layouts.sh``: the correlator's and the jet engine's reduced builds unit by unit and the vertex finder's reduced build whole, each with routing, router DRC and two-corner slack checks, the latter also over the paths to every output port with the flops' clear and preset arcs timed, so that the path from the reset synchronizer through a flop's clear to a port of the vertex finder is checked (not run in CI) |
| pnr-correlator | The correlator's layouts of ``make pnr`` alone (not run in CI) |
| pnr-units | The correlator units one by one at full size through the layout flow with the same checks (not run in CI) |
| vtx-pnr | The vertex finder's layout of ``make pnr`` alone (not run in CI) |
| jet-lint, jet-elab | Verilator -Wall and slang on the jet engine at the full size and at the reduced size of ``syn/jet_reduced.mk``, and the Yosys structural checks at both sizes |
| jet-test-model | The jet engine model's self-tests |
| jet-test-unit | The fu_jet_seed unit testbench at the full and the reduced size |
| jet-test-top, jet-test-reduced | The jet engine suite of dv/jet/tests.list against its bit-exact model, at the full size and at the reduced size, with each test that cannot apply skipped and named |
| jet-accuracy | Jets against the textbook iterative seeded cone and MET and MHT against the NumPy float model, on generated events run through the RTL and checked bit-exact with the model |
| jet-throughput | 10,000 generated jet engine events at one close every 63 cycles in one stream from one reset, every one compared with the model, latency measured |
| jet-coverage, jet-formal, jet-mutants | Coverage, proofs and mutants of the jet engine, as for the other blocks |
| jet-synth | Yosys synthesis of the jet engine at full size for ASAP7, and slow-corner timing (not run in CI) |
| jet-pnr | The jet engine's layouts of ``make pnr`` alone (not run in CI) |
| pnr-synth, vtx-pnr-synth, jet-pnr-synth | The layout flow's synthesis alone of a block's whole reduced build, with its cell count (not run in CI) |
| gate | The gate-level runs of the three blocks side by side (not run in CI) |
| gate-correlator | The project's sequential cell models against the platform's, then the layout flow's synthesized netlist of the whole reduced fu_top from ``make pnr-synth`` in one top-level test at the reduced size against the model, and its control outputs through reset from X in Icarus (not run in CI) |
| vtx-gate | The same for the vertex finder's netlist from ``make vtx-pnr-synth`` at 4 track links (not run in CI) |
| jet-gate | The same for the jet engine's netlist from ``make jet-pnr-synth`` at REGIONS 6, KEPT 4 (not run in CI) |

## Features that work

Correlator:

* Barrel, endcap and forward modes, and header-only mode 3, switched per event at the full rate.
* Input framing with the header marker, range and span checks, phi wrap, overlap tagging, the pending-frame close rule and every input error of the error table.
* Linking with LINK_LANES dR² lanes (20 at the full size, two passes) in as many passes as the clusters and muons need before a fixed ``link_start``, muon arbitration, saturating cluster sums, calibration by gain table, neutral truncation by rank, vertex association by eta band.
* PUPPI weights of 2 x PAIR_UNITS kept neutrals from PAIR_UNITS pair units (16 at the full size) with a reciprocal table, a 24-bit saturating sum, a log2 table and a per-mode logistic table indexed to the nearest step.
* Sorting in folded bitonic blocks sized from TRACKS and PAIR_UNITS (16 keys at the full size) and merge-truncate to CANDIDATES candidates (32 at the full size), end-aligned output at a fixed latency, the SLACK drop rule and OUTPUT_STALL.
* APB registers with every response from flops (writes and register reads take one wait state, table reads two), two configuration banks, bank swap at an event boundary, busy tracking, sticky status with the exact edge of every change, interrupt and counters, and a C register header.
* Build parameters for the object counts, pair units, link lanes and candidates, with the same ports, registers and latency at every legal set, and elaboration stopped at a named missing module for a set outside the datasheet's ranges or one that a unit cannot serve at the fixed schedule.

Vertex finder:

* Framing of 18 track links with the correlator's rules, the newest pending ID by a fixed tree, range and capacity checks, track selection by quality and pT, weights capped by PT_CAP.
* Per-link two-bank partial histograms in fakeregfile_64x64 macros with forwarding, touched bits and saturation, a bank flip at every accepted close, and a header clear that cancels its own bank's writes in flight.
* Lockstep merge of the 18 partial histograms in carry-save trees with one carry-propagate adder a bin, window sums for W of 1 to 4, the peak rule with neighbours at distances 1 to W, 20 shared comparators for the peak tests, a running top two with ties to the lower position.
* Centroids by a generated reciprocal table and a multiply, bit-exact to the datasheet's integer rule.
* Vertex frames on three output links at a fixed latency of 84 cycles, each link with its own mode, accepted by the correlator's vertex link unchanged.
* APB registers with every response from flops and one wait state on every transfer, staged configuration and COMMIT at an accepted close or while idle, status, sticky bits with interrupt enables, event and discard counters, the last event's vertices, and a C register header.

Jet and missing-energy engine:

* Framing of 18 region links with the vertex finder's rules on every link whatever REGION_ENABLE, the newest pending ID by a fixed tree over the enabled links, close when every enabled region holds a pending frame of one ID, no close while REGION_ENABLE is zero, and the capacity, range, count, order and correlator-flag checks of the datasheet.
* The keeping rule (TYPE_MASK, CANDIDATE_PT_MIN, the first KEPT of a frame) and global coordinates from ETA_OFFSET and PHI_OFFSET at the store stage behind the bank change, and the kept counts of the new fill bank cleared on every region at each accepted close.
* Per-region stores of four banks in two copies written together, in fakeregfile_32x46 macros at the full size, with a bank map that carries a frame of a disabled region across an accept edge.
* A binary merge tree of two-input nodes giving one kept candidate a cycle in global order, the seed rule over 48 examined candidates with 10 cone units and the test against candidates in flight, SEED_LIMIT, and two seed buffers.
* Clustering of three candidates a cycle against 10 seeds with 30 cone units, first-seed priority, saturating jet sums, three MET lanes with an octant cosine and sine table and two multiplies each, and the MHT vector on lane 0 between passes.
* A jet sort by pT with ties to the earlier seed, HT with its cuts, and one iterative CORDIC for MET and MHT with the gain removed by a constant multiply, bit-exact to the datasheet.
* Result frames of 3 to 13 words at a fixed latency of 196 cycles.
* APB registers with every response from flops and one wait state, staged configuration and COMMIT at an accepted close or while idle, status, eight sticky bits with interrupt enables, event and discard counters, the last event's MET, HT and jet count, and a C register header.
* Build parameters REGIONS and KEPT, with the merge tree, the stores, the input side and the clustering and MET lanes scaling with them, and a reduced build of 6 regions and 4 kept candidates defined once in ``syn/jet_reduced.mk``.

## Measured results

Each figure below names the make target that measured it. The correlator's figures are at the full size unless the row names the reduced size of ``syn/reduced.mk``.

Correlator:

| Figure | Result | Target | Make target |
|---|---|---|---|
| Events checked bit-exact at one close every 63 cycles | 10,000 of 10,000 | 10,000 | throughput |
| Latency from last input word to last output word | 296 cycles on every event and mode | one value, at most 300 | throughput |
| PUPPI weights within 2/256 of the NumPy float model | 100.0% of 5,987 emitted neutrals in 600 pile-up events, no miss | at least 99% of neutrals | accuracy |
| Synthesized cells, flattened, macros excluded | 114,051 | under 120,000 | synth |
| Flip-flops, flattened | 12,836 | under 25,000 | synth |
| Cells with unit boundaries kept | 120,921 (fu_puppi 54,908, fu_link 19,743, fu_sort 18,282, fu_in 9,006, fu_csr 8,845, fu_esum 6,130, fu_pv 2,077, fu_out 1,906) | not judged | synth |
| Worst setup slack at 425 MHz, slow corner, before layout | +695.5 ps, from apb_paddr into a fu_csr flip-flop | 0 or more | synth |
| RAM macros | 23 fakeregfile_128x64, 7 fakeregfile_64x64, 3 fakeregfile_32x46 | | synth |
| Top-level tests at the reduced size, bit-exact with the model | 64 of 65 pass, puppi_saturate skipped with its reason | every test that applies | test-reduced |
| Cells of the whole reduced fu_top in the layout flow's synthesis, macros excluded | 45,029, of which 7,898 flip-flops, and 29 macros, so it is laid out unit by unit | not judged | pnr-synth |
| Layouts of the units of the reduced fu_top, each alone, with cells of the flow's synthesis (macros excluded) | all pass. fu_puppi 12,562 cells, fu_csr 8,862 and 18 macros, fu_in 7,071 and 3, fu_sort 6,572 and 1, fu_link 5,973, fu_esum 5,440 and 4, fu_pv 2,098 and 2, fu_out 1,838 and 1, fu_reset_sync 2. Every signal net routed, 0 router DRC violations in each | every net routed, no violation | pnr |
| Slack of those layouts at 425 MHz, worst over the units, slow (WC) and fast (BC) corners | setup +488.50 ps WC (fu_csr) and +1,004.86 ps BC (fu_link), hold +26.40 ps WC (fu_out) and +6.84 ps BC (fu_pv) | 0 or more | pnr |
| Slack of their paths to the output ports with clear and preset arcs timed, worst over the units | setup +121.92 ps WC and +630.94 ps BC, both in fu_csr on a path from the rst_n port through a flop's clear, hold +330.20 ps WC (fu_out) and +250.30 ps BC (fu_link) | 0 or more | pnr |
| Layouts of single units at full size, cells after layout | fu_in 12,728 cells and 3 macros, fu_esum 8,752 and 4, fu_pv 3,368 and 2, fu_out 2,834 and 1, each with every signal net routed (13,551, 9,441, 4,430 and 3,881 nets) and 0 router DRC violations, on the RTL before the units scaled with the parameters and with the former floorplan of 2 um macro halos at 40% | every net routed, no violation | pnr-units |
| Slack of those layouts at 425 MHz, slow (WC) and fast (BC) corners | fu_in setup +799.1 ps WC and +1,300.4 ps BC, hold +52.6 ps WC and +13.5 ps BC. fu_out setup +865.5 ps WC and +1,039.1 ps BC, hold +21.6 ps WC and +15.0 ps BC. fu_pv setup +1,133.6 ps WC and +1,400.0 ps BC, hold +11.2 ps WC and +1.9 ps BC. fu_esum setup +679.8 ps WC and +1,290.6 ps BC, hold +41.8 ps WC and +15.5 ps BC | 0 or more | pnr-units |
| Sequential cell models of the gate run against the platform's models in Icarus | equal in all 1,919,847 known values of 40,000 samples | every value equal | gate-correlator |
| The layout flow's synthesized netlist of the whole reduced fu_top (45,029 cells and 29 macros in that run) in one top-level test and through reset from X | back_to_back_full passes, 48 of 48 events equal to the model. From X in Icarus every control output is known in all 207 cycles checked, CONFIG_ID reads 0x02040608, and the check fails on the unknown output with each of the 5 forced to X | one test passes, every control output known | gate-correlator |
| Line and branch coverage of the RTL, exclusions with reasons | 100.0% of 1,836 lines, 100.0% of 966 branch arms, all 81 cover points hit | 90% | coverage |
| Formal proofs and covers | 21 of 21 pass: 15 proofs unbounded or by induction, 2 bounded (depths 10 and 28), 4 cover runs | | formal |
| Mutants | 28 killed, 1 proved equivalent by eqy (m22), 1 waived with its reason (m16), 0 not run | every mutant killed or proved equivalent, at most two waived | mutants |

Vertex finder:

| Figure | Result | Target | Make target |
|---|---|---|---|
| Events checked bit-exact at one close every 63 cycles | 10,000 of 10,000 in one stream from one reset, with 39 configuration commits in the stream | 10,000 | vtx-throughput |
| Latency from last input word to last output word | 84 cycles on every event | one value, at most 100 | vtx-throughput |
| Centroids within 1 z0 LSB of the NumPy float model | 100% of 640 vertices in 320 pile-up events, largest difference 0.507 LSB, no miss | at least 99% of vertices | vtx-accuracy |
| Two output links in barrel and endcap mode feeding two correlators | 12 of 12 events in each correlator equal to its model, each header in its own mode, no flag | | vtx-two-modes |
| The vertex finder reset alone three times in mid-traffic while both correlators run | 12 of 12 events through each correlator equal to its model, every vertex word taken whole, no link change away from a rising edge, FRAMING after the one cut frame and on no other event | | vtx-two-modes |
| Synthesized cells, flattened, macros excluded | 44,700 | under 45,000 | vtx-synth |
| Flip-flops, flattened | 7,704 | under 10,000 | vtx-synth |
| Cells with unit boundaries kept | 50,816 (18 x fu_vtx_hist 23,922, fu_vtx_in 9,966, fu_vtx_peak 6,902, fu_vtx_merge 4,445, fu_vtx_centroid 3,475, fu_vtx_csr 1,556, fu_vtx_out 548) | not judged | vtx-synth |
| Worst setup slack at 425 MHz, slow corner, before layout | +393.5 ps | 0 or more | vtx-synth |
| RAM macros | 36 fakeregfile_64x64 | | vtx-synth |
| Layout of the reduced build (4 of 18 track links), 17,692 cells in the flow's synthesis, of which 3,072 flip-flops, and 8 macros | all 21,435 signal nets routed, 0 router DRC violations | every net routed, no violation | vtx-pnr |
| Slack of that layout at 425 MHz, slow (WC) and fast (BC) corners | setup +710.00 ps WC and +1,450.37 ps BC, hold +60.18 ps WC and +20.39 ps BC | 0 or more | vtx-pnr |
| Slack of its paths to the output ports with clear and preset arcs timed, of which 212 pass a flop's clear from the reset synchronizer | setup +790.72 ps WC and +1,241.39 ps BC, hold +465.44 ps WC and +308.86 ps BC, the reset paths alone setup +790.72 ps WC and +1,241.39 ps BC, hold +791.30 ps WC and +474.44 ps BC | 0 or more | vtx-pnr |
| The layout flow's synthesized netlist of the reduced build (4 track links, 17,692 cells and 8 macros) in one top-level test and through reset from X | vtx_back_to_back_full passes, 144 output words and 20 APB transfers equal to the model, 24 of 24 events. From X in Icarus every control output is known in all 207 cycles checked, CONFIG_ID reads 0x00033004, and the check fails on the unknown output with each of the 9 forced to X | one test passes, every control output known | vtx-gate |
| Line and branch coverage of the RTL, exclusions with reasons | 100.0% of 876 lines, 100.0% of 448 branch arms, all 53 cover points hit | 90% | vtx-coverage |
| Formal proofs and covers | 5 of 5 pass: read-modify-write forwarding by induction, bank ownership unbounded at 2 and 5 links, 2 cover runs | | vtx-formal |
| Mutants | 27 killed, 1 proved equivalent by SymbiYosys (v34), 2 waived with their reasons (v20, v33), 0 not run | every mutant killed or proved equivalent, at most two waived | vtx-mutants |

Jet and missing-energy engine:

| Figure | Result | Target | Make target |
|---|---|---|---|
| Top-level tests, bit-exact with the model | 52 of 52 at the full size, 51 of 52 at the reduced size with jet_seed_limit skipped for its reason | every test that applies | jet-test-top, jet-test-reduced |
| Events checked bit-exact at one close every 63 cycles | 10,000 of 10,000 in one stream from one reset, mixed occupancy from empty to dense events | 10,000 | jet-throughput |
| Latency from last input word to last output word | 196 cycles on every event | one value, at most 200 | jet-throughput |
| Jets equal to the textbook iterative seeded cone on the same kept candidates | 100.0% of 2,800 events in six pile-up samples through the RTL, no miss. A denser stress sample outside the target has 34 misses in 300 events, each with SEED_LIMIT flagged | at least 99% of events | jet-accuracy |
| MET and MHT within 1 GeV or 1%, angles within 1 degree at 10 GeV or more, against the NumPy float model | 100.0% of 2,800 events, no miss, largest differences 0.18 GeV and 0.29 degrees | at least 99% of events | jet-accuracy |
| Synthesized cells, flattened, macros excluded | 83,477. Missed | under 65,000 | jet-synth |
| Flip-flops, flattened | 10,461 | under 14,000 | jet-synth |
| Cells with unit boundaries kept, against the plan's budgets | 88,039: fu_jet_cluster 41,396 (27,000), fu_jet_in 15,940 (12,000), fu_jet_seed 12,882 (10,000), 18 x fu_jet_store 6,444 (1,000 with the top), fu_jet_sums 5,540 (6,000), fu_jet_csr 4,518 (4,500), fu_jet_out 1,299 (1,500) | not judged | jet-synth |
| Worst setup slack at 425 MHz, slow corner, before layout | +386.9 ps | 0 or more | jet-synth |
| RAM macros | 36 fakeregfile_32x46 | | jet-synth |
| Cells of the reduced build (REGIONS 6, KEPT 4) in the layout flow's synthesis, macros excluded | 42,288, of which 5,864 flip-flops, and 12 macros. Missed | under 35,000 | jet-pnr-synth |
| Layouts of the units of the reduced build (REGIONS 6, KEPT 4), each alone, with cells of the flow's synthesis (macros excluded) | all pass. fu_jet_cluster 18,770 cells, fu_jet_seed 9,506, fu_jet_in 5,587, fu_jet_sums 5,528, fu_jet_csr 2,741, fu_jet_out 1,514, one fu_jet_store 355 and 2 macros. Every signal net routed, 0 router DRC violations in each | every net routed, no violation | jet-pnr |
| Slack of those layouts at 425 MHz, worst over the units, slow (WC) and fast (BC) corners | setup +207.20 ps WC and +749.30 ps BC (fu_jet_seed), hold +32.28 ps WC (fu_jet_csr) and +24.34 ps BC (fu_jet_seed) | 0 or more | jet-pnr |
| Slack of their paths to the output ports with clear and preset arcs timed, worst over the units | setup +90.41 ps WC and +671.28 ps BC, both in fu_jet_cluster on a path from the rst_n port through a flop's clear, hold +247.51 ps WC (fu_jet_sums) and +214.21 ps BC (fu_jet_out) | 0 or more | jet-pnr |
| The layout flow's synthesized netlist of the reduced build (REGIONS 6, KEPT 4, 42,288 cells and 12 macros) in one top-level test and through reset from X | jet_back_to_back_mixed passes, 255 output words and 33 APB transfers equal to the model, 30 of 30 events. From X in Icarus every control output is known in all 207 cycles checked, CONFIG_ID reads 0x300A0406, and the check fails on the unknown output with each of the 11 forced to X (6 region_tready bits and 5 other outputs) | one test passes, every control output known | jet-gate |
| Line and branch coverage of the RTL, exclusions with reasons | 100.0% of 1,253 lines, 100.0% of 528 branch arms, all 74 cover points hit | 90% | jet-coverage |
| Formal proofs and covers | 18 of 18 pass: bank ownership and kept-count clear unbounded at 2 and 3 regions with the accept spacing they rest on, output framing, merge node order with and without its head register, seed tree refill and descriptor hold at 18 and 3 regions, staging and commit, 6 cover runs | | jet-formal |
| Mutants | 33 killed (24 by bound assertions, 7 by the model check, 2 by the watchdog), 0 survived, 0 not run | every mutant killed or proved equivalent, at most two waived | jet-mutants |

``make check`` took 1,602 s on 8 cores in the last run (``.ci/run`` on a clean clone of the RTL and tests of this README), within the 50 minutes it aims at. The vertex finder's and the jet engine's gate-level runs shared the machine for 12 minutes of it. The mutant runs were the longest steps, 769 s for the vertex finder and 764 s for the jet engine, and ran at the same time as the correlator's. Each mutant's testbench build goes through ccache, which ``.ci/run`` installs, and each mutant's copy is deleted once its outcome is known. The proofs took 70 s of wall time for the correlator, 86 s for the vertex finder and 104 s for the jet engine.

``make pnr`` lays out every block with the stock layout flow, through ``syn/orfs/run_layouts.sh``, from one configuration per block (``syn/orfs/config.mk``, ``syn/orfs/vtx_config.mk`` and ``syn/orfs/jet_config.mk``) and the SDC ``syn/fu_constraints.sdc``, which the three blocks share. The full size of every block is past the 40,000 cells that the layout flow takes in reasonable time and memory on the 24 GB machines used here, so each block is laid out at a reduced size. Every unit scales with its top's parameters. The vertex finder's reduced build keeps 4 of the 18 track links and every other size, about 17,700 cells in the flow's synthesis, and is laid out whole. The correlator's reduced build is the fu_top of ``syn/reduced.mk``, with TRACKS 8, HADRONIC 6, EM 4, MUONS 2, PAIR_UNITS 2, LINK_LANES 3 and CANDIDATES 8, and the jet engine's is the fu_jet_top of ``syn/jet_reduced.mk``, 6 regions of 4 kept candidates with one cluster lane. Both are still past 40,000 cells (45,029 and 42,288 in the flow's synthesis, ``make pnr-synth`` and ``make jet-pnr-synth``), so they are laid out unit by unit. Each module that the top instantiates from its own file in ``rtl/`` becomes a top of its own, with the values that the reduced build gives the parameters it declares. fu_reset_sync, which every block shares, is laid out once alone and again inside the whole vertex finder. A unit's ports take the SDC's port budgets, a quarter of the period for input and for output delay, so a path between two units is checked as two halves against those budgets and not as one path. The Makefile's lint and reduced suites, the layout configurations and the gate-level runs read the two reduced-build files and the vertex finder's layout configuration, so no other file spells the sizes. At the correlator's reduced size an event meets a kept-neutral limit of 4 and 8 candidates, so both truncations occur, and the latency is 296 cycles as at the full size.

The layouts run several at a time, as many as the cores and the memory allow (``FU_PNR_JOBS``, two on 8 cores and 24 GB, each with half the cores), largest first, and the target fails when any layout fails or a report is missing. ``make pnr-correlator``, ``make vtx-pnr`` and ``make jet-pnr`` run one block's layouts. Each layout must route every net with no router DRC violation and meet setup and hold at the slow (WC) and fast (BC) corners, over all paths and over the paths to the output ports with the flops' clear and preset arcs timed. Hold is repaired to a margin of 20 ps (HOLD_SLACK_MARGIN), because without it a routed fu_out once ended at -0.03 ps of hold slack at the slow corner. The register-file macros carry about 200 pins on one long edge. In the correlator's and the jet engine's configurations, which share ``syn/orfs/floorplan.mk``, the macro placer therefore keeps 20 um between macros side by side (MACRO_PLACE_HALO 10 2), standard-cell rows reach to 2 um of a macro, which is the footprint that the RAM wrappers' macro selection counts, and the core is sized at 25% utilization for units that hold mostly macros, such as fu_csr. The vertex finder's configuration keeps the 2 um halo and 40% utilization with which its layout passed. ``make pnr-units`` lays out single correlator units at full size from the same files, with ``FU_PNR_UNIT`` naming the unit. The layouts in the results ran on the RTL and configurations of this README, in four runs of ``syn/orfs/run_layouts.sh`` rather than one ``make pnr``. The correlator's and the jet engine's units ran three at a time with 2 threads each and took 3 hours and 20 minutes, while the vertex finder's layout ran beside them with 2 threads in 5,807 s and other builds shared the 8 cores. fu_reset_sync and the jet engine's fu_jet_store ran alone, the latter after its core was sized for its macros. The runner of this README then read the reports of all 17 layouts again (``run_layouts.sh --check``) and passed. The longest single layouts were fu_jet_cluster (4,798 s) and fu_csr (4,954 s, 9.9 GB at most with 2 threads).

``make gate`` ran the gate-level runs of the three blocks side by side in 597 s on 8 cores, on the netlists that ``make pnr-synth``, ``make vtx-pnr-synth`` and ``make jet-pnr-synth`` wrote from the RTL of this README. Each run takes the synthesized netlist, which the release check names, and the bound checkers, which bind to RTL modules, are left out of its build.

The cell totals that are judged come from the flattened synthesis, which optimizes across unit boundaries as the layout flow does. The run that keeps unit boundaries gives the per-unit split and the timing. Its timing uses an ideal clock and no wire load, and leaves out the unbuffered reset net. Cell counts of one RTL vary by a few percent between synthesis runs.

The correlator's accuracy figure depends on the logistic table that software programs. The accuracy run uses a logistic of 38 index steps width at LOGISTIC_SHIFT 2. Its report also gives the integer model against the float model for other tables, from 98.7% at a width of 16 steps to 100% at widths of 28 to 50.

## Known issues

Correlator:

* The correlator is laid out unit by unit, not whole. A path from one unit to another is checked as two halves, each against the SDC's port budget of a quarter of the period, and the net from the reset synchronizer to the units' flops is not built, so its buffering and the recovery and removal of the whole tree are not timed. The whole reduced fu_top was not laid out again with the present floorplan. Its earlier layouts had the register files packed 4 um apart, a channel without rows for the pins of a macro's long edge. Two of them reached detailed routing, and the second had grown to 19.4 GB there when it was stopped. With that floorplan the same build now fails detailed placement (DPL-0036), because the tie cells and buffers of those pins have no legal site.
* ``make pnr`` as one command from a clean checkout was not run on this RTL. Its 17 layouts ran in four runs of the same runner, as the layout paragraph says, so the run time and peak memory of one ``make pnr`` with its defaults, two layouts at a time with half the cores each, are not measured. The largest layouts peaked at 9.9 GB (fu_csr) and 8.0 GB (the vertex finder) with 2 threads each. The default of two at a time rests on those figures, and their peaks with 4 threads each were not measured.
* The reduced build takes 45,029 cells in the layout flow's synthesis, past the 40,000 at which the requirements allow a layout unit by unit and more than the 35,000 at which a layout routes in about an hour here. fu_csr (8,825 cells with unit boundaries kept at the reduced size) holds the two configuration banks of the register map whatever the sizes, and fu_in, fu_esum and fu_pv keep most of their logic. At the reduced size the two PUPPI stores are small enough that the RAM wrapper's area rule puts them in flip-flops rather than macros, which adds about 2,700 cells.
* ``make gate-correlator`` runs the layout flow's synthesized netlist of the whole reduced fu_top, before placement, so it has no buffers, hold cells or clock tree of a layout. No routed netlist of the whole top exists, because the layouts take the units one by one. It simulates the netlist in Verilator with the project's models of the sequential cells, ``dv/gate/fu_gate_cells.v``, because the platform's table primitive of the asynchronous set and reset flip-flop gives wrong values in Verilator when one flip-flop feeds another. Those models are checked against the platform's in Icarus on chains of every cell, not on the netlist itself.
* The synthesis timing is before layout. With wires, clock tree and reset buffering the +695.5 ps slack will shrink. The worst path runs from apb_paddr through the address decode into a fu_csr flip-flop. Every APB output leaves a flip-flop, so no path runs from an APB input to an APB output.
* fu_puppi takes 54,908 cells with unit boundaries kept, above the plan's share of about 45,000. The total meets the target only in the flattened run.
* Formal proofs cover fu_out framing, order, drops and candidate words, fu_csr bank rules, one fu_in frame tracker, the sorter block at small key widths for blocks of 16 and 4 keys, the fu_esum track sums and the filter that feeds them, the vertex choice and primary test of fu_pv, the fu_link minimum tree and the muon arbitration at 4 tracks in one pass and in two. The order proof is unbounded, with candidate words at 2 candidates and without them at 32. There is no proof of fu_puppi, of the link pass combine or of the sorter's merge. The esum filter and accumulate proofs are joined by argument, each proving the other's assumptions, not in one run.
* A logistic table steeper than about 20 index steps at LOGISTIC_SHIFT 2 misses the accuracy target in the model comparison (98.7% at 16 steps). Software should spread the steep part of the table over at least that many entries.
* At the reduced size puppi_saturate is skipped, because PUPPI_SATURATE needs 17 references of one neutral. sticky_rise_cycles cannot reach that flag there, and the forward reference limit of 30 is never reached, so the PUPPI_SATURATE edge at PAIR_UNITS below 16 and the reference limit run in no CI test at that size. The throughput, accuracy and coverage runs are at the full size only.
* CI runs the top level at the full and the reduced size and the linker testbench also at one size where the muons fall in two passes. Other legal sets, among them an odd TRACKS, are elaborated by the units' checks but not simulated in CI. Outside CI the suite ran at seven other sets, among them TRACKS 7, 9, 3 and 29, MUONS 1, link passes from two to five and CANDIDATES 1, 5, 7, 12, 20 and 31. The design matched the model bit-exact in every event of every test there. Eighteen test runs failed only because their definitions ask for a truncation flag that their events do not raise at that size. NEUTRAL_TRUNC cannot rise when HADRONIC plus EM is at most twice PAIR_UNITS, and saturated and alternate_large_small draw too few candidates for CANDIDATE_TRUNC at some sets. The flags that a test must reach are written per test and not per size, so such a run fails rather than skipping the flag.
* The forward reference limit (30) and the first EM cluster number (20) are the same at every size. CONFIG_ID reports TRACKS, HADRONIC, EM and MUONS only, so software cannot read PAIR_UNITS, LINK_LANES or CANDIDATES of a build.
* With more than two link passes, the pass combine of fu_link goes from RAM read data through a 14-bit compare and a select to RAM write data in one cycle. It meets timing at the reduced size, and other sets are not timed.

Vertex finder:

* The cell target is met by 300 cells (44,700 against 45,000). Synthesis of unchanged units moves by a few hundred cells between runs when other units change, so a later edit of any unit can take the count over the target again.
* ``make vtx-gate`` runs the layout flow's synthesized netlist at 4 track links, before placement, as the release check names it. The layout routes that build whole, but its routed netlist, with the buffers, hold cells and clock tree of the layout, was not simulated. The gate build leaves out the bound checkers, the port-edge monitor among them, because they bind to RTL modules, so the netlist's test is judged by the model alone. On the RTL the suite at 4 track links gives 45 passes and 5 skips (``VTX_TRACK_LINKS=4``, outside CI), and CI runs the vertex finder at 18 only.
* The layout passes at the reduced size of 4 track links only, and the full size has no layout. It ran on the RTL of these results with 2 threads and 8.0 GB at most, and took 5,807 s while other layouts shared the machine, with the hold margin of 20 ps. The hold slack at the fast corner, +20.39 ps, is at that margin. Its configuration keeps the 2 um macro halo, with which its 8 macros route, and the other two blocks' configurations take the wider channels.
* The throughput stream has no input errors, discarded events, second reset, register reads or ENABLE changes. Those run only in the shorter top-level tests. Its event drawing repeats the steps of the accuracy run's generator in array form, so a change of one must be made in the other.
* The accuracy target is loose for this arithmetic. The largest difference from the float model is 0.507 LSB, so the 1 LSB target only catches gross faults, and exactness rests on the bit-exact checks of the suite, the accuracy run and the throughput run. The accuracy run fails when a sample's bit-exact check fails.
* Line coverage counts only statements, and most of the RTL is continuous assignments, which Verilator does not count, so the 100% says less than it seems. Coverage excludes nine default arms of the generated reciprocal table and two constant functions of the merge tree, with their reasons in dv/vtx/coverage/exclusions.txt. The constant phase function of ``rtl/include/fu_vtx_phase.vh`` runs only at elaboration and is not counted, like every include file.
* Mutants v20 (the reset value of the merge read bank) and v33 (the reset value of the histogram's forwarding flag) are waived, argued from the RTL and not proved, because an eqy partition starts from any register state. A proof of v33 from reset by SymbiYosys passed its base case and did not finish its induction, so it is not kept. Mutant v34 (the last window position 256 - W computed as W - 256) survives its test and is proved equivalent by k-induction on a miter of fu_vtx_peak and its mutant (``dv/vtx/mutants/v34.sby``), under two assumptions from the datasheet and the checker: WINDOW is at most 4 and every bin at position 256 or above is zero.
* Formal proofs cover the read-modify-write forwarding of one fu_vtx_hist and the bank ownership of fu_vtx_in, two or five fu_vtx_hist and fu_vtx_merge. The merge adder trees, the peak search, the centroid, the output framing and the staging and commit rules of fu_vtx_csr are checked in simulation only. The new peak search and merge trees were compared with the former ones in simulation outside CI, not proved equal. The RAM macro path is proved only through the flop build of the wrapper.
* The word and lane of a histogram bin come from eight steps of a division by 5 written for five lanes. An exhaustive check of every bin ran outside CI, and the suite checks them end to end through the model.

Jet and missing-energy engine:

* The cell target is missed, so ``make synth``, which synthesizes all three blocks, fails on the jet engine alone. Its last run on this RTL took 18 minutes while other builds shared the machine and passed the correlator (114,051 cells flattened) and the vertex finder (44,700). The target was missed after two attempts. The first full build gave 87,141 cells flattened. The second took an octant table for the cosine and sine, dropped the read hold of the stores' cluster copies and shortened the hold of fu_jet_sums' outputs. The present RTL gives 83,477 against 65,000. Flip-flops (10,461) and timing before layout meet their targets. The building blocks that the plan's budget rests on come out larger when synthesized alone here: a cone unit 689 cells against 580, a table port 822 against 600 and a registered 16 x 16 multiply 1,594 against 1,200. fu_jet_cluster, which holds 30 cone units, six multiplies and the table ports, takes 41,396 cells against 27,000, and fu_jet_in, fu_jet_seed and the stores are over their budgets too, as the results list. Each bit held with a load enable costs a flip-flop and a two-cell multiplexer in this library, and the units hold about 3,000 such bits. Dropping the read hold of the stores' seed copies as well would save about 3,000 cells, but the seed leaves must then read an unpopped head again in every cycle, and the read position, computed from the leaf state in the same cycle, missed the output budget of the fu_jet_seed unit layout by 114.95 ps at the slow corner, so that change is not in the RTL.
* The reduced build misses its size for a whole layout. The layout flow's synthesis of REGIONS 6, KEPT 4 gives 42,288 cells against 35,000 (``make jet-pnr-synth``), past the 40,000 at which the requirements allow a layout unit by unit, which ``make jet-pnr`` runs. The same synthesis step run by hand at smaller sizes gave 37,394 cells at REGIONS 3 and 35,522 at REGIONS 2, the smallest legal size, both with KEPT 4 and macros excluded. About 32,000 cells do not scale with REGIONS, among them the cluster lane with its ten cone units and multiplies, fu_jet_sums, fu_jet_csr and fu_jet_out, so no legal size meets the figure with this RTL. At REGIONS 2, KEPT 4 ten tests of the suite cannot apply.
* The jet engine is laid out unit by unit, as the correlator is, and has the same limits. A path between units is checked as two halves against the port budgets, and the reset net of the top is not built. The smallest setup slack of any jet unit, +90.41 ps at the slow corner, is on a path from the rst_n port through a flop's clear in fu_jet_cluster to an output, with the SDC's input budget on rst_n, where the top drives that clear from the synchronizer's flop.
* Formal proofs cover the store bank ownership and kept-count clear of fu_jet_in with fu_jet_store at 2 and 3 regions, the output framing of fu_jet_out, one merge node of the seed tree, the refill of every node of the seed tree and the hold of the event descriptor at 18 and 3 regions, and the staging rule of fu_jet_csr. The readers' use of the banks, the stored words, the order of the seed tree as a whole, fu_jet_cluster, fu_jet_sums, the RAM macro path and the register reads, sticky bits and counters are checked in simulation only.
* The mutant draw has no per-unit minimum. fu_jet_store got its three rows from a later draw limited to that unit, and they are blunt faults of the bank map, the carry and the kept counts. The write bank chosen during a carry and the index of the carried count have no row. The store checker's carry and read-data assertions trust fu_jet_in's carry marker, so a spanning frame that is never marked is left to the bank checker.
* Verilator 5.052 samples ``$past``, ``$stable``, ``$changed``, ``$rose`` and ``$fell`` wrongly for a signal declared inside a generate block, and does the same for such a signal in a plain antecedent of ``|=>``. When several generate blocks of one instance declare a signal of that name, all of them read the past value of the first block, such as g_region[0], so the property fails or passes falsely in every other block. Hierarchical names are not the cause. Module-level signals, checker ports, module-level vectors indexed by the genvar, hierarchical names written out in the property, ``|->``, the consequent of ``|=>``, ``##`` sequences and registered copies compared with ``|->`` are sampled correctly. The bank checker of the jet engine compares registered copies for this reason. All 152 properties that use these operators were examined, in the bound checkers of the three blocks and in the SVA forms of the proofs that their testbenches bind. None uses the faulty form, so none was rewritten. The coverage modules and the unit testbenches use none of these operators. No lint enforces the rule on new properties.
* A frame whose header is on the ports in the first cycle after reset is always discarded, because ENABLE is clear after reset and the earliest write that sets it takes effect with the edge ending R + 2, which discards every frame whose header came in that cycle or before. jet_reset_mid_traffic therefore checks such a frame only for the flags it raises, and checks the first event after each reset with headers from the cycle after the ENABLE edge.
* Idle cluster lanes look up the cosine table with stale store data, which is never summed but counts towards the table's coverage. The arm of fu_jet_seed_node that a proof shows unreachable inside fu_jet_seed is excluded from coverage, and one assumption of that proof rests at 18 regions on the bank checker in simulation, because the bank proof runs at 2 and 3 regions.
* CI runs the suite at the full size and at REGIONS 6, KEPT 4 only. Outside CI the whole suite passed, with the skips that each size names, at REGIONS 13 with KEPT 7 and KEPT 3, 2 with KEPT 4, 24 with KEPT 8, 9 with KEPT 3, 20 with KEPT 7, 5 with KEPT 1, 23 with KEPT 2, 7 with KEPT 4, 4 with KEPT 6 and 3 with KEPT 8. Three recipes were made to adapt to the size for this, and some of those runs came before the last of those changes. Every test's scenario was generated at all 184 legal sizes without an error. At four legal sizes (REGIONS 13 with KEPT 7, 19 with KEPT 5 or 7, 20 with KEPT 7) one region can be read by two cluster lanes in different cycles. The suite passes at two of them, but no test aims at that case.
* jet_regs_header reads the LAST_EVENT flags field with bits 1, 4 and 7 set only, and its expected MET comes from a CORDIC in ``dv/jet/regs_header.c`` that meets only two entries of the cosine table. It reads STATUS only while no event is in flight.
* fu_jet_sums stores about 1,100 bits of jet arrays and CORDIC datapath without reset, each written in every event before it is read.
* ``make jet-gate`` runs the layout flow's synthesized netlist of the reduced build, before placement, as the correlator's run does, and leaves out the bound checkers. KEPT does not show in any port width of the netlist, so the run confirms it only through the CONFIG_ID read.

Reset of one block alone:

* Only the vertex finder's layout times the path from the reset synchronizer through a flop's clear to an output port. The correlator and the jet engine are laid out unit by unit, where each unit takes ``rst_n`` as a port with the SDC's input budget and its paths through a clear to its outputs are timed from that port. The synthesis timing of every block leaves the paths through the synchronizer output to the layout.
* The sign-off lines cover the paths that end at output ports. Paths through a clear or preset arc that end at a flop inside the block are not reported.
* The structural check of ``make elab`` reads the elaborated RTL, not a synthesized or routed netlist, and does not check that the synchronizer has two stages. It reads the correlator at the full size only.
* The port-edge monitors check the time step in which an output changes, not the order of changes within it. On the former synchronizer they failed every test with a reset in mid-traffic, but a test without one only when the synchronizer's random initial value was high, about half of them.
* The models take a pulse that one edge samples low as a certain reset, as the simulated synchronizer does. The datasheets promise a reset only when two edges sample ``rst_n`` low, because the first stage may resolve either way.
* No bench joins a correlator to the jet engine. The jet engine's ``region_tready`` at a reset is checked against the jet testbench's region drivers, whose hold mode acts like a correlator's output, and the correlator's side against its own testbench's sink.
* The gate-level reset check finds a control flop left without reset only when the flop holds its value through reset, as an enabled flop does. A control flop whose next value comes only from reset flops takes a known value from the clock that runs during reset, and the check cannot tell it from a reset flop. A jet engine output flop with its reset tied off in a copy of the netlist was caught in one cycle only, and its frame flop not at all, while the same fault on the correlator's and the vertex finder's tvalid flops failed every cycle. The reset bench drives idle links and one register read, so control state reached only under traffic is not started from X there.
* In the correlator, the write enable of the configuration table RAMs is not gated by reset, so an APB table write held through a reset writes its table at every edge in reset. The access completes after release with the same address and data, so nothing differs at the ports, but the RAM is written while the logic is in reset.
