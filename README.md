# Fusilier-PF

Fusilier-PF is a fixed-latency particle-flow and PUPPI pile-up correlator for one detector region of a trigger ASIC. It takes tracks, hadronic clusters, EM clusters, muons and a vertex word on five valid-only AXI4-Stream links, and emits up to 32 PUPPI-weighted candidates per event, sorted by pT, on one AXI4-Stream output. It accepts an event every 63 cycles at 425 MHz and emits each one 296 cycles after its last input word. The RTL is Verilog-2005 and the testbench is SystemVerilog run in Verilator.

## Block diagram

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

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, framing, word formats, arithmetic, registers, errors and reset |
| doc/microarchitecture.rst | Units, schedule, internal interfaces and stores |
| doc/design_review.rst | Review findings, fixes and the tests that cover them |
| sw/fu_regs.h | Register header for software |

## Running

The test command, as CI runs it, is

```
make check
```

It runs ``make lint elab test coverage formal mutants`` for the correlator and for the vertex finder side by side, each with half the cores.

It needs Verilator 5, Yosys with read_slang and eqy, SymbiYosys, slang, Python 3 with NumPy, and gcc on the path. The targets are listed below.

| Target | What it runs |
|---|---|
| lint | Verilator -Wall and slang on the full-size and the reduced build |
| elab | Yosys read_slang, checks for latches, loops, undriven and multiply driven nets |
| test | Model self-tests, unit testbenches, the top-level suite, the accuracy run and the throughput run |
| test-top | The top-level suite of dv/tests/tests.list against the bit-exact model |
| accuracy | PUPPI weights of the RTL against the NumPy float model on pile-up samples |
| throughput | 10,000 back-to-back events, every one compared with the model, latency measured |
| coverage | Line and branch coverage of the RTL over the suite, and the test plan's cover points |
| formal | SymbiYosys proofs at small sizes, listed in doc/formal.rst |
| mutants | The 30 deliberate one-line RTL bugs of dv/mutants/mutants.tsv, each run against its test |
| synth | Yosys synthesis for ASAP7 with RAM macros, and slow-corner timing with OpenSTA |
| pnr | The OpenROAD flow on the reduced build, then its routing, router DRC and two-corner slack checks (not run in CI) |
| gate | The layout netlist of the reduced build in one top-level test against the model, and its control outputs through reset from X in Icarus (not run in CI) |

## Features that work

* Barrel, endcap and forward modes, and header-only mode 3, switched per event at the full rate.
* Input framing with the header marker, range and span checks, phi wrap, overlap tagging, the pending-frame close rule and every input error of the error table.
* Linking with 20 dR² lanes in two passes, muon arbitration, saturating cluster sums, calibration by gain table, neutral truncation by rank, vertex association by eta band.
* PUPPI weights from 16 pair units with a reciprocal table, a 24-bit saturating sum, a log2 table and a per-mode logistic table indexed to the nearest step.
* Sorting and merge-truncate to 32 candidates, end-aligned output at a fixed latency, the SLACK drop rule and OUTPUT_STALL.
* APB registers with registered read data, two configuration banks, bank swap at an event boundary, busy tracking, sticky status, interrupt and counters, and a C register header.

## Measured results

Each figure below names the make target that measured it.

| Figure | Result | Target | Make target |
|---|---|---|---|
| Events checked bit-exact at one close every 63 cycles | 10,000 of 10,000 | 10,000 | throughput |
| Latency from last input word to last output word | 296 cycles on every event and mode | one value, at most 300 | throughput |
| PUPPI weights within 2/256 of the NumPy float model | 100.0% of 5,987 emitted neutrals in 600 pile-up events, no miss | at least 99% of neutrals | accuracy |
| Synthesized cells, flattened, macros excluded | 115,013 | under 120,000 | synth |
| Flip-flops, flattened | 12,838 | under 25,000 | synth |
| Cells with unit boundaries kept | 121,009 (fu_puppi 55,081, fu_link 19,894, fu_sort 18,307, fu_in 9,016, fu_csr 8,604) | not judged | synth |
| Worst setup slack at 425 MHz, slow corner, before layout | +387.6 ps | 0 or more | synth |
| RAM macros | 23 fakeregfile_128x64, 7 fakeregfile_64x64, 3 fakeregfile_32x46 | | synth |
| Cells of the reduced fu_top in the layout flow's synthesis, macros excluded | 99,746, of which 11,035 flip-flops, and 32 macros | not judged | pnr |
| Line and branch coverage of the RTL, exclusions with reasons | 100.0% of lines, 100.0% of branches, all 81 cover points hit | 90% | coverage |
| Formal proofs and covers | 14 of 14 pass: 8 proofs unbounded or by induction, 3 bounded (depths 28, 70 and 120), 3 cover runs | | formal |
| Mutants | 28 killed, 1 proved equivalent by eqy, 1 waived with its reason | every mutant killed or proved equivalent, at most two waived | mutants |

The full size is past the 40,000 cells that the layout flow takes in reasonable time and memory on the 24 GB machines used here. The reduced build of ``syn/orfs/config.mk`` (TRACKS 8, HADRONIC 6, EM 4, MUONS 2) still synthesizes to 99,778 cells with 32 macros in the layout flow, because the 16 PUPPI pair units, the 20 link lanes and the sorter do not shrink with the object counts, and PAIR_UNITS below 16 breaks the fixed schedule. ``make pnr`` therefore runs the layout flow's synthesis of the reduced fu_top, which gives the netlist for ``make gate``, and lays out the units one by one at full size from the same ``config.mk`` and SDC, with ``FU_PNR_UNIT`` naming the unit. A unit's ``rst_n`` is its synchronized reset and is timed like any other input. fu_puppi, with 55,081 cells alone, is past the limit and has no layout.

The cell total that is judged comes from the flattened synthesis, which optimizes across unit boundaries as the layout flow does. The run that keeps unit boundaries gives the per-unit split and the timing. Its timing uses an ideal clock and no wire load, and leaves out the unbuffered reset net.

The accuracy figure depends on the logistic table that software programs. The accuracy run uses a logistic of 38 index steps width at LOGISTIC_SHIFT 2. Its report also gives the integer model against the float model for other tables, from 98.7% at a width of 16 steps to 100% at widths of 28 to 50.

## Known issues

* No layout has completed. The units of ``PNR_UNITS`` are laid out one by one by ``make pnr``, and their routing, router DRC and two-corner slack are not shown yet. fu_puppi has no layout, and the paths between units are timed only by ``make synth``, before layout.
* ``make gate`` runs on the layout flow's synthesized netlist of the reduced fu_top, because fu_top has no layout at any size. Its result is not shown yet.
* The top-level suite runs at full size only. At the reduced size it runs in ``make gate``, on one test.
* The synthesis timing is before layout. With wires, clock tree and reset buffering the +387.6 ps slack will shrink. The worst path runs from the APB address through the write decode to apb_pslverr, which stays combinational because writes complete with no wait state.
* fu_puppi takes 55,081 cells with unit boundaries kept, above the plan's share of about 45,000. The total meets the target only in the flattened run.
* Formal proofs cover fu_out framing, order and drops, fu_csr bank rules, one fu_in frame tracker, the sorter block at small key widths, the cluster track sums of fu_esum_accumulate, the fu_link minimum tree and the muon arbitration at 4 tracks. The order and drop proofs are bounded at 70 and 120 cycles, so they see at most two events. There are no proofs of fu_pv or fu_puppi, nor of the filter in fu_esum that turns link results into updates.
* A logistic table steeper than about 20 index steps at LOGISTIC_SHIFT 2 misses the accuracy target in the model comparison (98.7% at 16 steps). Software should spread the steep part of the table over at least that many entries.
* The reduced build keeps the full schedule. Some limits stay fixed there (32 kept neutrals, 30 forward references, EM cluster numbers from 20), and PAIR_UNITS below 16 moves puppi_done earlier.
