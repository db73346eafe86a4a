===================================
Fusilier-PF vertex finder test plan
===================================

.. sectnum::

Verification design
===================

Every top-level test drives ``fu_vtx_top`` from the SystemVerilog testbench in ``dv/vtx/tb``. Link drivers play the words of the 18 track links, an APB host runs the test's register transfers and resets, and a logger writes every input word, APB transfer, reset edge, output word and irq change. The scenario of a test is written by ``dv/vtx/gen_vtx_cases.py`` from its definition in ``dv/tests/cases/vtx`` and the recipe that the definition names, so a test is fixed by its recipe and seed.

The checker ``dv/vtx/model/fu_vtx_check.py`` replays the log through the bit-exact model ``dv/vtx/model/fu_vtx_model.py``, which is written from the interface datasheet. It compares every output word in its cycle, every APB read and error response and the irq level with the model. A test passes when every comparison matches and the number of emitted and discarded events is the one that the test expects.

Bound SystemVerilog checkers in ``dv/vtx/checkers`` carry the assertions of every unit and run in every test, so an assertion failure fails the test. The testbench stops a test that runs 2,000 cycles past its planned end.

Suites
======

The suites of this plan run from the Makefile targets below.

============== ======================================= ========================================================
Target         Script                                  Content
============== ======================================= ========================================================
vtx-test-top   ``dv/vtx/run_suite.sh``                 Every test of ``dv/vtx/tests.list``
vtx-throughput ``dv/vtx/throughput/run_throughput.sh`` 10,000 events in one back-to-back stream (section 4)
vtx-coverage   ``dv/coverage/run_coverage.sh vtx``     Line, branch and cover point coverage of the same tests
vtx-mutants    ``dv/vtx/mutants/run_vtx_mutants.sh``   The mutant table of ``dv/vtx/mutants``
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
     - Resets at several points of an event and frames that started in reset.
   * - vtx_apb_first_cycle_after_reset
     - APB transfers whose access cycle is one of the first cycles after a reset.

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

``make vtx-throughput JOBS=4`` took 345 s in its last run, on a machine of 8 cores that other builds and a layout shared. The build and the generation took 96 s, the simulation with the model check beside it 246 s (188 s of processor time for 630,159 cycles), and the latency measurement 3 s. A run before it, with less load on the machine, took 250 s.

Cover points
============

The cover points are concurrent cover properties in ``dv/vtx/coverage/fu_vtx_cover.sv``. One cover module per unit is bound into that unit for the coverage build only, so the cover points see the unit's own signals. The description of each point is the comment line above its label. The hits and the number of tests that hit each point, given in the table below, were read from the merged coverage database of ``make vtx-coverage`` (``dv/coverage/run_coverage.sh vtx``) in the CI run of ``make check``, over the 49 tests of ``dv/vtx/tests.list``.

========================== ==== ==================================== ===== =====
Cover point                Unit Description                          Hits  Tests
========================== ==== ==================================== ===== =====
c_accept_back_to_back      in   Accepts 63 cycles apart              752   42
c_close_discarded          in   Close discarded for spacing          29    8
c_close_enable_cleared     in   Close taken, ENABLE already clear    8     3
c_pending_while_disabled   in   All pending, ENABLE clear            74    2
c_framing_header           in   Replaced frame or lost tlast         105   14
c_framing_older            in   Older pending frame discarded        52    6
c_framing_older_several    in   Several older frames at once         46    4
c_framing_at_close         in   Framing pulse in close cycle         13    5
c_capacity                 in   Extra word past capacity             66    8
c_range                    in   Out-of-range word                    147   11
c_enable_header            in   Header in the ENABLE edge cycle      2     1
c_enable_object            in   Object in the ENABLE edge cycle      6     3
c_enable_older             in   Older discard due after ENABLE       2     1
c_hist_forward             hist Same word in consecutive cycles      35375 43
c_hist_read_touched        hist Touched word read back               65112 44
c_hist_cancel              hist Header cancels a write               52    10
c_hist_land_at_header      hist Header, closed event write lands     412   29
c_hist_saturate            hist Partial bin saturates                10693 37
c_hist_capped              hist Weight limited by PT_CAP             13666 7
c_hist_weight_large        hist Weight of 4,096 or more              5256  35
c_hist_last_word           hist Track in the last word               525   37
c_peak_none                peak No vertex                            21    7
c_peak_one                 peak One vertex only                      85    17
c_peak_two                 peak Two vertices                         923   47
c_peak_tie                 peak Equal sums of both vertices          35    11
c_peak_first_position      peak Vertex at position zero              35    14
c_peak_last_position       peak Vertex at the last position          39    12
c_window_1                 peak Window 1                             156   14
c_window_2                 peak Window 2                             140   12
c_window_3                 peak Window 3                             577   30
c_window_4                 peak Window 4                             156   10
c_minimum_zero             peak VERTEX_MIN_SUM of zero               81    5
c_commit_accept            csr  Commit at an accept edge             119   9
c_commit_idle              csr  Commit while idle                    39    32
c_commit_absorbed_accept   csr  COMMIT write absorbed at accept      1     1
c_commit_absorbed_idle     csr  COMMIT write absorbed while idle     2     1
c_commit_request_at_accept csr  COMMIT write at accept, none pending 2     1
c_commit_repeated          csr  Second COMMIT while pending          4     3
c_refused_pending          csr  Staging write refused, pending       18    3
c_refused_at_apply         csr  Staging write refused at apply       1     1
c_refused_window           csr  WINDOW value refused                 17    2
c_address_error            csr  Unmapped address                     53    2
c_access_after_reset       csr  Access completes after reset         12    2
c_sticky_set_clear         csr  Sticky set and clear together        3     2
c_irq                      csr  Interrupt raised                     52581 42
c_two_events_in_flight     csr  Two events in flight                 14300 45
c_reset_in_flight          csr  Reset with an event in flight        5     1
c_flag_capacity            out  Event flagged CAPACITY               22    7
c_flag_range               out  Event flagged RANGE                  52    10
c_flag_framing             out  Event flagged FRAMING                87    15
c_flag_discard             out  Event flagged DISCARD                28    8
c_flag_saturate            out  Event flagged HIST_SATURATE          454   37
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

The figures below were measured by ``make vtx-coverage JOBS=2`` (``dv/coverage/run_coverage.sh vtx``) over the 49 tests of ``dv/vtx/tests.list``, all passing. The exclusions remove 33 lines and 15 branch arms, and none of them was hit, so without any exclusion the same run covers 876 of 909 lines (96.37 %) and 448 of 463 branch arms (96.76 %), and the uncovered lines and arms are exactly the excluded ones.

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
