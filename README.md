# Fusilier-PF

Fusilier-PF is a set of fixed-latency trigger blocks for a collider trigger ASIC, in Verilog-2005 RTL with SystemVerilog testbenches run in Verilator. Each block is a separate top level that builds and tests alone.

| Block | Top level | Status |
|---|---|---|
| Particle-flow and PUPPI correlator | fu_top | Release 1.0, except the layout check of ``make pnr``, which passes for fu_in, fu_esum, fu_pv and fu_out only (see the known issues) |
| Vertex finder | fu_vtx_top | Complete, with the misses of the known-issues list |

The correlator works on one detector region. It takes tracks, hadronic clusters, EM clusters, muons and a vertex word on five valid-only AXI4-Stream links, and emits up to 32 PUPPI-weighted candidates per event, sorted by pT, on one AXI4-Stream output. It accepts an event every 63 cycles at 425 MHz and emits each one 296 cycles after its last input word.

The vertex finder takes the tracks of the whole detector on 18 valid-only track links, fills a pT-weighted histogram of track z0, and reports the two strongest vertices of every event with their centroids. Each event's result leaves on three output links as a two-word frame in the layout of the correlator's vertex link, and each link carries its own mode field, so one vertex finder feeds correlators of different modes. It accepts an event every 63 cycles and emits each one 84 cycles after its last input word. It shares only the RAM and reset wrappers with the correlator.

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
| doc/design_review.rst | Review findings of both plans, fixes and the tests that cover them |
| sw/fu_regs.h, sw/fu_vtx_regs.h | Register headers for software |

## Running

The test command, as CI runs it, is

```
make check
```

It runs ``make lint elab test coverage formal mutants`` for the correlator and for the vertex finder side by side, each with half the cores. It needs Verilator 5, Yosys with read_slang and eqy, SymbiYosys with yices and bitwuzla, slang, Python 3 with NumPy, and gcc on the path. The targets are listed below. The combined targets (lint, elab, test, coverage, formal, mutants) run both blocks, and the vtx- targets run the vertex finder alone.

| Target | What it runs |
|---|---|
| lint | Verilator -Wall and slang on the correlator's full-size and reduced builds and on the vertex finder |
| elab | Yosys read_slang on both tops, checks for latches, loops, undriven and multiply driven nets |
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
| vtx-two-modes | Two output links in two modes feeding two correlators, each checked by its own model |
| vtx-accuracy | Vertex centroids of the RTL against the NumPy float model on pile-up samples |
| vtx-throughput | 10,000 generated vertex finder events at one close every 63 cycles in one stream from one reset, every one compared with the model, latency measured |
| synth, vtx-synth | Yosys synthesis for ASAP7 with RAM macros, and slow-corner timing with OpenSTA (not run in CI) |
| pnr | The reduced fu_top of ``syn/reduced.mk`` through the layout flow whole, with routing, router DRC and two-corner slack checks (not run in CI) |
| pnr-units | The correlator units one by one at full size through the layout flow with the same checks (not run in CI) |
| vtx-pnr | The vertex finder's reduced build through the layout flow with the same checks (not run in CI) |
| gate | The project's sequential cell models against the platform's, then the routed netlist of ``make pnr`` in one top-level test at the reduced size against the model, and its control outputs through reset from X in Icarus (not run in CI) |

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

## Measured results

Each figure below names the make target that measured it.

Correlator:

| Figure | Result | Target | Make target |
|---|---|---|---|
| Events checked bit-exact at one close every 63 cycles | 10,000 of 10,000 | 10,000 | throughput |
| Latency from last input word to last output word | 296 cycles on every event and mode | one value, at most 300 | throughput |
| PUPPI weights within 2/256 of the NumPy float model | 100.0% of 5,987 emitted neutrals in 600 pile-up events, no miss | at least 99% of neutrals | accuracy |
| Synthesized cells, flattened, macros excluded | 115,161 | under 120,000 | synth |
| Flip-flops, flattened | 12,836 | under 25,000 | synth |
| Cells with unit boundaries kept | 121,064 (fu_puppi 54,962, fu_link 19,134, fu_sort 18,937, fu_in 8,989, fu_csr 8,958, fu_esum 6,078, fu_pv 2,092, fu_out 1,887) | not judged | synth |
| Worst setup slack at 425 MHz, slow corner, before layout | +670.2 ps, from apb_paddr into a fu_csr flip-flop | 0 or more | synth |
| RAM macros | 23 fakeregfile_128x64, 7 fakeregfile_64x64, 3 fakeregfile_32x46 | | synth |
| Cells of the reduced fu_top in the layout flow's synthesis, macros excluded | 99,746, of which 11,035 flip-flops, and 32 macros | not judged | pnr |
| Layouts of single units at full size, cells after layout | fu_in 12,728 cells and 3 macros, fu_esum 8,752 and 4, fu_pv 3,368 and 2, fu_out 2,834 and 1, each with every signal net routed (13,551, 9,441, 4,430 and 3,881 nets) and 0 router DRC violations | every net routed, no violation | pnr |
| Slack of those layouts at 425 MHz, slow (WC) and fast (BC) corners | fu_in setup +799.1 ps WC and +1,300.4 ps BC, hold +52.6 ps WC and +13.5 ps BC. fu_out setup +865.5 ps WC and +1,039.1 ps BC, hold +21.6 ps WC and +15.0 ps BC. fu_pv setup +1,133.6 ps WC and +1,400.0 ps BC, hold +11.2 ps WC and +1.9 ps BC. fu_esum setup +679.8 ps WC and +1,290.6 ps BC, hold +41.8 ps WC and +15.5 ps BC | 0 or more | pnr |
| Top-level tests at the reduced size, bit-exact with the model | 63 of 63 | every test | test-reduced |
| Sequential cell models of the gate run against the platform's models in Icarus | equal in all 1,919,847 known values of 40,000 samples | every value equal | gate |
| Synthesized netlist of the reduced fu_top (layout flow's synthesis) in back_to_back_full, Verilator | 48 of 48 events bit-exact with the model | one top-level test passes | gate |
| The same netlist from X through reset in Icarus, platform cell models | every control output known in all 208 cycles from reset, a CONFIG_ID read right, and the check fails with each of the 5 outputs forced to X | every control output known | gate |
| Line and branch coverage of the RTL, exclusions with reasons | 100.0% of 1,900 lines, 100.0% of 996 branch arms, all 81 cover points hit | 90% | coverage |
| Formal proofs and covers | 19 of 19 pass: 13 proofs unbounded or by induction, 2 bounded (depths 28 and 120), 4 cover runs | | formal |
| Mutants | 28 killed, 1 proved equivalent by eqy (m22), 1 waived with its reason (m16), 0 not run | every mutant killed or proved equivalent, at most two waived | mutants |

Vertex finder:

| Figure | Result | Target | Make target |
|---|---|---|---|
| Events checked bit-exact at one close every 63 cycles | 10,000 of 10,000 in one stream from one reset, with 39 configuration commits in the stream | 10,000 | vtx-throughput |
| Latency from last input word to last output word | 84 cycles on every event | one value, at most 100 | vtx-throughput |
| Centroids within 1 z0 LSB of the NumPy float model | 100% of 640 vertices in 320 pile-up events, largest difference 0.507 LSB, no miss | at least 99% of vertices | vtx-accuracy |
| Two output links in barrel and endcap mode feeding two correlators | 12 of 12 events in each correlator equal to its model, each header in its own mode, no flag | | vtx-two-modes |
| Synthesized cells, flattened, macros excluded | 61,520 | under 45,000 | vtx-synth |
| Flip-flops, flattened | 7,923 | under 10,000 | vtx-synth |
| Cells with unit boundaries kept | 68,989 (18 x fu_vtx_hist 37,089, fu_vtx_in 11,661, fu_vtx_peak 8,052, fu_vtx_merge 6,184, fu_vtx_centroid 3,894) | not judged | vtx-synth |
| Worst setup slack at 425 MHz, slow corner, before layout | +384.1 ps | 0 or more | vtx-synth |
| RAM macros | 36 fakeregfile_64x64 | | vtx-synth |
| Layout of the reduced build (4 of 18 track links), 27,209 cells after layout and 8 macros | all 26,229 signal nets routed, 0 router DRC violations | every net routed, no violation | vtx-pnr |
| Slack of that layout at 425 MHz, slow (WC) and fast (BC) corners | setup +495.0 ps WC and +881.5 ps BC, hold +50.0 ps WC and +7.5 ps BC | 0 or more | vtx-pnr |
| Line and branch coverage of the RTL, exclusions with reasons | 100.0% of 811 lines, 100.0% of 446 branch arms, all 53 cover points hit | 90% | vtx-coverage |
| Formal proofs and covers | 5 of 5 pass: read-modify-write forwarding by induction, bank ownership unbounded at 2 and 5 links, 2 cover runs | | vtx-formal |
| Mutants | 29 killed, 1 waived with its reason (v20), 0 not run | every mutant killed or proved equivalent, at most two waived | vtx-mutants |

``make check`` took 1,978 s on 8 cores in the run before landing (``.ci/run`` on a clean clone, exit 0), with a unit layout running beside it. In that run the vertex finder's mutants took 668 s with 4 jobs, the vertex finder's proofs 61 s and the correlator's 162 s of wall time with up to 4 proofs at a time. The correlator's part now includes the reduced-size suite.

The correlator's full size is past the 40,000 cells that the layout flow takes in reasonable time and memory on the 24 GB machines used here. The reduced build of ``syn/orfs/config.mk`` (TRACKS 8, HADRONIC 6, EM 4, MUONS 2) still synthesizes to 99,778 cells with 32 macros in the layout flow, because the 16 PUPPI pair units, the 20 link lanes and the sorter do not shrink with the object counts, and PAIR_UNITS below 16 breaks the fixed schedule. ``make pnr`` therefore runs the layout flow's synthesis of the reduced fu_top, which gives the netlist for ``make gate``, and lays out the units one by one at full size from the same ``config.mk`` and SDC (``syn/fu_constraints.sdc``, shared with the vertex finder), with ``FU_PNR_UNIT`` naming the unit. Hold is repaired to a margin of 20 ps (HOLD_SLACK_MARGIN), because without it the routed fu_out ended at -0.03 ps of hold slack at the slow corner. A unit's ``rst_n`` is its synchronized reset and is timed like any other input. fu_puppi, with 54,962 cells alone, is past the limit and has no layout. The vertex finder is past 40,000 cells too, so ``syn/orfs/vtx_config.mk`` lays out a build with 4 of the 18 track links and every other size unchanged.

The cell totals that are judged come from the flattened synthesis, which optimizes across unit boundaries as the layout flow does. The run that keeps unit boundaries gives the per-unit split and the timing. Its timing uses an ideal clock and no wire load, and leaves out the unbuffered reset net.

The correlator's accuracy figure depends on the logistic table that software programs. The accuracy run uses a logistic of 38 index steps width at LOGISTIC_SHIFT 2. Its report also gives the integer model against the float model for other tables, from 98.7% at a width of 16 steps to 100% at widths of 28 to 50.

## Known issues

Correlator:

* The layout misses its criteria after two attempts. The first ran the reduced fu_top of ``syn/orfs/config.mk`` and was stopped at macro placement, because its 99,390 cells are past what routes in the time and memory here. The second lays out the units one by one at full size. fu_in, fu_esum, fu_pv and fu_out pass every criterion (see the results), all but fu_pv with the hold margin of 20 ps. fu_csr passed before its APB response moved to flip-flops (15,324 nets routed, 0 DRC, setup +298.6 ps WC and +763.8 ps BC, hold +58.1 ps WC and +38.5 ps BC), and its layout with the current RTL is not finished. fu_link was stopped in detailed routing to free the machine for the last CI run, and fu_sort was not run, so their routing, router DRC and two-corner slack are not shown. fu_puppi has no layout, and the paths between units are timed only by ``make synth``, before layout. ``make pnr`` has not been run to its end in one invocation.
* ``make gate`` simulates the netlist in Verilator with the project's models of the sequential cells, ``dv/gate/fu_gate_cells.v``. With the platform's models the netlist fails from its first event, because the platform's table primitive of the asynchronous set and reset flip-flop gives wrong values in Verilator when one flip-flop feeds another. The project's models are checked against the platform's in Icarus on chains of every cell, not on the netlist itself. The netlist is the layout flow's synthesis of the reduced fu_top, not a routed netlist, because fu_top has no layout, and the Verilator run takes about 45 minutes, most of it the C++ build.
* The synthesis timing is before layout. With wires, clock tree and reset buffering the +670.2 ps slack will shrink. The worst path runs from apb_paddr through the address decode into a fu_csr flip-flop. Every APB output leaves a flip-flop, so no path runs from an APB input to an APB output.
* fu_puppi takes 54,962 cells with unit boundaries kept, above the plan's share of about 45,000. The total meets the target only in the flattened run.
* Formal proofs cover fu_out framing, order, drops and candidate words, fu_csr bank rules, one fu_in frame tracker, the sorter block at small key widths, the fu_esum track sums and the filter that feeds them, the vertex choice and primary test of fu_pv, the fu_link minimum tree and the muon arbitration at 4 tracks. The order proof is unbounded, with candidate words at 2 candidates and without them at 32. The drop proof fu_out_drop stays bounded at 120 cycles, and the unbounded order harness has no cover run of its own. There is no proof of fu_puppi. The esum filter and accumulate proofs are joined by argument, each proving the other's assumptions, not in one run.
* A logistic table steeper than about 20 index steps at LOGISTIC_SHIFT 2 misses the accuracy target in the model comparison (98.7% at 16 steps). Software should spread the steep part of the table over at least that many entries.
* At the reduced size an event holds at most 10 clusters and 18 candidates, so ``make test-reduced`` never reaches neutral truncation, candidate truncation or the forward reference limit, and the throughput, accuracy and coverage runs are at full size only. The reduced sizes are written twice, in the Makefile's REDUCED and in ``syn/orfs/config.mk``, which ``make gate`` reads, and nothing checks that they agree.
* The reduced build keeps the full schedule. Some limits stay fixed there (32 kept neutrals, 30 forward references, EM cluster numbers from 20), and PAIR_UNITS below 16 moves puppi_done earlier.

Vertex finder:

* The cell target is missed after two attempts. The first synthesis gave 70,918 cells and 10,119 flip-flops flattened. The second, with the RAM wrapper's read-data hold left out of the histogram banks (READ_HOLD 0), gives 61,283 cells and 7,923 flip-flops, against 45,000 and 10,000, and 61,520 cells after the APB responses moved to flip-flops. The 18 partial histograms take 37,089 cells, about 2,060 each for the read-modify-write datapath, forwarding, touched bits and bank multiplexers of one link, and fu_vtx_in takes 11,661 with its 18 input pipelines and frame trackers. Meeting the target needs a smaller histogram datapath per link or fewer read-modify-write paths, which is a change of the architecture.
* The layout passes at the reduced size of 4 track links only, and the full size has no layout. It was run on the RTL before the APB responses of fu_vtx_csr moved to flip-flops, a change of that unit alone that the layout has not seen. It took 10,237 s with 4 threads and 9.2 GB at most, 7,061 s of it in detailed routing, and it ran without the 20 ps hold margin that ``syn/orfs/vtx_config.mk`` now sets.
* The throughput stream has no input errors, discarded events, second reset, register reads or ENABLE changes. Those run only in the shorter top-level tests. Its event drawing repeats the steps of the accuracy run's generator in array form, so a change of one must be made in the other.
* The accuracy target is loose for this arithmetic. The largest difference from the float model is 0.507 LSB, so the 1 LSB target only catches gross faults, and exactness rests on the bit-exact checks of the suite, the accuracy run and the throughput run.
* Line coverage counts only statements, and most of the RTL is continuous assignments, which Verilator does not count, so the 100% says less than it seems. Coverage excludes nine default arms of the generated reciprocal table, with their reasons in dv/vtx/coverage/exclusions.txt. The constant phase function of ``rtl/include/fu_vtx_phase.vh`` runs only at elaboration and is not counted, like every include file.
* Mutant v20 (the reset value of the merge read bank) is waived, argued from the RTL and not proved, because an eqy partition starts from any register state.
* Mutant v33 (the reset value of the histogram's forwarding flag) is waived, argued from the RTL and not proved. Mutant v34 (the last window position 256 - W computed as W - 256) survives and is neither proved nor waived, because the table already has two waivers, so ``make vtx-mutants`` exits non-zero. It changes a result only with a nonzero bin 256 to 259 or a WINDOW above 4, which the design never has, as argued in dv/vtx/mutants/README.rst. Both rows were drawn after the last full run of the table and were run on their own.
* Formal proofs cover the read-modify-write forwarding of one fu_vtx_hist and the bank ownership of fu_vtx_in, two or five fu_vtx_hist and fu_vtx_merge. The merge adder trees, the peak search, the centroid, the output framing and the staging and commit rules of fu_vtx_csr are checked in simulation only. The RAM macro path is proved only through the flop build of the wrapper.
