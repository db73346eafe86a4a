=====================================================
Fusilier-PF jet and missing-energy engine test plan
=====================================================

.. sectnum::

Verification design
===================

Every top-level test drives ``fu_jet_top`` from the SystemVerilog testbench in ``dv/jet/tb``. Region drivers play the words of the REGIONS region links, an APB host runs the test's register transfers and resets, a monitor collects the result link, and a logger writes every transferred input word, APB transfer, reset edge, output word and irq change. The scenario of a test is written by ``dv/jet/gen_jet_cases.py`` from its definition in ``dv/tests/cases/jet`` and the recipe that the definition names, so a test is fixed by its recipe and seed. The recipes live in ``dv/jet/recipes_jet.py`` (algorithm), ``recipes_jet_errors.py`` (framing and input errors), ``recipes_jet_control.py`` (configuration, registers and reset), ``recipes_jet_edges.py`` (edge timing) and ``recipes_jet_regs.py`` (the register header program).

A cycle of the testbench lasts ten simulation steps, so a test can move ``rst_n`` at any of the nine points between two edges. The default point is the falling clock edge. Each region driver checks in every cycle that ``region_tready`` shows ``rst_n`` as sampled at the edge two before, as the synchronizer drives it. A driver presents a word only where ``region_tready`` is high, except in a test that holds words. There each driver acts as a correlator's output and holds a word presented while ``region_tready`` is low until an edge with it high, and the test names the cycles whose word must be transferred or held.

A port monitor in the testbench fails a test as soon as any output of ``fu_jet_top`` changes in a time step without a rising edge of ``clk``. It watches ``region_tready``, ``jet_tdata``, ``jet_tvalid``, ``jet_tlast``, ``apb_prdata``, ``apb_pready``, ``apb_pslverr`` and ``irq`` from time 0 on, whatever the assertion control.

The testbench drops ``rst_n`` before the first edge. The flops hold their power-on values until the reset has passed both synchronizer stages, with edge 1, the second edge that samples it low. The testbench therefore turns every assertion off at time 0 and on again between edges 1 and 2, and the logger, the driver checks and the result monitor ignore the outputs of cycles 0 and 1. Every check starts at edge 2, the first edge at which the datasheet defines the outputs. The checker of the log compares nothing in cycles 0 and 1 and fails a log whose reset is not low at both of their edges.

The checker ``dv/jet/model/fu_jet_check.py`` replays the log through the bit-exact model ``dv/jet/model/fu_jet_model.py``, which is written from the interface datasheet. It compares every output word in its cycle, every APB read and error response and the irq level with the model. A test passes when every comparison matches and the numbers of emitted and discarded events are those that the test expects.

Bound SystemVerilog checkers in ``dv/jet/checkers`` carry the assertions of every unit and of the top level and run in every test of the RTL, so an assertion failure fails the test. The gate-level run leaves them out (section 3.7). The testbench stops a test that runs 2,000 cycles past its planned end.

Every test runs at the product size (REGIONS 18, KEPT 8) and at the reduced size of the layout (REGIONS 6, KEPT 4). A recipe that cannot apply at a size, for example SEED_LIMIT with fewer than 49 kept candidates, is reported as skipped with its reason.

Suites
======

The suites of this plan run from the Makefile targets below.

================ ============================================== ==============================================================
Target           Script                                         Content
================ ============================================== ==============================================================
jet-test-model   ``dv/jet/model/test_jet_model.py``             Self-tests of the bit-exact model (section 5)
jet-test-unit    ``dv/jet/unit/run_seed_tb.sh``                 Unit testbench of fu_jet_seed at two sizes (section 4)
jet-test-top     ``dv/jet/run_suite.sh``                        Every test of ``dv/jet/tests.list`` at REGIONS 18, KEPT 8
jet-test-reduced ``dv/jet/run_suite.sh``                        The same tests at REGIONS 6, KEPT 4
jet-accuracy     ``dv/jet/accuracy/run_jet_accuracy.sh``        Jet equivalence and sums accuracy (section 6)
jet-throughput   ``dv/jet/throughput/run_jet_throughput.sh``    10,000 events in one back-to-back stream (section 7)
jet-coverage     ``dv/coverage/run_coverage.sh jet``            Line, branch and cover point coverage of the top-level tests
jet-gate         ``dv/gate/run_jet_gate.sh``                    The layout flow's netlist in one test and from X (section 3.7)
================ ============================================== ==============================================================

Top-level tests
===============

Occupancy and rate
------------------

The tests below run events that keep the input contract, from empty to full.

.. list-table:: Occupancy and rate tests
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - What it checks
     - Stimulus
   * - jet_back_to_back_mixed
     - Results and fixed latency with the occupancy changing from event to event, and status reads in flight
     - 30 events of empty, light, medium, full, one-region and random occupancy, most 63 cycles apart and some later, some sent in bursts
   * - jet_empty_events
     - Frames of zero jets, MET and scalar sums without jets, and events whose candidates are all cut
     - Header-only frames on every region, candidates all below SEED_PT_MIN, all failing TYPE_MASK and all below CANDIDATE_PT_MIN, then sparse events
   * - jet_full_kept
     - REGIONS x KEPT kept candidates, ten jets, saturated sums, and the first KEPT passing candidates kept behind failing ones
     - 32-word frames on every region, at random, at high pT and packed into a few cones, then TYPE_MASK 0x19 with CANDIDATE_PT_MIN 300
   * - jet_one_region
     - The examination order and clustering from one region alone, and a single enabled region
     - Every candidate in one region (regions 0 and REGIONS - 1 first), then REGION_ENABLE of one region with the others silent or sending
   * - jet_random_mix_1 to 3
     - Every output and register read under random traffic
     - 60 events each of random occupancy with input errors, missing frames, short gaps, commits of random fields and register reads

Seeds, cones and jets
---------------------

The tests below reach the seed rule, the examination order and the cone test at their edges.

.. list-table:: Seed, cone and jet tests
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - What it checks
     - Stimulus
   * - jet_kept_rule
     - The keeping rule with TYPE_MASK, CANDIDATE_PT_MIN and the KEPT limit
     - Eight settings of TYPE_MASK and CANDIDATE_PT_MIN, frames with candidates at CANDIDATE_PT_MIN - 1, + 0 and + 1 among random ones
   * - jet_phi_wrap
     - Global phi and the cone test across the wrap and across region edges
     - Jets centred on phi 0, candidates on both sides of every sector edge, seeds at 1439 and 0, and regions with PHI_OFFSET 0 and 1439
   * - jet_cone_edge
     - The cone test at dR^2 = CONE_R2 - 1 (inside) and CONE_R2 (outside), and at a difference of 127 and 128
     - Seeds with probes at the edge offsets for CONE_R2 of 8403, 1, 2, 5, 26, 2500, 8450, 16128 and 16129, and eta_g 2047 against -2048
   * - jet_equal_pt
     - The examination order at equal pT (lower region first, then position) and jet order at equal jet pT (seed order)
     - Equal-pT seeds far apart, in neighbouring regions and within one region, and two jets of equal summed pT
   * - jet_in_flight_seed
     - The seed rule against candidates still undecided when the next one is tested
     - Candidates in falling pT whose cone membership depends on a seed made one to six places ahead
   * - jet_seed_eleventh
     - The 10-seed limit
     - 10, 11, 12 and 14 isolated qualifying candidates, and in one event of five the tenth and eleventh at equal pT
   * - jet_seed_limit
     - SEED_LIMIT and the cases just short of it
     - 48 examined with fewer than 10 seeds and a qualifying 49th candidate, exactly 49 kept, 48 kept, a 49th below SEED_PT_MIN, ten seeds, and a 49th at SEED_PT_MIN 300 and at 299

Sums and saturation
-------------------

The tests below cover the vector and scalar sums, the CORDIC and every saturation.

.. list-table:: Sums tests
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - What it checks
     - Stimulus
   * - jet_saturation
     - Saturated jet pT, scalar sum and HT, clamped MET and MHT components and magnitudes, and the values one below
     - Jets of exactly 65,535 and 65,536, every kept candidate at 65,535 near one phi, scalar sums of 65,535 and 65,536, two saturated jets back to back
   * - jet_sums
     - MET and its angle along the quadrant edges, balanced events, HT and MHT at the HT cuts, eta_g of -2,048
     - One candidate at each quadrant edge and its neighbours, balanced pairs, jets at HT_JET_PT_MIN - 1 to + 1 and HT_ETA_MAX - 1 to + 1 for five cut settings
   * - jet_angle_edges
     - MET and MHT angles beside each axis, including an angle of 1,440 turned to 0, in every CORDIC quadrant
     - A large candidate opposite each axis with a small one a step to either side, as a separate jet where its pT is high enough, and lone candidates on the axes

Framing and input errors
------------------------

The tests below break the input contract.

.. list-table:: Framing and input error tests
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - What it checks
     - Stimulus
   * - jet_error_range_reserved, _type, _eta, _phi
     - RANGE for each cause, the word discarded
     - Every other event, one to three out-of-range words of the one cause on up to four regions
   * - jet_error_range_tlast
     - RANGE on the word that carries ``tlast``
     - The out-of-range word last in its frame
   * - jet_error_capacity
     - CAPACITY, the extra words discarded
     - Frames of 33 to 40 candidate words, some with out-of-range words among the first 32
   * - jet_error_count
     - FRAMING for a count field that differs from the candidate words, the frame still used
     - Count fields of 0, one less, one more, 32 and 63
   * - jet_error_order
     - ORDER, the frame used in position order
     - A candidate raised above the one before it, sometimes with an out-of-range word at the rise
   * - jet_error_order_capacity
     - ORDER found on words past capacity and out of range, CAPACITY with the count field at 32
     - 34-word frames with the rise on the 34th word or on an out-of-range word
   * - jet_error_replaced, jet_error_lost_tlast
     - FRAMING for a header on a pending frame and inside an open frame
     - An extra frame, complete or without ``tlast``, ahead of the real one
   * - jet_error_outside
     - Candidate words outside a frame, discarded without a flag
     - Words before a header and after ``tlast``
   * - jet_older_id
     - FRAMING for pending frames older than the newest pending ID, and a newer stale ID that wins
     - Stale frames of IDs 1, 2, 5, 100 and 32,767 older, and a stale newer frame that discards the real ones
   * - jet_older_id_tree
     - The newest-ID tree when the pending IDs spread over more than half the ID space
     - Stale frames on every region with IDs a quarter, a half and three quarters of the ID space apart
   * - jet_framing_at_accept
     - Which event a framing discard flags when it comes with the edges ending C + 2 to C + 5, on both sides of the accept edge
     - A lost ``tlast`` or a replaced frame with its new header in C + 2, C + 3 or C + 4, and a frame of the closed event's ID pending beside a newer one from C + 3, C + 4 or C + 5
   * - jet_error_discard
     - DISCARD and DISCARD_COUNT for closes less than 63 cycles apart
     - Five closes 36 to 60 cycles after an accepted close, each followed by accepted ones
   * - jet_close_spacing_exact
     - The spacing rule at its edge
     - Closes 62, 63 and 64 cycles after the last accepted close
   * - jet_missing_frames
     - Events that never close and the ones after them
     - An enabled region that misses a frame, one that sends it late, and skipped event IDs
   * - jet_review_j4
     - REGION_FLAG_MASK: routine correlator flags raise nothing at the reset mask, each selected flag does
     - Full frames with routine flags, each fault flag alone, each of the nine mask bits alone, and a disabled region's flag

Configuration, enable and commit
--------------------------------

The tests below cover the staging and active copies, REGION_ENABLE and the ENABLE rules.

.. list-table:: Configuration tests
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - What it checks
     - Stimulus
   * - jet_review_j1
     - A disabled region never leaves an older event's candidates in a bank
     - Full frames of one region in every bank, the region disabled, silent for six events, then sending while disabled, then enabled again
   * - jet_review_j3
     - REGION_ENABLE set and cleared by a commit at the accept edge with the region's next header in C + 1 to C + 3
     - A commit applied at event k's accept edge, the changed region's frame of event k + 1 open across that edge
   * - jet_store_carry
     - A disabled region's frame that spans the accept edge keeps its candidates when the commit at that edge enables the region
     - The frame pending across the edge, open with a gap at the carry cycle, full before the edge, with an out-of-range word or a kept word at the carry cycle, and with no kept candidate before the edge
   * - jet_review_j5
     - A commit of an all-zero REGION_ENABLE stops every close, an idle commit recovers
     - Traffic after the zero mask, a pending commit that cannot apply, ENABLE cleared, IDLE, commit and ENABLE set
   * - jet_config_boundaries
     - Each configuration field takes effect from the event after the accept edge that applies it
     - A COMMIT of each field taking effect with the edges ending C - 1 to C + 3, the next frames from C + 1
   * - jet_enable_edges
     - ENABLE cleared before, at and after a close, and set again while links are quiet or frames are open
     - ENABLE cleared with the edges ending C - 2 to C + 3, set 10 cycles after the last close, and set while frames are open
   * - jet_enable_set_edge
     - No flag from the words on the ports in cycle E of an ENABLE-setting write, and older-ID discards due at E + 1 taken by the enable rule
     - Lost ``tlast``, replaced frames, out-of-range words, words past capacity, count mismatches and faulty headers in cycles E - 1 to E + 1
   * - jet_commit_absorbed
     - A second COMMIT and a staging write taking effect with the edge that applies a commit, at an accept edge and while idle
     - A COMMIT or a CONE_R2 write taking effect with the edges ending C + 2, C + 3 and C + 4 of the accept that applies a pending commit, and a COMMIT at the first idle edge and one edge either side
   * - jet_idle_commit
     - Commits while idle, while disabled with an event in flight, and at event boundaries
     - ENABLE cleared one cycle after a close with a commit staged behind it and STATUS read every six cycles until IDLE, then commits staged after each of four closes

Registers and reset
-------------------

The tests below cover the register map, the sticky bits, the interrupt and reset.

.. list-table:: Register and reset tests
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - What it checks
     - Stimulus
   * - jet_registers
     - Reset values, strobes, read-only and unmapped addresses, the CONE_R2 and PHI_OFFSET checks and PSLVERR of every register
     - Every register read and written with every strobe pattern, values outside the checked ranges, and writes while a commit is pending
   * - jet_regs_header
     - The software register header against the register map: every address, field position, reset value, access rule, value check and error bit that the header gives, at the build's REGIONS and KEPT, with the LAST_EVENT, LAST_MET and LAST_HT fields and STATUS.FILL_BANK read at values other than zero
     - The transfers and events printed by ``dv/jet/regs_header.c``, built with gcc against ``sw/fu_jet_regs.h`` and the build's sizes, with transfers three cycles apart from the first cycle after reset. Three accepted events of known content follow the register sweeps. The first has one jet with MET and HT above 32,767, the second two jets with a MET angle above 1,023 that flag RANGE, ORDER and SATURATE, and the third up to eight jets. After each event the program reads LAST_EVENT, LAST_MET, LAST_HT, STATUS, the counters and STICKY, and builds each expected value with the header's shifts and masks. Each expected response is first compared with the model
   * - jet_sticky_irq
     - Each sticky bit set at its edge and cleared, interrupt masks, and a clear and a set with one edge
     - Two rounds of one event per sticky bit, with a STICKY write at the set edge in the first round and one edge before or after it in the second, IRQ_ENABLE changed in between
   * - jet_status_edges
     - STATUS, EVENT_COUNT, DISCARD_COUNT and the LAST registers read in each cycle around their update edges, and IDLE
     - Reads in C + 2 to C + 5 and C + L - 1 to C + L + 2 and three cycles later, DISCARD_COUNT in C + 3 to C + 5 of a discarded close, and ENABLE cleared and set around the idle edge
   * - jet_reset_mid_traffic
     - A reset at several points of an event loses the events in flight and nothing else, the words and transfers of cycles A and A + 1 are taken and lost, a result frame stops after cycle A + 1, and the first event after each reset is taken and emitted
     - Resets with A in C - 30, C, C + 1 to C + 4, C + 60 and C + 193 to C + 197, the traffic planned before A + 2 kept, each reset followed by a frame and a word outside a frame in R + 2, ENABLE set with the edge ending R + 2 or R + 5, and an event whose headers start in the cycle after
   * - jet_reset_alone
     - A reset of the engine alone while every region link keeps sending. A word presented in A + 1 is transferred with edge A + 1, the words presented from A + 2 are held to R + 2 and then transferred, ``region_tready`` follows the synchronizer in every cycle, an APB transfer in flight completes in A + 1 or R + 3, and the outputs match the model
     - Nine resets with ``rst_n`` falling at each of the nine points of a cycle and rising at one of them, one to five edges low and two of them sampled low at a single edge. Every link presents words in every cycle from before A to A + 4, with ``tlast`` in A on one link and in A + 1 on the next and a new frame behind it. Transfers have their access cycle in A, A + 1 or A + 2. ENABLE is set after the held words have gone, and an event follows
   * - jet_apb_after_reset
     - APB transfers whose access cycle is just before or after a reset ends
     - A read under way across the first release, and reads and writes whose access cycle is R to R + 4 after eight later resets

Gate-level run
--------------

``make jet-gate`` runs ``dv/gate/run_jet_gate.sh`` outside CI, after ``make jet-pnr-synth`` has written the layout flow's synthesized netlist of the whole reduced fu_jet_top. Its sizes are REGIONS and KEPT of the ``FU_JET_REDUCED_PARAMS`` line of ``syn/jet_reduced.mk``, which the run reads, so no other file spells them. ``make jet-pnr`` lays the engine out unit by unit, so no routed netlist of the whole top exists, and the run takes the synthesized netlist. ``make gate`` runs it beside the gate-level runs of the other two blocks.

The netlist's fu_jet_top has no parameters. The testbench of ``dv/jet/tb`` therefore takes REGIONS and KEPT as defines, and its parameter overrides are dropped. A port width that differs is only a warning in Verilator and Icarus, so the run reads the widths of ``region_tready`` and ``apb_paddr`` from the netlist and fails when they do not match the sizes and the register map. The bound checkers of ``dv/jet/checkers`` and the SVA forms of the proofs name RTL modules, so the gate build leaves them out. The port monitor and the region drivers' checks of ``region_tready`` are part of the testbench and run as in every other test.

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
     - jet_back_to_back_mixed in Verilator with the netlist and the RAM macro models, its scenario generated for the reduced sizes. ``dv/jet/model/fu_jet_check.py`` compares the log with the model, with the numbers of emitted and discarded events that the test expects. A test that cannot apply at those sizes fails the run.
   * - Reset from X
     - In Icarus with the platform's models and ``rst_n`` low from time 0, every bit of ``region_tready``, ``jet_tvalid``, ``jet_tlast``, ``apb_pready``, ``apb_pslverr`` and ``irq`` known at every falling edge from the one after the second rising edge on, a CONFIG_ID read that returns the value of the build's sizes, and the check failing with each of them forced to X

The reset bench ``dv/gate/fu_jet_gate_reset_tb.v`` holds every region link idle and takes its clock, ``rst_n`` and APB read from ``dv/gate/fu_gate_reset_host.v``. It holds ``rst_n`` low for eight cycles and checks 200 cycles after the release, with the CONFIG_ID read among them. The expected CONFIG_ID is built from REGIONS, KEPT, and the seed count and the examination limit of the jet model, at the field positions of the datasheet's register table. The data outputs are checked only through that read. The bench then runs once for each control output with that output forced to X, and each of these runs must fail on the unknown output.

A missing tool, cell model, macro model or netlist fails the run. So do a sizes line that is missing or holds an item other than REGIONS or KEPT with a count, a size of the include files that cannot be read, a port width that differs and a build that fails. The test fails the run when it cannot apply at the sizes, differs from the model or leaves a report line unparsed. The reset check fails it when the plain run does not print its pass line, or when a forced run does not name its output, does not see it unknown or does not fail.

Seed unit testbench
===================

``make jet-test-unit`` runs ``dv/jet/unit/run_seed_tb.sh``, which builds the unit testbench ``dv/jet/unit/fu_jet_seed_tb.sv`` with ``fu_jet_seed``, its merge tree and cone units and the bound seed checker, at REGIONS 18, KEPT 8 and at REGIONS 6, KEPT 4. The stores are modelled by arrays that answer a read one cycle later and hold their data. Every event is written to its bank three cycles before its start, starts keep the 63-cycle spacing, and the banks of running events are never written.

A reference written from the datasheet forms the examination order by its head rule and picks the seeds one candidate at a time. It predicts the seed count, the seed positions, the kept total and SEED_LIMIT of every event, and a stand-alone cone unit is checked against the datasheet's cone test for every input. Each build runs seeds 1, 2 and 3 with the directed events and then 300 random events. The directed events are listed below.

* Equal pT across regions and within one region.
* Every region empty, and full regions that are all disabled.
* One region holding every candidate, for the first and the last region.
* A candidate covered by the seed one ahead and by the seed two ahead, and one in the cone of an undecided candidate that makes no seed.
* Eleven qualifying separated candidates.
* SEED_LIMIT set, with the 49th candidate below SEED_PT_MIN, with only 48 candidates, with ten seeds among the 48, and with a 49th that would be a seed.
* Examination stopped early by a candidate below SEED_PT_MIN, with a 49th candidate above it again.
* The cone edge at dR^2 = CONE_R2 - 1 and CONE_R2, and phi at 0 and 1439.

Model self-tests
================

``make jet-test-model`` runs ``dv/jet/model/test_jet_model.py``, 56 tests of the bit-exact model, most of them with hand-worked expected values, in the groups below.

=============== =====================================================================================
Group           Content
=============== =====================================================================================
Trigonometry    The datasheet's TRIG entries, the quadrant rule and CORDIC angle constants
Cordic          Zero vector, the axes, 45 degrees, the third quadrant, small and clamped angles, saturation
Vectors         Floor and sign of the missing vector, and the clamp
Cone            The cone edge, the difference limit of 128 and the phi wrap
Seeds           The head merge, ties to the lower region, SEED_LIMIT, ten seeds without SEED_LIMIT
Frames          Whole events: one candidate, empty, HT and MHT, global coordinates, the keeping rule, RANGE, CAPACITY, count and ORDER findings, equal jet pT, SEED_LIMIT and saturation
Configuration   Reset values and CONFIG_ID, write checks, the commit rules and the copy used at the store stage
Review          The plan review cases J1 to J5
StickyEdges     The edge of every sticky bit, counter and LAST register, and the ENABLE edge
LogCheck        The checker on a log that the model writes as the device, and on corrupted copies of it
GeneratedEvents The accuracy generator keeps the input contract, and the float model's iterative cone agrees with the model where SEED_LIMIT is clear
Reset           APB access around a reset, a reset sampled low at one edge, a reset that loses an event in flight, and one that stops a result frame
=============== =====================================================================================

Accuracy run
============

``make jet-accuracy`` runs ``dv/jet/accuracy/run_jet_accuracy.sh``. ``dv/jet/accuracy/jet_generator.py`` builds events from hard-scatter jets (partons showered into candidates within a cone) plus Poisson pile-up, and frames them per region with the correlator's sort and truncation. ``jet_accuracy.py`` compares the result frames with ``jet_float_model.py``, a floating-point model that runs the textbook iterative seeded cone on the same kept candidates and computes MET, MHT and their angles in floating point.

The samples are QCD dijets at pile-up 100 and 300, top-pair events of six partons and leptons at 200, pile-up alone at 300, QCD at 200 with tighter cuts and CONE_R2 4727 (R = 0.3), and top-pair events at 200 with CONE_R2 13131 (R = 0.5) and SEED_PT_MIN 8, 2,800 events in all. The run first replays every sample through the bit-exact model, then simulates each sample's scenario on the RTL through the top-level testbench, checks each log bit for bit with the model and compares its frames with the float model. The targets, from the architecture's table, are jets equal to those of the iterative seeded cone in at least 99 % of events, and MET and MHT within 1 GeV or 1 % (the larger) and their angles within 1 degree, where the magnitude is at least 10 GeV, in at least 99 % of events. Misses are listed with their cause. A dense stress sample, which reaches the examination limit, is reported apart and counts in no target. This plan gives no figure of the run, and the report is ``build/jet_accuracy/report.txt``.

Throughput run
==============

``make jet-throughput`` runs ``dv/jet/throughput/run_jet_throughput.sh``, which simulates 10,000 generated events as one stream from one reset, each close exactly 63 cycles after the one before. The events are drawn from empty events, pile-up alone at 20, QCD at pile-up 100 and 300, top-pair events at 200 and dense events, in the shares of ``dv/jet/throughput/jet_throughput.py``. The testbench is built at -O2 while the stream is generated. The log is checked bit for bit with the model, and the latency of every event, from its C to its last output word, is measured from the log without the model.

The run passes when every one of at least 10,000 events is bit-exact, the close spacing takes the one value 63, the latency takes one value, and that value is at most 200 cycles. The simulation is bounded by JET_TIMEOUT (3,600 s by default). This plan gives no figure of the run, and the report is ``build/jet_throughput/report.txt``.

Formal proofs
=============

``dv/jet/formal`` holds the SymbiYosys tasks below, proofs by PDR, most at small sizes, and cover tasks of their harnesses, which ``make jet-formal`` runs. doc/jet_formal.rst gives each property, its assumptions, depth, result and run time. The properties of the harnesses are also written as concurrent SVA in the ``*_sva.sv`` files of the same folder, which ``dv/jet/run_test.sh`` and the coverage build bind in every top-level test beside the checkers of ``dv/jet/checkers``.

========================================= =========================================================================
Task                                      Content
========================================= =========================================================================
fu_jet_bank.sby                           Store bank ownership and kept counts of fu_jet_in with fu_jet_store at REGIONS 2, KEPT 2
fu_jet_bank_regions3.sby                  The same at REGIONS 3
fu_jet_bank_spacing.sby                   Spacing of accepted closes that the bank proof relies on, at REGIONS 2
fu_jet_bank_spacing_regions3.sby          The same at REGIONS 3
fu_jet_bank_cover.sby                     Cover points of the bank harness, depth 72
fu_jet_csr.sby                            Staging and commit rule of fu_jet_csr at REGIONS 2, KEPT 2
fu_jet_csr_cover.sby                      Cover points of the register harness, depth 12
fu_jet_out.sby                            Result frame schedule and framing of fu_jet_out at REGIONS 2
fu_jet_out_cover.sby                      Cover points of the result frame harness, depth 82
fu_jet_seed_node.sby                      Merge node order and every entry leaving once, registered head
fu_jet_seed_node_direct.sby               The same with the direct head
fu_jet_seed_node_cover.sby                Cover points of the merge node harness, depth 16
fu_jet_seed_tree.sby                      Refill of every node of the seed tree inside fu_jet_seed at REGIONS 18
fu_jet_seed_tree_regions3.sby             The same at REGIONS 3
fu_jet_seed_tree_cover.sby                Cover points of the seed tree harness, depth 12
fu_jet_descriptor.sby                     Hold of the event descriptor's bank and mask between starts at REGIONS 18
fu_jet_descriptor_regions3.sby            The same at REGIONS 3
fu_jet_descriptor_cover.sby               Cover point of the descriptor harness, depth 12
========================================= =========================================================================

Bound checkers
==============

The checkers below are bound to the units in every top-level test, in the coverage build and, for the seed checker, in the unit testbench.

=============================== =========================================================================================
File                            Assertions
=============================== =========================================================================================
fu_jet_in_checker.sv            Pending set and close condition, the accept and discard pulses, the take of disabled links with the event's ID, the store stage of fu_jet_in_keep and the frame tracker of fu_jet_in_frame
fu_jet_store_checker.sv         Bank map and kept counts, the clear of the new fill bank at every accept, the carry of a frame marked on ``in_store_clear`` in the cycle after an accept, write targets, bank ownership by events in flight, and the read data of both copies against a model of the words written to each logical bank
fu_jet_seed_checker.sv          Event strobes, seed buffers held until the next seed_done, reads and counts, one root candidate a cycle, and per merge node the order rule, the head rule and nothing lost or duplicated
fu_jet_cluster_checker.sv       Event ages, cluster copy reads, lane 0 between passes, the accumulators and the results against the datasheet rules
fu_jet_sums_checker.sv          Schedule, the CORDIC engine, jet order and the scalar results
fu_jet_out_checker.sv           Reset, framing, the fixed schedule and the word fields of the result frame
fu_jet_csr_checker.sv           APB handshake, staging, commit and the active copy, sticky bits, interrupt and counters
fu_jet_top_checker.sv           Port behaviour in and after reset against a model of the two-stage synchronizer, the power-on reset, APB timing, the fixed latency of every frame, result word fields and jet order
=============================== =========================================================================================

The checkers also carry a few cover properties of their own. The coverage report lists their counts for information, and they are not part of its verdict.

Cover points
============

The cover points are concurrent cover properties in ``dv/jet/coverage/fu_jet_cover.sv``. One cover module per unit, or per submodule where the condition lives there, is bound into it for the coverage build only, so the cover points see the unit's own signals. The description of each point is the comment line above its label. The cone points of the cluster lanes compute dR^2 of the lane's candidate and every seed from the lane's cone inputs with the datasheet's rule, delay it by the two cycles of the cone test, and count a hit only for a valid seed and where the lane's own result agrees (inside at CONE_R2 - 1, outside at CONE_R2).

The table below gives each point with the test of ``dv/jet/tests.list`` whose stimulus is aimed at it, which hits it in the run of section 11, and the hits and the number of tests that hit it, read from the merged coverage database of that run.

========================= ======= =================================== ======================== ===== =====
Cover point               Unit    Description                         Test                     Hits  Tests
========================= ======= =================================== ======================== ===== =====
c_accept_back_to_back     in      Accepts 63 cycles apart             jet_back_to_back_mixed   936   48
c_close_discarded         in      Close discarded for spacing         jet_error_discard        21    7
c_close_enable_cleared    in      Close taken, ENABLE already clear   jet_enable_edges         5     2
c_close_disabled_link     in      Disabled link's frame taken         jet_review_j1            65    5
c_older_discard           in      Older pending frame discarded       jet_older_id             109   9
c_older_discard_tree      in      Older discard, tree order decides   jet_older_id_tree        8     1
c_enable_older            in      Older discard due at ENABLE edge    jet_enable_set_edge      4     2
c_enable_header           in      Header in the ENABLE edge cycle     jet_enable_set_edge      8     2
c_miscount                in      Count field mismatch at tlast       jet_error_count          36    6
c_framing_at_start        in      Framing discard in the start cycle  jet_framing_at_accept    3     1
c_pulse_capacity          in      CAPACITY pulse                      jet_error_capacity       103   7
c_pulse_range             in      RANGE pulse                         jet_error_range_reserved 165   14
c_pulse_framing           in      FRAMING pulse                       jet_error_replaced       338   17
c_pulse_order             in      ORDER pulse                         jet_error_order          45    8
c_pulse_region_flag       in      REGION_FLAG pulse                   jet_review_j4            461   8
c_pulse_discard           in      DISCARD pulse                       jet_error_discard        21    7
c_keep_limit              keep    Candidate past the KEPT limit       jet_kept_rule            25676 34
c_keep_type_masked        keep    Candidate type not in TYPE_MASK     jet_kept_rule            4762  9
c_keep_below_pt_min       keep    Candidate below CANDIDATE_PT_MIN    jet_kept_rule            6543  8
c_keep_phi_turned         keep    Global phi wrapped by a turn        jet_phi_wrap             5057  31
c_keep_carry              keep    Spanning frame carried at start     jet_store_carry          8     2
c_store_carry             store   Spanning frame carried by a store   jet_store_carry          8     2
c_store_carry_write       store   Carry with a write in its cycle     jet_store_carry          2     2
c_seed_in_flight_one      seed    Seed made last cycle covers next    jet_in_flight_seed       847   44
c_seed_in_flight_two      seed    Seed made two cycles back covers    jet_in_flight_seed       727   45
c_seed_ten                seed    Ten seeds made                      jet_seed_eleventh        541   44
c_seed_refused_full       seed    Free candidate refused, ten seeds   jet_seed_eleventh        7577  43
c_seed_limit              seed    SEED_LIMIT reached                  jet_seed_limit           12    4
c_seed_stop_below         seed    Examination stops below SEED_PT_MIN jet_seed_limit           716   47
c_seed_none               seed    Event without a seed                jet_empty_events         80    19
c_node_tie                node    Merge node tie, left taken          jet_equal_pt             11556 49
c_cone_edge_inside        lane    dR^2 = CONE_R2 - 1, inside          jet_cone_edge            85    2
c_cone_edge_outside       lane    dR^2 = CONE_R2, outside             jet_cone_edge            183   1
c_cone_phi_wrap           lane    Inside a cone across phi wrap       jet_phi_wrap             1819  41
c_jet_saturated           cluster Jet pT saturated                    jet_saturation           29    5
c_scalar_saturated        cluster Scalar sum saturated                jet_saturation           71    10
c_met_clamped             cluster MET component clamped               jet_saturation           26    5
c_mht_clamped             cluster MHT component clamped               jet_saturation           13    4
c_mht_ten_jets            cluster MHT of ten jets through lane 0      jet_full_kept            118   24
c_sort_tie                sums    Equal jet pT in the sort            jet_equal_pt             411   39
c_ht_saturated            sums    HT saturated                        jet_saturation           49    10
c_met_magnitude_saturated sums    MET magnitude saturated             jet_saturation           38    7
c_mht_magnitude_saturated sums    MHT magnitude saturated             jet_saturation           35    7
c_cordic_quadrant_1       cordic  X >= 0, Y >= 0, not zero            jet_sums                 503   45
c_cordic_quadrant_2       cordic  X < 0, Y >= 0                       jet_sums                 530   48
c_cordic_quadrant_3       cordic  X < 0, Y < 0                        jet_sums                 521   47
c_cordic_quadrant_4       cordic  X >= 0, Y < 0                       jet_sums                 570   47
c_cordic_zero             cordic  Zero vector                         jet_empty_events         268   30
c_cordic_angle_wrap       cordic  Angle 1,440 turned to 0             jet_angle_edges          6     1
c_commit_accept           csr     Commit at an accept edge            jet_config_boundaries    168   21
c_commit_idle             csr     Commit while idle                   jet_idle_commit          60    51
c_commit_absorbed         csr     COMMIT write absorbed at apply      jet_commit_absorbed      3     1
c_commit_repeated         csr     Second COMMIT while pending         jet_commit_absorbed      4     3
c_refused_pending         csr     Staging write refused, pending      jet_registers            64    3
c_refused_at_apply        csr     Staging write refused at apply      jet_commit_absorbed      1     1
c_refused_cone_r2         csr     CONE_R2 value refused               jet_registers            37    2
c_refused_phi_offset      csr     PHI_OFFSET value refused            jet_registers            126   2
c_address_error           csr     Unmapped address                    jet_registers            174   2
c_access_after_reset      csr     Access completes after reset        jet_apb_after_reset      24    3
c_sticky_set_clear        csr     Sticky set and clear together       jet_sticky_irq           8     1
c_irq                     csr     Interrupt raised                    jet_sticky_irq           53224 41
c_four_events_in_flight   csr     Four events in flight               jet_back_to_back_mixed   2906  41
c_reset_in_flight         csr     Reset with an event in flight       jet_reset_mid_traffic    15    2
c_flag_capacity           out     Event flagged CAPACITY              jet_error_capacity       23    6
c_flag_range              out     Event flagged RANGE                 jet_error_range_type     55    13
c_flag_framing            out     Event flagged FRAMING               jet_error_count          83    16
c_flag_discard            out     Event flagged DISCARD               jet_error_discard        21    7
c_flag_order              out     Event flagged ORDER                 jet_error_order          21    7
c_flag_region_flag        out     Event flagged REGION_FLAG           jet_review_j4            99    7
c_flag_seed_limit         out     Event flagged SEED_LIMIT            jet_seed_limit           12    4
c_flag_saturate           out     Event flagged SATURATE              jet_saturation           71    10
c_flag_none               out     Event with every flag clear         jet_back_to_back_mixed   845   49
c_frame_no_jet            out     Frame without a jet                 jet_empty_events         80    19
c_frame_ten_jets          out     Frame of ten jets                   jet_full_kept            537   44
========================= ======= =================================== ======================== ===== =====

Code coverage
=============

Method
------

``dv/coverage/run_coverage.sh jet [build folder]`` runs the coverage script that every block shares, with the jet engine's settings from ``dv/coverage/jet.conf``, and ``make jet-coverage`` runs ``JOBS`` tests at once. It builds the testbench of ``dv/jet/tb`` with the same sources and options as ``dv/jet/run_test.sh`` at the product size, with the bound checkers of ``dv/jet/checkers``, adds Verilator ``--coverage-line --coverage-user`` and the cover modules, and runs every test of ``dv/jet/tests.list`` with its own coverage file. ``verilator_coverage --write`` merges the files and ``verilator_coverage --annotate`` annotates the sources. ``dv/coverage/coverage_report.py`` counts the files of ``rtl/fu_jet.f`` that match ``rtl/fu_jet_*.v``, so lines, branch arms and exclusions are counted as in the other blocks' reports. The shared ``fu_ram_1r1w.v`` and ``fu_reset_sync.v`` are counted by the correlator's coverage run. Testbench, checker and cover files are never counted.

The run fails below 90 % of lines or of branch arms, when a cover point is never hit, when a test fails that is not listed in ``dv/jet/known_issues.list``, and when a report section cannot be made (a missing tool, file or annotation, an unparsed line of the coverage data, or an exclusion that no longer matches its RTL line).

Exclusions
----------

``dv/jet/coverage/exclusions.txt`` removes code that no simulation can reach, each entry with its reason. The excluded code is given in the table below.

.. list-table:: Coverage exclusions
   :header-rows: 1
   :widths: 45 55

   * - Code
     - Reason
   * - The constant functions ``level_registered``, ``level_entries`` and ``level_first`` of ``fu_jet_seed_tree.v``, ``pass_value`` and ``finish_value`` of ``fu_jet_cluster.v``, ``group_size``, ``region_ordinal``, ``lane_end``, ``ordinal_size``, ``ordinal_table`` and ``serve_table`` of ``fu_jet_cluster_read.v``, and ``angle_total`` of ``fu_jet_sums_cordic.v``
     - Each is called only in localparams, parameter overrides, generate loop bounds or other constant functions, so it runs at elaboration and never in simulation
   * - The inner ``default`` arms of the five full groups of ``fu_jet_trig_table.v``
     - Each of these inner cases lists all 32 values of its 5-bit selector, so its default is unreachable
   * - The pop without a load in the registered head of ``fu_jet_seed_node.v``, the ``else if (node_pop)`` arm with its line and the ``else`` arm that shares its branch point
     - Inside ``fu_jet_seed`` a registered node is popped only while both its inputs hold a head, so every pop loads, as ``fu_jet_seed_tree.sby`` proves at 18 and 3 regions. The ``else`` arm is covered and is excluded only because it shares that branch point

Figures
-------

The figures below were measured by ``make jet-coverage`` (``dv/coverage/run_coverage.sh jet``) over the 52 tests of ``dv/jet/tests.list``, all passing. The exclusions remove 68 lines and 11 branch arms. The report lists the three annotated lines of the excluded arm of ``fu_jet_seed_node.v`` as hit, for review, and no other excluded line. The figures without any exclusion were not worked out for this run.

.. list-table:: Code coverage of rtl/fu_jet_*.v
   :header-rows: 1
   :widths: 40 20 20 20

   * - Measure
     - Covered
     - Total
     - Share
   * - Lines
     - 1,253
     - 1,253
     - 100 %
   * - Branch arms
     - 528
     - 528
     - 100 %
   * - Cover points
     - 74
     - 74
     - 100 %

The pop without a load in the registered head of ``fu_jet_seed_node.v`` empties the head when a node is popped while an input has no head. The proof ``fu_jet_seed_tree.sby`` of ``make jet-formal`` shows that inside ``fu_jet_seed`` every pop finds both inputs with a head, at REGIONS 18 and 3, so the arm is excluded. One assumption of that proof, that the kept counts of an event's bank hold while the merge runs, rests at 18 regions on the bank checker in simulation, because the bank proof runs at 2 and 3 regions.

The default arms of the last group of ``fu_jet_trig_table.v`` and of its outer case are hit, although no kept candidate or jet can select them. Their indices need a phi of 1,440 or more at the lane's table stage. Every kept candidate and every jet has a phi below 1,440, so such a value can only reach a lane that carries no candidate, from a store read register that still holds its random initial value of the simulation. The lane's products are not added in those cycles.

``fu_jet_top.v`` holds only continuous assignments and instances, so it carries no line or branch point. Verilator counts a line only inside a procedural block, a branch arm or a ``?:``, so a continuous assignment without a ``?:`` is not measured by these figures. Every entry of the trigonometric table is hit, although some of those hits may come from the idle lanes above rather than from a candidate or a jet.
