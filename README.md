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
make lint elab test
```

It needs Verilator 5, Yosys with read_slang, slang, Python 3 with NumPy, and gcc on the path. The targets are listed below.

| Target | What it runs |
|---|---|
| lint | Verilator -Wall and slang on the full-size and the reduced build |
| elab | Yosys read_slang, checks for latches, loops, undriven and multiply driven nets |
| test | Model self-tests, unit testbenches, the top-level suite, the accuracy run and the throughput run |
| test-top | The top-level suite of dv/tests/tests.list against the bit-exact model |
| accuracy | PUPPI weights of the RTL against the NumPy float model on pile-up samples |
| throughput | 10,000 back-to-back events, every one compared with the model, latency measured |
| synth | Yosys synthesis for ASAP7 with RAM macros, and slow-corner timing with OpenSTA |
| pnr | The OpenROAD flow on the reduced build (not run in CI) |

## Features that work

* Barrel, endcap and forward modes, and header-only mode 3, switched per event at the full rate.
* Input framing with the header marker, range and span checks, phi wrap, overlap tagging, the pending-frame close rule and every input error of the error table.
* Linking with 20 dR² lanes in two passes, muon arbitration, saturating cluster sums, calibration by gain table, neutral truncation by rank, vertex association by eta band.
* PUPPI weights from 16 pair units with a reciprocal table, a 24-bit saturating sum, a log2 table and a per-mode logistic table.
* Sorting and merge-truncate to 32 candidates, end-aligned output at a fixed latency, the SLACK drop rule and OUTPUT_STALL.
* APB registers with two configuration banks, bank swap at an event boundary, busy tracking, sticky status, interrupt and counters.

## Measured results

| Figure | Result | Target | Make target |
|---|---|---|---|
| Events checked bit-exact in the throughput run | 10,000 of 10,000, closes 63 cycles apart | 10,000 at one per 63 cycles | throughput |
| Latency from last input word to last output word | 296 cycles on every event, every mode | one value, at most 300 | throughput |
| PUPPI weights within 2/256 of the float model | see below | at least 99% | accuracy |
| Synthesized cells, macros excluded | see below | under 120,000 | synth |
| Flip-flops | see below | under 25,000 | synth |

## Known issues

To be filled.
