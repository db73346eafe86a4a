===================================
Fusilier-PF vertex finder test plan
===================================

.. sectnum::

Verification design
===================

Every top-level test drives ``fu_vtx_top`` from the SystemVerilog testbench in ``dv/vtx/tb``. Link drivers play the words of the track links, 18 unless the run sets TRACK_LINKS (``VTX_TRACK_LINKS`` of ``dv/vtx/run_test.sh``), an APB host runs the test's register transfers and resets, and a logger writes every input word, APB transfer, reset edge, output word and irq change. The scenario of a test is written by ``dv/vtx/gen_vtx_cases.py`` from its definition in ``dv/tests/cases/vtx`` and the recipe that the definition names, so a test is fixed by its recipe and seed.

A clock cycle of the testbench lasts eight time steps. A reset of a scenario holds ``rst_n`` low at a given number of rising edges, and it falls and rises at a given step of a cycle, the falling clock edge unless the scenario names another. No edge of ``rst_n`` shares a time step with a rising edge of ``clk``, so every edge of ``rst_n`` is first sampled at a known rising edge.

The checker ``dv/vtx/model/fu_vtx_check.py`` replays the log through the bit-exact model ``dv/vtx/model/fu_vtx_model.py``, which is written from the interface datasheet. It compares every output word in its cycle, every APB read and error response and the irq level with the model. The model passes ``rst_n`` as sampled at each rising edge through two stages, so a reset first sampled at edge A shows at the outputs from cycle A + 2, and the logic works again from edge R + 2 when ``rst_n`` is first sampled high at edge R. An APB transfer must complete in cycle c + 1, where c is the first cycle from its first access cycle on in which the logic is out of reset and stays out of reset in cycle c + 1. A transfer under way at a reset therefore completes normally when that falls in cycle A + 1 or earlier, and otherwise in cycle R + 3. A test passes when every comparison matches and the number of emitted and discarded events is the one that the test expects.

Bound SystemVerilog checkers in ``dv/vtx/checkers`` carry the assertions of every unit and run in every test of the RTL, so an assertion failure fails the test. The gate-level run leaves them out (section 3.7). The testbench stops a test that runs 2,000 cycles past its planned end.

Power-on
--------

At power-on every flop holds the simulator's random initial value until the first reset has passed both synchronizer stages, which it does with edge A + 1, where A is the first edge that samples ``rst_n`` low. The testbench drops ``rst_n`` before the first edge, so A is edge 0. The datasheet defines the outputs from cycle A + 2, and every check starts at that edge. The testbench turns all assertions off at time 0 and on again after edge A + 1 (``$assertoff`` and ``$asserton``). The logger writes no APB response, output word or irq level before cycle A + 2, and the model check compares from that cycle on. The throughput and accuracy runs use the same testbench and checker. The unit test of ``fu_vtx_hist`` (``dv/vtx/unit/fu_vtx_hist_tb.sv``) drives the unit's own reset, which resets its flops at the first rising edge, and its assertions run from the edge after it.

Port-edge monitor
-----------------

The bound checker ``dv/vtx/checkers/fu_vtx_port_checker.sv`` watches every output port of ``fu_vtx_top``, which are ``vertex_tdata``, ``vertex_tvalid``, ``vertex_tlast``, ``apb_prdata``, ``apb_pready``, ``apb_pslverr`` and ``irq``. A neighbour on the same clock samples these ports only at rising edges of ``clk``, so a change at any other time reaches it untimed. A port that changes outside the time step of a rising edge stops the test with ``$error``, which names the port, the time and its distance from the last rising edge. The monitor runs in every test that builds the checkers, from time 0 on and through every reset, and ``$assertoff`` does not reach it. Only the settling of initial values at time 0 is let through.

Suites
======

The suites of this plan run from the Makefile targets below.

============== ======================================= ========================================================
Target         Script                                  Content
============== ======================================= ========================================================
vtx-test-top   ``dv/vtx/run_suite.sh``                 Every test of ``dv/vtx/tests.list``
vtx-throughput ``dv/vtx/throughput/run_throughput.sh`` 10,000 events in one back-to-back stream (section 4)
vtx-two-modes  ``dv/vtx/run_two_modes.sh``             The vertex finder feeding two correlators (section 5)
vtx-coverage   ``dv/coverage/run_coverage.sh vtx``     Line, branch and cover point coverage of the same tests
vtx-mutants    ``dv/vtx/mutants/run_vtx_mutants.sh``   The mutant table of ``dv/vtx/mutants``
vtx-gate       ``dv/gate/run_vtx_gate.sh``             The layout flow's netlist in one test and from X (section 3.7)
============== ======================================= ========================================================

Top-level tests
===============

Occupancy and rate
------------------

The tests below run events that keep the input contract.

.. list-table:: Occupancy and rate tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - vtx_back_to_back_full
     - 24 events with 48 tracks on every link, closing every 63 cycles, with register reads in flight.
   * - vtx_empty_events
     - Empty frames on every link, mixed occupancy, and events whose tracks all fail the quality cut.
   * - vtx_random_mix_1 to 3
     - 80 to 120 events of random occupancy and spacing with input errors, discarded closes and commits.

Histogram
---------

The tests below reach the read-modify-write hazards and the saturation of the partial histograms.

.. list-table:: Histogram tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - vtx_saturation
     - One link far above a partial bin, every link full in one bin, a bin at exactly 4,095 and at 4,096.
   * - vtx_same_word
     - Tracks of one link hitting one histogram word or one bin in consecutive cycles.
   * - vtx_review_last_word_edges
     - The last words of every event in histogram words 0 and 51 on every link.

Vertex search and centroid
--------------------------

The tests below cover the window sums, the peak test, the ranking of the top two and the centroid.

.. list-table:: Vertex search tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - vtx_peak_edges
     - Peaks at bins 0 and 255 and across word boundaries, at WINDOW 1 to 4 with commits between.
   * - vtx_window1 to 4
     - Vertex search at one WINDOW value each, on directed and random events.
   * - vtx_equal_peaks, vtx_equal_peaks_w3
     - Equal peaks, three equal peaks, plateaus and equal peaks at both edges, at WINDOW 1 and 3.
   * - vtx_vertex_count
     - Events with two, one and no vertex around VERTEX_MIN_SUM.
   * - vtx_review_window1_split
     - WINDOW 1 with a vertex over two neighbouring bins and a second vertex elsewhere.
   * - vtx_reciprocal_sweep
     - Vertex sums that select every one of the 256 reciprocal entries, at exponents 8 to 11, and sums below 256.

Framing and input errors
------------------------

The tests below break the input contract.

.. list-table:: Framing and input error tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - vtx_error_reserved, vtx_error_minus512
     - Track words with reserved bits set, or with eta, phi or z0 of -512.
   * - vtx_error_range_tlast
     - Out-of-range words that carry ``tlast``.
   * - vtx_error_capacity
     - Frames over LINK_TRACKS kept words, with an out-of-range word among them.
   * - vtx_error_outside
     - Object words before a header and after ``tlast``.
   * - vtx_error_replaced, vtx_error_lost_tlast
     - Pending frames replaced by a new header, and open frames ended by one.
   * - vtx_replaced_mid_event
     - Frames replaced and lost in mid-event, while other links of the event are filling.
   * - vtx_older_id, vtx_older_id_tree, vtx_older_id_survivors
     - Pending frames of older event IDs, IDs spread over more than half the ID space, and survivors of the newest-ID tree that close the event.
   * - vtx_discard_spacing, vtx_close_spacing_exact
     - Closes discarded for spacing, and closes 62, 63 and 64 cycles after the last accepted close.

Configuration, enable and commit
--------------------------------

The tests below cover the staging and active copies and the ENABLE rules.

.. list-table:: Configuration tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - vtx_commit_edges
     - COMMIT writes taking effect in each cycle from C - 1 to C + 3.
   * - vtx_commit_absorbed
     - A second COMMIT write, and a staging write, taking effect with the accept edge or the idle edge at which a pending commit applies, and in the cycles next to it.
   * - vtx_review_commit_fields
     - A COMMIT pending while an event closes, for each configuration field, with tracks in the cycles right after the close.
   * - vtx_idle_commit
     - Commits while idle, while disabled with an event in flight, and at event boundaries.
   * - vtx_enable_edges
     - ENABLE cleared around closes and set while frames are open.
   * - vtx_enable_set_edge
     - Words on the ports in the cycle E of an ENABLE-setting write and next to it (a header on an open and on a pending frame, an out-of-range word, a word past capacity), and older-ID discards due at the edges ending E, E + 1 and E + 2.

Registers and reset
-------------------

The tests below cover the register map, the sticky bits and reset.

.. list-table:: Register and reset tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - vtx_registers
     - Reset values, strobes, read-only and unmapped addresses, WINDOW values and PSLVERR of every register.
   * - vtx_status_edges
     - STATUS and counters read in each cycle around the accept and output edges, and IDLE after ENABLE is cleared.
   * - vtx_sticky_irq
     - Each sticky bit set and cleared, interrupt masks, and a set and a clear with one edge.
   * - vtx_last_registers
     - LAST_EVENT, LAST_VERTEX, LAST_SUM0 and LAST_SUM1 read in the cycles around their update edge, after events with two vertices and with one.
   * - vtx_regs_header
     - The transfers of the software register header's program, checked against the register map.
   * - vtx_reset_mid_traffic
     - Resets first sampled at A = C - 30, C + 1, C + 2, C + 40 and C + 81 to C + 84 of an event, so that the close is taken and lost, the accept edge runs and the event is lost, no word of the frame leaves, the header leaves alone, and the frame leaves whole. Frames that started in reset.
   * - vtx_reset_alone
     - Eight resets of the block alone while the track links and the APB host run on, with ``rst_n`` falling at every step of a cycle from 1 to 7 and rising at steps 1 to 7. They fall in a cycle with the vertex word (``tvalid`` and ``tlast`` high) on the output links, in one with the header word, in the cycle before the header, while frames fill and while events are in flight, and in the setup, first access and completion cycles of an APB transfer. Two of them are sampled low at a single edge, one of which falls at step 7 and rises at step 1 of the next cycle. ``irq`` is high at every reset and frames of the next event run through it. The outputs follow the model, and the port-edge monitor runs throughout.
   * - vtx_apb_first_cycle_after_reset
     - APB transfers whose access cycle is one of the first cycles after a reset.

Gate-level run
--------------

``make vtx-gate`` runs ``dv/gate/run_vtx_gate.sh`` outside CI, after ``make vtx-pnr-synth`` has written the layout flow's synthesized netlist of the whole reduced fu_vtx_top. That is the build that ``make vtx-pnr`` lays out, at the sizes of the ``FU_VTX_PNR_PARAMS`` line of ``syn/orfs/vtx_config.mk``. The run reads its sizes from that line, so no other file spells them. The layout routes the same build whole, but the run takes the synthesized netlist that the requirements' release check names, before placement, so it has no buffers, hold cells or clock tree of a layout. ``make gate`` runs it beside the gate-level runs of the other two blocks.

The netlist's fu_vtx_top has no parameters. The testbench of ``dv/vtx/tb`` therefore takes TRACK_LINKS as a define, and its parameter overrides are dropped. A port width that differs is only a warning in Verilator and Icarus, so the run reads the widths of ``track_tvalid``, ``vertex_tvalid`` and ``apb_paddr`` from the netlist and fails when they do not match the sizes and the register map. The bound checkers of ``dv/vtx/checkers``, the port-edge monitor among them, and the SVA forms of the proofs bind to RTL modules, so the gate build leaves them out. The test is checked by the model alone.

The Verilator run takes ``dv/gate/fu_gate_cells.v`` in place of the platform's sequential cell models, for the reason that ``doc/test_plan.rst`` gives in its gate-level run. The run first compares those models with the platform's in Icarus, as the correlator's run does.

The table below lists the checks and what each must show.

.. list-table:: Gate-level checks
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Pass condition
   * - Cell models
     - Both traces complete, every known value equal, at least 47 of 48 outputs known in each sample
   * - Top-level test
     - vtx_back_to_back_full in Verilator with the netlist and the RAM macro models, its scenario generated for the sizes of the reduced build. ``dv/vtx/model/fu_vtx_check.py`` compares the log with the model, with the numbers of emitted and discarded events that the test expects. A test that cannot apply at those sizes fails the run.
   * - Reset from X
     - In Icarus with the platform's models and ``rst_n`` low from time 0, every bit of ``vertex_tvalid`` and ``vertex_tlast``, ``apb_pready``, ``apb_pslverr`` and ``irq`` known at every falling edge from the one after the second rising edge on, a CONFIG_ID read that returns the value of the build's sizes, and the check failing with each of them forced to X

The reset bench ``dv/gate/fu_vtx_gate_reset_tb.v`` holds every track link idle and takes its clock, ``rst_n`` and APB read from ``dv/gate/fu_gate_reset_host.v``. It holds ``rst_n`` low for eight cycles and checks 200 cycles after the release, with the CONFIG_ID read among them. The expected CONFIG_ID is built from the sizes at the field positions of the datasheet's register table. The data outputs are checked only through that read. The bench then runs once for each control output with that output forced to X, and each of these runs must fail on the unknown output. The netlist drives the three links' valid bits from one flop and their last bits from another, so the bench forces a copy of each bit, and a forced bit changes no other.

A missing tool, cell model, macro model or netlist fails the run. So do a sizes line that is missing or holds an item other than a size and its count, and a build that fails. The test fails the run when it cannot apply at the sizes, differs from the model or leaves a report line unparsed. The reset check fails it when the plain run does not print its pass line, or when a forced run does not name its output, does not see it unknown or does not fail.

Throughput run
==============

Stream
------

``make vtx-throughput`` (``dv/vtx/throughput/run_throughput.sh``) runs 10,000 generated events back to back as one simulation from one reset. The last input word of every event is on the ports exactly 63 cycles after that of the event before, which is the smallest spacing that the input contract of the datasheet allows, so every close follows an accepted close and never a reset. The number of events, the number of segments and the base seed are read from ``dv/tests/cases/vtx/vtx_throughput_plan.txt``.

The events have the hard scatter, Poisson pile-up vertices, fake tracks and track resolution of ``dv/vtx/accuracy/vtx_generator.py``. ``dv/vtx/throughput/vtx_throughput.py`` draws each quantity of an event as one array, trims the event to the capacity of the links and spreads it over the 18 track links. The words of an event are placed at random cycles within its own 63 cycles, and one link ends the event in the last of them. Event IDs count up by one from a seeded start.

Segments and commits
--------------------

The stream is cut into 40 segments of 250 events, and segment i has its own generator seed and configuration. The settings of segment i are given below.

================ ========================================
Setting          Segment i
================ ========================================
Generator seed   Base seed + i
Pile-up mean     60, 140 and 200 vertices in turn
WINDOW           1 + (i mod 4)
QUALITY_MIN      i mod 3
PT_MIN           0 for even i, 4 for odd i
PT_CAP           0xFFFF for even i, 400 for odd i
VERTEX_MIN_SUM   1 + 4 x (i mod 5)
OUTPUT_MODE      i mod 64
================ ========================================

Segment 0 is written to the staging registers and committed while ENABLE is clear, with IRQ_ENABLE set to 0x3F, and ENABLE is then set. For every later segment the five staging registers are written, and then a CONTROL write of ENABLE and COMMIT, while the last event but one of the previous segment is in flight. The COMMIT write completes 0, 1, 2, 31, 60, 61 or 62 cycles after the accept edge of that event, in turn from segment 1 on. The commit therefore applies at the accept edge of the last event of the previous segment, and the new configuration takes effect from the first event of the segment. Offsets 0 and 62 are the first and last cycles at which a COMMIT write does so.

Checks
------

The simulator writes its log while ``fu_vtx_check.py`` reads it from standard input, so the bit-exact model replays the whole stream once from reset, beside the simulation. The log is not checked in slices, because the model state at a cut (the active and staging copies, the last accepted close, the events in flight and the sticky bits) exists only after a replay from reset. Every output word, every APB response and the irq level in every cycle are compared with the model, and the model must emit all 10,000 events and discard no close.

The run script then reads the output words from the log. The latency of an event is the cycle of its vertex word with ``tlast``, which must be the same on all three output links, less its C. The mode fields of every event's headers must equal the OUTPUT_MODE of its own segment. That comparison does not use the model. It shows that each commit took effect at the first event of its segment, so the stream switches configuration where this plan says.

The run passes when all the conditions below hold.

* At least 10,000 events are planned, and every one of them passes the bit-exact check.
* The latency of every event is measured, takes one value, and that value is at most 100 cycles.
* Every event carries the OUTPUT_MODE of its segment.
* The simulation ends normally within its wall-clock bound (3,600 s, set by VTX_TIMEOUT), and no report section is missing.

The report ``build/vtx_throughput/report.txt`` gives one line per segment, the totals and the run time of each step. The stream holds no input error, discarded close, reset after the first, APB read or ENABLE change. Those are run by the top-level tests of section 3, in shorter scenarios.

Run time
--------

The testbench is built with the same sources and options as the suite's, except that its C++ is compiled at -O2 instead of Verilator's -Os, which halves the simulation time, and with VTX_JOBS compile jobs. It builds while the 40 segments are generated in parallel, one job fewer at a time. The simulation and the model check each take one core, so the time after the build does not fall with more jobs.

``dv/vtx/throughput/run_throughput.sh`` with ``VTX_JOBS=2``, which is what ``make vtx-throughput JOBS=2`` runs, took 221 s in its last run, on a machine of 8 cores that other builds and a layout shared. The build and the generation took 105 s, the simulation with the model check beside it 115 s, and the latency measurement 1 s.

Two-mode run
============

Bench
-----

``make vtx-two-modes`` (``dv/vtx/run_two_modes.sh``) builds ``fu_vtx_top`` and two instances of ``fu_top`` in the testbench ``dv/vtx/two_modes/fu_vtx_two_modes_tb.sv``, with every bound checker of both blocks. Output link 0 drives the vertex link of correlator A and output link 1 that of correlator B, wire for wire. OUTPUT_MODE sets link 0 to barrel and link 1 to endcap mode. Both correlators get the same object frames, which end before the vertex frame of their event, and their ``out_tready`` is held high. The three blocks run on one clock, and each writes its own log in the format of its model's checker. ``dv/vtx/two_modes/vtx_two_modes.py`` writes the scenario of each case from its case file in ``dv/tests/cases/vtx`` and runs the checks that follow the simulation. The testbench is built once and runs the two cases below.

.. list-table:: Two-mode cases
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Content
   * - vtx_review_two_modes
     - 12 events after one reset of all three blocks.
   * - vtx_two_modes_vertex_reset
     - 16 events in four segments. The vertex finder alone is reset at the end of each of the first three segments, while both correlators run on with their own ``rst_n``.

The correlators leave the power-on reset together with the vertex finder and keep ``rst_n`` high from then on. Every flop is unknown until edge A + 1 of the power-on reset, where edge A = 0 is the first that samples ``rst_n`` low. The testbench therefore turns all assertions off at time 0 and on again at the falling edge after edge A + 1. The loggers write no output before cycle A + 2, and the link checks of section 5.3 start at the same point.

Resets of the vertex finder alone
---------------------------------

Each segment of vtx_two_modes_vertex_reset programs the vertex finder, enables it and sends four events whose last input words are 80 cycles apart. The reset of a segment hits the vertex frame of its third event, whose header word leaves in cycle C + 83 and vertex word in cycle C + 84. ``rst_n`` of the vertex finder is low at six edges from edge A. It falls and rises at one time step of its cycle, away from both clock edges. The fourth event has closed by edge A and is lost in flight, but both correlators still get its object frames, so its pending frames are replaced by those of the next event. After release the vertex finder is programmed again and the next segment starts.

The three resets are listed below. A cycle has eight time steps, and the falling clock edge is at step 4.

.. list-table:: Resets of the vertex finder alone
   :header-rows: 1
   :widths: 12 18 10 60

   * - Reset
     - First edge low
     - Step
     - At the output links
   * - vertex
     - A = C + 84
     - 2
     - ``rst_n`` falls in the cycle in which the vertex word (``tvalid`` and ``tlast`` high) is on the links. The frame leaves whole.
   * - header
     - A = C + 83
     - 6
     - ``rst_n`` falls after the header word is driven and before the vertex word is. The frame leaves whole.
   * - cut
     - A = C + 82
     - 3
     - The logic enters reset with edge A + 1, between the header word and the vertex word. The header word leaves alone and the frame is cut.

The first event of each later segment sends its object frames in cycles C + 4 to C + 40 of that event. Both correlators then start a write that clears STICKY with its setup phase in cycle C + 56, and reads of STICKY in cycles C + 66 and C + 96, before and after the event's vertex header in cycle C + 83. No object link carries a header between the clear and the second read, so a FRAMING bit in the second read comes from the vertex link alone.

Checks
------

A case passes when all of the checks below pass. The reset checks run in vtx_two_modes_vertex_reset only.

* Link checks, in the testbench. A word is driven at an edge when the link holds it at the end of that edge's time step. For each correlator the testbench counts the words that it samples with ``tvalid`` high and that equal the word driven at the edge before, the words that differ from it, and the driven words with ``tvalid`` high that are gone at the next edge. It also counts every change of a vertex link signal outside the time step of a rising edge of ``clk``. The check fails on any differing word, any word gone before its edge or any such change, and when a link carries no word.
* Model checks. ``dv/vtx/model/fu_vtx_check.py`` compares the vertex finder's log with its model, so every word on the output links is the one that the datasheet gives for its cycle, the reset timing included. ``dv/model/fu_check.py`` compares each correlator's log with the correlator model, which takes the words that appeared on that correlator's own vertex link. The number of emitted vertex finder events and of correlator closes must be the scenario's. In the reset case at least one emitted correlator event must carry FRAMING.
* Header checks. The event IDs of each correlator's output headers must be those of the events that the vertex finder emits, in order, and every header must carry the mode of its link. In the reset case FRAMING must be set on the first event after each reset and on no other, because the object frames of the lost event were replaced. No header may carry CAPACITY, RANGE, MODE, DISCARD or NO_VERTEX. The two modes must give different candidates on at least one event.
* Reset checks, from the logs of the three blocks. Each reset must be first sampled low at its edge A and high at edge A + 6, and the header and vertex words must leave the vertex finder in the cycles of the table above. No output word may leave in cycles A + 2 to A + 7. Each correlator's log must hold exactly the vertex link words of the vertex finder's log for its link, in the same cycles. The whole vertex frames on each correlator's vertex link must be those of the emitted events, and the only cut frame must be that of the cut reset. STICKY.FRAMING must be clear in the first read after each reset, and set in the second read after the cut reset and clear after the other two. Each correlator must take a whole vertex frame after every release, and the model check compares every later event.

The link checks show that each correlator took every vertex word whole as the vertex finder drove it at an edge, or not at all, and that the links change only at rising edges. The vertex finder's model check shows that these are the words of the datasheet, and the log comparison that each correlator took them in the same cycles. The cut frame and the STICKY reads show that a frame cut by the reset stays open in the correlator and that the next vertex header ends it as a lost ``tlast`` and raises FRAMING, as the correlator datasheet states.

Cover points
============

The cover points are concurrent cover properties in ``dv/vtx/coverage/fu_vtx_cover.sv``. One cover module per unit is bound into that unit for the coverage build only, so the cover points see the unit's own signals. The description of each point is the comment line above its label. The hits and the number of tests that hit each point, given in the table below, were read from the merged coverage database of ``make vtx-coverage`` (``dv/coverage/run_coverage.sh vtx``) in the CI run of ``make check``, over the 50 tests of ``dv/vtx/tests.list``, all passing.

========================== ==== ==================================== ===== =====
Cover point                Unit Description                          Hits  Tests
========================== ==== ==================================== ===== =====
c_accept_back_to_back      in   Accepts 63 cycles apart              762   43
c_close_discarded          in   Close discarded for spacing          29    8
c_close_enable_cleared     in   Close taken, ENABLE already clear    8     3
c_pending_while_disabled   in   All pending, ENABLE clear            74    2
c_framing_header           in   Replaced frame or lost tlast         105   14
c_framing_older            in   Older pending frame discarded        52    6
c_framing_older_several    in   Several older frames at once         46    4
c_framing_at_close         in   Framing pulse in close cycle         13    5
c_capacity                 in   Extra word past capacity             66    8
c_range                    in   Out-of-range word                    162   12
c_enable_header            in   Header in the ENABLE edge cycle      2     1
c_enable_object            in   Object in the ENABLE edge cycle      6     3
c_enable_older             in   Older discard due after ENABLE       2     1
c_hist_forward             hist Same word in consecutive cycles      36173 44
c_hist_read_touched        hist Touched word read back               67296 45
c_hist_cancel              hist Header cancels a write               52    10
c_hist_land_at_header      hist Header, closed event write lands     420   30
c_hist_saturate            hist Partial bin saturates                10845 38
c_hist_capped              hist Weight limited by PT_CAP             13666 7
c_hist_weight_large        hist Weight of 4,096 or more              5368  36
c_hist_last_word           hist Track in the last word               530   38
c_peak_none                peak No vertex                            21    7
c_peak_one                 peak One vertex only                      85    17
c_peak_two                 peak Two vertices                         938   48
c_peak_tie                 peak Equal sums of both vertices          35    11
c_peak_first_position      peak Vertex at position zero              35    14
c_peak_last_position       peak Vertex at the last position          39    12
c_window_1                 peak Window 1                             156   14
c_window_2                 peak Window 2                             142   13
c_window_3                 peak Window 3                             590   31
c_window_4                 peak Window 4                             156   10
c_minimum_zero             peak VERTEX_MIN_SUM of zero               81    5
c_commit_accept            csr  Commit at an accept edge             119   9
c_commit_idle              csr  Commit while idle                    40    33
c_commit_absorbed_accept   csr  COMMIT write absorbed at accept      1     1
c_commit_absorbed_idle     csr  COMMIT write absorbed while idle     2     1
c_commit_request_at_accept csr  COMMIT write at accept, none pending 2     1
c_commit_repeated          csr  Second COMMIT while pending          4     3
c_refused_pending          csr  Staging write refused, pending       18    3
c_refused_at_apply         csr  Staging write refused at apply       1     1
c_refused_window           csr  WINDOW value refused                 17    2
c_address_error            csr  Unmapped address                     53    2
c_access_after_reset       csr  Access completes after reset         16    3
c_sticky_set_clear         csr  Sticky set and clear together        3     2
c_irq                      csr  Interrupt raised                     53817 43
c_two_events_in_flight     csr  Two events in flight                 14462 46
c_reset_in_flight          csr  Reset with an event in flight        14    2
c_flag_capacity            out  Event flagged CAPACITY               22    7
c_flag_range               out  Event flagged RANGE                  61    11
c_flag_framing             out  Event flagged FRAMING                87    15
c_flag_discard             out  Event flagged DISCARD                28    8
c_flag_saturate            out  Event flagged HIST_SATURATE          468   38
c_flag_none                out  Event with every flag clear          486   29
========================== ==== ==================================== ===== =====

The bound checkers of ``dv/vtx/checkers`` carry a few cover properties of their own. The coverage report lists their counts for information, and they are not part of its verdict.

Code coverage
=============

``dv/coverage/run_coverage.sh vtx [build folder]`` runs the coverage script that both blocks share, with the vertex finder's settings from ``dv/coverage/vtx.conf``, and ``make vtx-coverage`` runs ``JOBS`` tests at once. It builds the testbench of ``dv/vtx/tb`` with the same sources and options as ``dv/vtx/run_test.sh``, adds Verilator ``--coverage-line --coverage-user`` and the cover modules, and runs every test of ``dv/vtx/tests.list`` with its own coverage file. ``verilator_coverage --write`` merges the files and ``verilator_coverage --annotate`` annotates the sources. ``dv/coverage/coverage_report.py`` counts the files of ``rtl/fu_vtx.f`` that match ``rtl/fu_vtx_*.v``, so lines, branch arms and exclusions are counted as in the correlator's report. The shared ``fu_ram_1r1w.v`` and ``fu_reset_sync.v`` are counted by the correlator's coverage run. Testbench, checker and cover files are never counted.

The run fails below 90 % of lines or of branch arms, when a cover point is never hit, when a test fails that is not listed in ``dv/vtx/known_issues.list``, and when a report section cannot be made (a missing tool, file or annotation, an unparsed line of the coverage data, or an exclusion that no longer matches its RTL line).

The constant function of ``rtl/include/fu_vtx_phase.vh``, which fu_vtx_merge, fu_vtx_peak, fu_vtx_centroid and fu_vtx_out call only in localparams, runs at elaboration and never in simulation. It needs no exclusion, because include files are not counted.

``dv/vtx/coverage/exclusions.txt`` removes code that no test can reach, each entry with its reason. The excluded code is given in the table below.

.. list-table:: Coverage exclusions
   :header-rows: 1
   :widths: 40 60

   * - Code
     - Reason
   * - The nine ``default`` arms of ``fu_vtx_reciprocal.v``
     - The eight inner cases list all 32 values of their 5-bit selector and the outer case all 8 values of its 3-bit selector, so no default is reachable
   * - The constant functions ``vector_count`` and ``level_count`` of ``fu_vtx_merge_tree.v`` and ``sign_constant`` of ``fu_vtx_centroid.v``
     - Each is called only in localparams, so it runs at elaboration and never in simulation

The figures below were measured by ``make vtx-coverage`` (``dv/coverage/run_coverage.sh vtx``) over the same 50 tests, in the same run. The exclusions remove 33 lines and 15 branch arms, and none of them was hit, so without any exclusion the same run covers 876 of 909 lines (96.37 %) and 448 of 463 branch arms (96.76 %), and the uncovered lines and arms are exactly the excluded ones.

.. list-table:: Code coverage of rtl/fu_vtx_*.v
   :header-rows: 1
   :widths: 40 20 20 20

   * - Measure
     - Covered
     - Total
     - Share
   * - Lines
     - 876
     - 876
     - 100.00 %
   * - Branch arms
     - 448
     - 448
     - 100.00 %
   * - Cover points
     - 53
     - 53
     - 100 %

``fu_vtx_top.v`` holds only continuous assignments and instances, so it carries no line or branch point. Verilator counts a line only inside a procedural block, a branch arm or a ``?:``, so a continuous assignment without a ``?:`` is not measured by these figures. Every one of the 256 reciprocal entries is reached by ``vtx_reciprocal_sweep``.

Mutation check
==============

The vertex finder's mutation check is described in ``dv/vtx/mutants/README.rst``. Its table holds 30 one-line faults of ``rtl/fu_vtx_*.v``, 15 in control logic and 15 in data logic, each applied to a copy and run against its own top-level test. Since the run before the area rework, v10, v16, v23 and v26 have left the table because their lines are gone, and a later draw added v32 to v35, two control and two data rows. The last run of the whole table was made by ``make vtx-mutants JOBS=1``, which runs ``dv/vtx/mutants/run_vtx_mutants.sh -j 1`` with one mutant at a time, on a machine of 8 cores that a layout shared, and took 2,425 s. It killed 27 mutants and left three survivors. v20 and v33 are waived in ``dv/vtx/mutants/waivers.tsv`` with reasons argued from the RTL, not proved. v34 is proved equivalent to the design by the SymbiYosys miter ``dv/vtx/mutants/v34.sby``, which the run starts when v34 survives its test, under the two conditions that the design keeps, that every bin at position 256 or above is zero and that WINDOW is at most 4. The open list ``dv/vtx/mutants/open.tsv`` holds no row. The reasons are given in ``dv/vtx/mutants/README.rst`` and the proof in ``doc/vtx_formal.rst``.
