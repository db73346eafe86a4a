=========================
Fusilier-PF test plan
=========================

.. sectnum::

Verification design
===================

Every top-level test drives ``fu_top`` from the SystemVerilog testbench in ``dv/tb``. Behavioral models of the track-finder, calorimeter and vertex links play one scenario file each, an APB host programs both configuration banks and issues the test's register accesses, and a sink model applies the test's tready profile. The scenario file is written by ``dv/tests/gen_cases.py`` from a test definition in ``dv/tests/cases`` and the recipe that it names, so a test is fixed by its recipe and seed.

The testbench writes a log of every input word, APB transfer, reset edge, tready change, output word and irq change. The checker ``dv/model/fu_check.py`` replays that log through the bit-exact transaction-level model and compares every output word, every APB read and the irq level in every cycle with the model, so a sticky bit that rises a cycle early or late fails. The model is written from the interface datasheet alone. A test passes when every event and transfer matches and the model saw the number of closes that the test expects.

Bound SystemVerilog checkers in ``dv/checkers`` carry the handshake, FIFO and schedule assertions of every unit, and they run in every test of the RTL. The gate-level run leaves them out. The hardest units (linker, PUPPI and sorter) also have unit testbenches whose expected values come from the same model, and the RAM wrapper has a random testbench against a behavioral reference.

Power-on window
---------------

Every flop starts with a random value (``--x-initial unique`` and ``+verilator+rand+reset+2``) and keeps it until the first reset has passed both synchronizer stages. The testbench drops ``rst_n`` half a cycle before the first rising edge, so edge 0 is edge A of the interface datasheet's reset section and the outputs are defined from cycle 2. The testbench turns every assertion off at time 0 and on again at the falling edge after edge 1, so the first edge that the assertions sample is edge 2. The logger writes output words, APB completions and irq changes from edge A + 2 of the first reset, and the sink reads ``out_tvalid`` from the same edge. Input words and ``rst_n`` are logged from edge 0. No check starts later than edge 2.

Port-edge monitor
-----------------

A monitor in ``tb_top`` runs in every top-level test and in the throughput and accuracy runs. Every output port of ``fu_top`` (``out_tdata``, ``out_tvalid``, ``out_tlast``, ``apb_prdata``, ``apb_pready``, ``apb_pslverr`` and ``irq``) may change only in the time step of a rising edge of ``clk``, at power-on and at every reset too. The values that the simulator gives at time 0 are not a change. The monitor prints the first 20 other changes with their port, new value and time after the last rising edge, and the test fails at its end when there was any.

A cycle of the testbench lasts 100 time units, so ``rst_n`` can change at any whole percent of a cycle. A RESET line of a scenario gives edge A relative to the event's close, the number of edges that sample ``rst_n`` low, and optionally the percent of the cycle after the preceding rising edge at which ``rst_n`` falls and later rises. Without it ``rst_n`` changes in the time step of that edge, just after it.

Suites and make targets
=======================

The suites below run from the Makefile. The coverage target is described in section 6.

=================== ================================ ==================================================
Target              Script                           Content
=================== ================================ ==================================================
test-model          ``dv/model/test_model.py``       Unit tests of the reference model
test-unit           ``dv/unit/run_unit_tests.sh``    Linker, PUPPI, sorter and RAM wrapper testbenches
test-top            ``dv/tests/run_suite.sh``        Every test of ``dv/tests/tests.list``
test-reduced        ``dv/tests/run_suite.sh``        Every test of ``dv/tests/tests.list`` at the reduced size
accuracy            ``dv/accuracy``                  PUPPI weights against the NumPy float model
coverage            ``dv/coverage/run_coverage.sh``  Line, branch and cover point coverage
=================== ================================ ==================================================

Top-level tests
===============

Normal operation
----------------

The tests below run events that keep the input contract, in barrel mode unless stated.

.. list-table:: Normal operation tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it covers
   * - back_to_back_full
     - 48 events at full occupancy closing every 63 cycles. Banked stores, charged key banks and constant latency at the full rate.
   * - calo_aligned
     - Hadronic and EM words in the same cycles, with equal counts, so both cluster stores are written at once.
   * - saturated
     - 35 neutrals with hard overlap clusters and hard photons in the last EM slots, exactly 32 neutrals, 33 neutrals of equal pT, and every link over capacity. Neutral and candidate truncation and the rank order.
   * - empty_events
     - Empty frames on every link, alone and mixed with full ones, with and without a vertex word.
   * - phi_wrap_edges
     - Link offsets that wrap converted phi both ways in both banks, objects on the span and core edges, raw -512 fields and a bank swap between the two halves.
   * - track_over_cluster
     - Track pT above the cluster energy, sums at the resolution edge, a saturated track sum, muon-linked, pile-up and low-quality tracks on one cluster, and electrons.
   * - puppi_dr_zero
     - Neutrals exactly on their references, at chosen small distances, beyond the 127 clamp, and on a pile-up track.
   * - equal_pt_ties
     - Equal charged keys, equal neutral keys, ties between charged and neutral candidates past 32, and equal dR2 in cluster and muon linking.
   * - random_mix
     - 200 events of random occupancy and spacing with short random sink stalls and a few events without a vertex.

Modes, banks and registers
--------------------------

The tests below exercise the three modes, the reserved mode, the configuration banks and the register map.

.. list-table:: Mode, bank and register tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it covers
   * - endcap_full
     - Endcap events at full occupancy with decoy objects on the EM and muon links, EM-flagged merged clusters and tracks above cluster energy.
   * - endcap_empty
     - Endcap events whose used links are empty while unused links carry objects.
   * - forward_full
     - Forward events over the 32-neutral limit and over 30 references, with hard overlap neutrals and decoy tracks and muons.
   * - forward_empty
     - Forward events with empty calorimeter links.
   * - mode3_header_only
     - Reserved-mode events between normal events, giving header-only events with the MODE flag.
   * - mode_switch_all_orders
     - Back-to-back events through every ordered pair of modes, reserved mode included.
   * - bank_swap_back_to_back
     - Swap requests sampled from 40 cycles before to 62 cycles after a close, STATUS and CONTROL reads, and writes to the bank left by the swap while it is busy and once it is idle.
   * - alternate_large_small
     - 48 events at one close every 63 cycles that alternate an event with every link at its capacity and an event of at most three candidates, so the second PUPPI pass of each large event runs while the next small event is processed. The later clusters of a large event sit on its later tracks, so its second PUPPI block depends on references beyond the first three. Every per-event value differs between neighbours. The event ID differs in every bit from a large event to the small one after it, the mode runs through every ordered pair from a large to a small event, and the bank changes through a swap request in every event, as do both vertex positions and their valid bits, the candidate count and the flags. Forward events carry no valid vertex, so a neighbour's vertex would clear their NO_VERTEX flag.
   * - bank_programming_idle
     - A reset after configuration, then both banks programmed while disabled and empty, and an immediate swap.
   * - apb_busy_banks
     - Reads and writes of every register and table of both banks in traffic, with busy, idle and active banks, partial strobes, unmapped and misaligned addresses.
   * - apb_retire_edge
     - APB transfers sampled in the cycle whose edge retires an event and in the cycle after it.
   * - apb_first_cycle_after_reset
     - APB transfers sampled in the first cycle after each reset, and a transfer under way when the reset is released.
   * - regs_header
     - The C register header compiled and run against the register map.

Errors, contract violations and reset
-------------------------------------

The tests below break the input contract, stall the sink and reset the block in traffic.

.. list-table:: Error, drop rule and reset tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it covers
   * - capacity_track, capacity_hadronic, capacity_em, capacity_muon
     - One link over its capacity, with out-of-range words around the limit, so CAPACITY and RANGE count only kept words.
   * - capacity_vertex
     - Second and third vertex words, in range and out of range.
   * - range_fields
     - Reserved bits, and eta, phi and z0 of -512 on every link, with offsets that map -512 into the span.
   * - range_span
     - Objects on and just past the eta and phi span edges.
   * - silent_track, silent_hadronic, silent_em, silent_muon, silent_vertex
     - One link skips an event, so pending frames with older IDs are discarded and FRAMING is flagged.
   * - lost_tlast_track, lost_tlast_hadronic, lost_tlast_em, lost_tlast_muon, lost_tlast_vertex
     - A frame without tlast followed by the next header on one link.
   * - id_mismatch
     - Event IDs that differ across the links.
   * - header_while_pending
     - New headers while a complete frame is pending, including a header in the cycle of the close.
   * - close_spacing
     - Closes fewer than 63 cycles after the previous accepted close, DISCARD and DISCARD_COUNT.
   * - no_vertex
     - No valid vertex in every mode, and the fallback to the other vertex.
   * - puppi_saturate
     - PUPPI sums at and past 16,777,215.
   * - cluster_sum_saturate
     - Cluster track sums at 262,143 with a gain above one.
   * - sink_short_stalls
     - Short random stalls that stay within SLACK.
   * - sink_slack_edges, sink_slack_edges_0, sink_slack_edges_63
     - Stalls of SLACK and SLACK + 1 cycles and the drop edge of the next event, at SLACK 10, 0 and 63.
   * - sink_long_stalls
     - Stalls longer than one event slot, drops and late presentation.
   * - sink_stall_mix
     - A 400-cycle stall with SLACK 63 over empty and full events, filling the four output slots.
   * - sink_stall_forever
     - tready held low until the drops field saturates at 255, then released.
   * - sink_stall_before_gap
     - A stall past SLACK on the last event before a gap, so OUTPUT_STALL is set without a drop.
   * - enable_mid_frame
     - The enable bit set while frames are open and pending.
   * - enable_close_offsets
     - The enable bit cleared by a write sampled in each cycle from C - 1 to C + 3 of a close, then set in each of those cycles with every frame a lone header in C, so the event closes exactly when the bit is set in C.
   * - enable_close_idle
     - Enable cleared in C, then one swap request or one write to the active bank sampled in C + 3, the earliest after the clear, or in C + 4, with no earlier event in flight. The same accesses sampled in C + 2 or C + 3 after enable is cleared in C - 1, where no close happens and the block is idle.
   * - sticky_rise_cycles
     - Every sticky bit raised alone with only its IRQ_ENABLE bit set, so the irq edge gives the cycle of the rise: capacity and range on an object link and on the vertex link, a lost and a replaced frame, a lone header in C after an open frame whose FRAMING goes to the next event, an older pending ID, a header-only event whose vertex header is the last word and the barrel events around it, stalls of SLACK and SLACK + 1 cycles, and drops. DISCARD_COUNT, DROP_COUNT and EVENT_COUNT are read in three cycles around each edge.
   * - reset_mid_traffic, reset_mid_traffic_seed2
     - Resets whose first cycle in reset, A + 2, falls mid-frame on each link while an earlier event is being emitted, and during APB transfers. The first access after each reset is already under way when the reset comes.
   * - reset_near_close
     - Resets whose first cycle in reset lies at the close edge and in the cycles around it, so the close is taken and kept, taken at edge A + 1 and lost, or never taken.
   * - reset_alone
     - Ten resets of the block alone in traffic, with ``rst_n`` falling at 0, 1, 13, 25, 37, 50, 64, 73, 88 and 99 percent of cycle A. The last word of an output frame is presented in cycle A, in cycle A + 1, where it is still transferred, and in cycle A + 2, where it is cut. The sink holds ``out_tready`` low from before A to after the release, and in another reset up to edge A only, so the held word goes at edge A + 1. A register write and a table write complete with edge A + 1, so the register reads zero after the release and the table entry keeps its value. An access whose setup cycle is A or A + 2 completes at edge R + 3. Two of the resets are pulses that a single edge samples low. The events in flight are lost, and the block is programmed again after each release.

Coverage tests
--------------

The tests below were added for gaps that the coverage run found. They are listed in ``dv/tests/tests.list`` with the other tests, so the suite and the coverage run both run them.

.. list-table:: Coverage tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it covers
   * - puppi_reciprocal_sweep
     - CONE at its 14-bit maximum and one neutral and reference pair in every reciprocal bucket that a dR2 can reach, 252 buckets in 9 events, with pairs on both sides of the cone edge. Reference pT is kept low, so the sums stay below saturation and the emitted weights spread over the sloped part of the logistic table instead of sitting at 255.
   * - neutral_weight_zero
     - WEIGHTED_PT_MIN of zero, so neutrals with a zero sum, or a log2 below LOGISTIC_BASE, are emitted with weight and key zero, alone and past 32 candidates.
   * - both_banks_busy
     - Swaps between back-to-back events, with STATUS reads while events of both banks are in flight, and refused table reads and register writes of the bank left by the swap.

Reduced build
-------------

``make test-reduced`` builds the testbench once at the sizes of the reduced build and runs every test of ``dv/tests/tests.list`` against the model at the same sizes. The sizes are the name and value pairs of ``syn/reduced.mk``, which the Makefile's REDUCED setting, the layout configuration and the gate-level run all read, so no other file spells them. All seven parameters of the interface datasheet's build parameters section are set, PAIR_UNITS, LINK_LANES and CANDIDATES included.

``dv/tests/run_test.sh`` passes the sizes in FU_SIZES to the Verilator build and to ``gen_cases.py``, so every scenario is generated for the reduced capacities. A test fails when its log reports other sizes. The checker takes the sizes from the log, so every output word, APB read and irq level is compared bit-exact with the model at the reduced size, with its kept-neutral limit of 2 x PAIR_UNITS and its CANDIDATES. The tests run JOBS at a time, and ``make test`` and ``make check`` include the target.

The recipes adapt to the sizes. An event that is meant to carry a given number of candidates gets no more than the build keeps and emits, and its stalls and drop edges are timed from that count. The background occupancy of the capacity, range and sticky tests is capped at each link's capacity, so CAPACITY comes only from the link under test. The saturated test places exactly the kept-neutral limit of neutrals and one past it, and the reciprocal sweep places no more pairs in an event than the kept-neutral limit. At the full size none of these caps takes effect.

Truncation
~~~~~~~~~~

A test definition can name header flags that the test must reach (key ``reaches``). The checker then fails the test unless at least one emitted event carries each named flag in the model's result. Every emitted event is also compared with the design, so the design raised the flag in that event too. The tests below name flags. The names hold at the full and the reduced size, and a run at other sizes can miss them. At the reduced size a full event has more clusters than the kept-neutral limit and more candidates than CANDIDATES, so most tests also meet both truncations without naming them.

===================== ===============================================
Test                  Flags it must reach
===================== ===============================================
saturated             NEUTRAL_TRUNC, CANDIDATE_TRUNC
sticky_rise_cycles    NEUTRAL_TRUNC, CANDIDATE_TRUNC
forward_full          NEUTRAL_TRUNC
equal_pt_ties         CANDIDATE_TRUNC
alternate_large_small CAPACITY, RANGE, NO_VERTEX, NEUTRAL_TRUNC, CANDIDATE_TRUNC
===================== ===============================================

Exclusions
~~~~~~~~~~

A recipe that cannot apply at the sizes under test stops the generator with its reason. The suite then prints SKIP with the test name and the reason, and counts the test as skipped, never as passed. The single test of a run that is skipped ends ``run_test.sh`` with status 3. The table below lists the tests that are skipped or apply only in part at the reduced size.

.. list-table:: Reduced-size exclusions
   :header-rows: 1
   :widths: 20 16 64

   * - Test
     - Status
     - Reason
   * - puppi_saturate
     - Skipped
     - One PUPPI term is at most 255^2 x 32,768 >> 11 = 1,040,400, so a sum past 16,777,215 needs 17 references of one neutral. The reduced build keeps fewer tracks than that, and in forward mode a neutral has at most 2 x PAIR_UNITS - 1 other kept neutrals as references. PUPPI_SATURATE cannot rise.
   * - sticky_rise_cycles
     - Runs, one probe unreached
     - The PUPPI_SATURATE probe places 17 references, of which only TRACKS are kept, so the bit does not rise and the probe checks only that irq stays low. The other probes apply.
   * - forward_full
     - Runs, one limit unreached
     - The forward reference limit of 30 lies above the kept-neutral limit, so no kept neutral is ever excluded from the references. Neutral truncation is reached.

Because PUPPI_SATURATE cannot rise at the reduced size, neither make target checks its rise edge at a PAIR_UNITS below 16, which the interface datasheet gives as C + 205 + PAIR_UNITS. The suite's puppi_saturate and sticky_rise_cycles tests pass at that edge with ``FU_SIZES="PAIR_UNITS=9" bash dv/tests/run_test.sh <test>``, which is not part of CI. The throughput, accuracy and coverage runs are at the full size only.

The results below were measured with the command of ``make test-reduced JOBS=2`` from an empty build folder, on 8 cores shared with other builds at a load average of 9 to 11, over the 65 tests of the present suite.

============================= ==========================
Figure                        Result
============================= ==========================
Tests passed                  64 of 65
Tests failed                  0
Tests skipped                 1 (puppi_saturate)
Wall time, build included     72 s
Testbench build               30 s
============================= ==========================

Gate-level run
--------------

``make gate-correlator`` runs ``dv/gate/run_gate.sh`` outside CI, after ``make pnr-synth`` has written the layout flow's synthesized netlist of the whole reduced fu_top. ``make pnr`` lays the correlator out unit by unit, so no routed netlist of the whole top exists, and the gate run takes the synthesized netlist. It makes three checks, and a missing tool, model, netlist or report line fails it. ``make gate`` runs it beside the gate-level runs of the vertex finder and the jet engine, which their test plans describe. The three runs share the cell-model check and the reset steps of ``dv/gate/gate_common.sh`` and the clock, reset and register read of ``dv/gate/fu_gate_reset_host.v``.

The Verilator run takes ``dv/gate/fu_gate_cells.v`` in place of the platform's sequential cell models. The platform models build in Verilator, but there the table primitive of the asynchronous set and reset flip-flop differs from Icarus when one flip-flop feeds another in the same time step, and the netlist then fails from its first event. ``dv/gate/fu_gate_cell_check.v`` drives chains of three of every flip-flop and latch of the platform's sequential file, in Icarus with the platform's models and in Verilator with the project's. The two traces must agree in every value that the platform's model knows.

The table below lists the checks and what each must show.

==================== ================================================================================================
Check                Pass condition
==================== ================================================================================================
Cell models          Both traces complete, every known value equal, at least 47 of 48 outputs known in each sample
Top-level test       back_to_back_full in Verilator with the netlist and the RAM macro models, checked by the model
Reset from X         In Icarus with the platform's models and rst_n low from time 0, out_tvalid, out_tlast, apb_pready,
                     apb_pslverr and irq known at every falling edge from the one after the second rising edge on, a
                     CONFIG_ID read right, and the check failing on the unknown output with each forced to X
==================== ================================================================================================

The reset check finds a control flop left without reset when the flop holds its value through reset, as a valid or an enabled flop does. A control flop whose next value comes only from flops that are reset takes a known value from the clock that runs during reset, and the check cannot tell it from one that is reset. The Verilator test starts every flop at a random value and sees such a fault only when that value shows at an output.

Unit testbenches
================

The unit testbenches below run under ``make test-unit``. Their cases come from generators that call the reference model. The linker, PUPPI and sorter testbenches share their clock, watchdog, case reading, event schedule, status checks and verdict through ``dv/unit/fu_unit_tb_common.svh``, and their generators share the field packing of ``dv/unit/gen_common.py``.

The linker, PUPPI and sorter testbenches also run at the reduced size, as the runs link_reduced, puppi_reduced and sort_reduced of ``dv/unit/run_unit_tests.sh``. Each run reads the ``FU_REDUCED_PARAMS`` line of ``syn/reduced.mk`` and takes the parameters of its unit from it. The same values go to the Verilator build as testbench parameters and to the generator as name and value pairs. A parameter of the unit that the line does not give as a whole number fails the run before anything is built. The table below lists the parameters that each run takes.

.. list-table:: Parameters of the reduced unit runs
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Parameters from ``syn/reduced.mk``
   * - link_reduced
     - TRACKS, HADRONIC, EM, MUONS, LINK_LANES
   * - puppi_reduced
     - TRACKS, HADRONIC, EM, PAIR_UNITS
   * - sort_reduced
     - TRACKS, PAIR_UNITS, CANDIDATES

The unit testbenches and their cases are listed below.

.. list-table:: Unit testbenches
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it covers
   * - link_random, link_mixed, link_directed
     - fu_link against the model's linking, with random and mixed occupancy and directed events at the cut edges, equal dR2 and muon contention, in every mode block of both banks.
   * - link_passes
     - Equal dR2 between clusters that fu_link compares in different passes, hadronic em bits kept across passes, and two muons on one track, with random barrel and endcap events at full occupancy.
   * - link_reduced_random, link_reduced_mixed, link_reduced_directed, link_reduced_passes
     - The same cases at the linker parameters of ``syn/reduced.mk``, where three lanes run two passes of EM clusters and muons and two of hadronic clusters. Directed events name only the objects that the reduced build holds.
   * - link_split_random, link_split_mixed, link_split_directed, link_split_passes
     - The same cases at TRACKS 12, HADRONIC 8, EM 6, MUONS 3 and LINK_LANES 8, where muons 0 and 1 fill the first pass with the EM clusters and muon 2 the second. The passes event puts muons 0 and 2 at equal dR2 on one track, so the muons of different passes contend for it.
   * - puppi_random, puppi_mixed, puppi_directed
     - fu_puppi weights against the model, with random logistic tables, sparse events and pairs at chosen dR2.
   * - puppi_reduced_random, puppi_reduced_mixed, puppi_reduced_directed
     - The PUPPI cases at the TRACKS, HADRONIC + EM neutrals and PAIR_UNITS of ``syn/reduced.mk``, where the kept-neutral limit of 2 x PAIR_UNITS is below the neutral count.
   * - sort_random, sort_mixed, sort_directed
     - fu_sort order and truncation against the model, with descriptors driven only in their strobe cycles.
   * - sort_reduced_random, sort_reduced_mixed, sort_reduced_directed
     - The sorter cases at the TRACKS, PAIR_UNITS and CANDIDATES of ``syn/reduced.mk``, where candidate truncation happens.
   * - ram_wrappers
     - fu_ram_1r1w against a behavioral reference with random traffic, in the flop build and with the macro models. fu_reset_sync with ``rst_n_async`` changing 400 times at random points between rising edges, each level held for zero to five edges, so pulses that no edge or a single edge samples are included. ``rst_n_sync`` must show from just after edge k to edge k + 1 the level sampled at edge k - 1. It is checked just after every edge, mid-cycle, just before every edge and just after every change of ``rst_n_async``, and it must never change away from a rising edge.

Cover points
============

Port cover points
-----------------

The cover points below are concurrent cover properties in ``dv/tb/fu_tb_cover.sv``. They watch only the ports of ``fu_top``, and ``dv/coverage/fu_tb_cover_bind.sv`` binds them into the testbench for the coverage build. The counts come from the merged coverage database. A sticky bit is seen through an APB read of STICKY, which every test makes at its end.

.. list-table:: Port cover points
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Event
     - Reached by
   * - c_flag_capacity, c_flag_range, c_flag_framing, c_flag_mode, c_flag_discard, c_flag_no_vertex, c_flag_neutral_trunc, c_flag_candidate_trunc, c_flag_puppi_saturate
     - An output header carrying the flag
     - capacity_*, range_*, silent_*, mode3_header_only, close_spacing, no_vertex, saturated, equal_pt_ties, puppi_saturate
   * - c_flag_several
     - A header with two or more flags
     - saturated, endcap_full
   * - c_sticky_capacity to c_sticky_output_stall
     - A STICKY read with the bit set, one point per bit
     - the flag tests above, and sink_slack_edges for OUTPUT_DROP and OUTPUT_STALL
   * - c_stall_without_drop
     - A STICKY read with OUTPUT_STALL set and OUTPUT_DROP clear
     - sink_stall_before_gap
   * - c_irq_raised
     - irq high
     - every test that sets a sticky bit
   * - c_mode_barrel, c_mode_endcap, c_mode_forward, c_mode_reserved
     - A header of the mode
     - endcap_full, forward_full, mode3_header_only
   * - c_switch_barrel_endcap and the five other orders of the three modes
     - Two consecutive headers with the two modes
     - mode_switch_all_orders
   * - c_switch_to_reserved, c_switch_from_reserved
     - A reserved-mode header after or before another mode
     - mode3_header_only, mode_switch_all_orders
   * - c_bank_swap_0_to_1, c_bank_swap_1_to_0
     - Two consecutive headers of different banks, a swap at a close
     - bank_swap_back_to_back, phi_wrap_edges, both_banks_busy
   * - c_swap_pending_seen
     - A STATUS read with SWAP_PENDING set
     - bank_swap_back_to_back
   * - c_both_banks_busy
     - A STATUS read with both BUSY bits set
     - both_banks_busy
   * - c_count_zero, c_count_zero_not_reserved, c_count_full
     - A header with 0 candidates, in any mode and in a mode other than reserved, and with 32
     - empty_events, saturated, back_to_back_full
   * - c_equal_pt_tie, c_equal_pt_tie_charged_neutral
     - Consecutive candidates of one event with equal pT, and the same with one charged and one neutral
     - equal_pt_ties, back_to_back_full
   * - c_type_charged_hadron, c_type_electron, c_type_muon, c_type_photon, c_type_neutral_hadron
     - A candidate of the type
     - back_to_back_full
   * - c_neutral_weight_zero, c_neutral_weight_full
     - A neutral candidate of weight 0 and of weight 255
     - neutral_weight_zero, endcap_full
   * - c_sink_stall, c_header_stalled
     - out_tvalid high with out_tready low, and the same on a header
     - random_mix, sink_*
   * - c_late_presentation
     - A header presented in the cycle after the previous event's last word, with no idle cycle
     - sink_slack_edges, sink_long_stalls
   * - c_drop_in_header, c_drops_saturated
     - A header with a nonzero drops field, and with 255
     - sink_slack_edges, sink_stall_forever
   * - c_table_read_refused, c_table_read_done
     - A table read refused with PSLVERR, and one completed
     - apb_busy_banks, both_banks_busy
   * - c_table_write_refused, c_table_write_partial_strobe
     - A refused table write, and one refused for missing strobes
     - apb_busy_banks, regs_header
   * - c_bank_write_refused
     - A refused bank register write
     - bank_swap_back_to_back, apb_busy_banks
   * - c_misaligned_access, c_control_partial_strobe, c_apb_wait_state
     - PSLVERR on a misaligned address, a CONTROL write with partial strobes, and a table read wait state
     - apb_busy_banks, phi_wrap_edges
   * - c_reset_during_emission, c_reset_during_input
     - rst_n asserted while out_tvalid was high, and while a link word was valid
     - reset_mid_traffic, reset_near_close
   * - c_apb_first_cycle_after_reset
     - An APB transfer completing at edge R + 3 after a reset, the earliest
     - apb_first_cycle_after_reset, reset_mid_traffic

Stimulus cover points
---------------------

Some cases of the plan are not visible at the ports, so ``dv/coverage/log_cover.py`` counts them. It replays each log through the reference model with counters around the model's functions. These points say which input situations the suite drove, and the checker's comparison of the outputs says that the block handled them.

.. list-table:: Stimulus cover points
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Situation
     - Reached by
   * - phi_wrap_high, phi_wrap_low
     - Converted phi at +720 or above, and below -720, wrapped
     - phi_wrap_edges
   * - overlap_object
     - A kept object in the overlap margin
     - most tests
   * - link_dr2_zero, link_equal_dr2_tie
     - A track on a cluster, and a track with two clusters at its minimum dR2
     - equal_pt_ties, back_to_back_full
   * - link_delta_clamped
     - A linking dEta or dPhi beyond 127, clamped
     - most tests
   * - muon_contention
     - Two muons taking one track
     - equal_pt_ties, back_to_back_full
   * - track_sum_over_raw, cluster_sum_saturated
     - Linked track pT above the cluster's raw pT, and a track sum at 262,143
     - track_over_cluster, cluster_sum_saturate
   * - quality_cut_removed, vertex_fallback
     - A track below QUALITY_MIN, and an invalid selected vertex with a valid other vertex
     - back_to_back_full, no_vertex
   * - puppi_dr2_zero, puppi_dr2_below_32
     - A PUPPI pair inside the cone at dR2 0, and at dR2 1 to 31
     - puppi_dr_zero
   * - forward_reference_limit
     - A forward event with more than 30 neutrals
     - forward_full

Code coverage
=============

Method
------

``dv/coverage/run_coverage.sh correlator`` reads its settings from ``dv/coverage/correlator.conf``. It builds the testbench with Verilator ``--coverage-line --coverage-user`` and the cover point module bound in, runs every test of ``tests.list`` with its own coverage file, merges the files with ``verilator_coverage --write`` and annotates the sources with ``verilator_coverage --annotate-min 1``. ``dv/coverage/coverage_report.py`` then counts the files of ``rtl/fu.f`` only. Testbench and checker files are never counted.

A line counts when the annotation gives it a hit count, which Verilator does for every line inside an instrumented statement block, branch arm or case item. It is covered when at least one point attached to it was hit. A branch arm is every Verilator point that is not a plain block. These are the if and else arms, the arms of every ?: operator, every case item and the elsif arms. An arm is identified by file, line, column and kind, its counts are summed over all instances of the module, and it is covered when the sum is above zero. Continuous assignments without a ?: carry no point, so ``fu_top.v`` and ``fu_csr_mode_fields.v`` have none.

The target fails below 90 % of lines or branches, when a test fails, when a cover point of section 5 is never hit, when the coverage data or annotation of a file is missing or stale, and when an exclusion does not match its RTL line.

Exclusions
----------

``dv/coverage/exclusions.txt`` removes code that no test can reach, each entry with its reason. Each entry names a line by its text, so it follows the RTL when lines move and fails when the text changes. The classes of exclusion are listed below.

================================ ========================================================================
Class                            Reason
================================ ========================================================================
Constant functions               Called only in localparams, so they run at elaboration and never in simulation
Full-case defaults               The case lists every value of its selector
HADRONIC = 0 arm in fu_esum      Taken only in a build without hadronic clusters
Reciprocal table entries         No sum of two squares of deltas up to 127 lies in the entry's dR2 bucket
================================ ========================================================================

Note that the table lookup in fu_puppi is evaluated for pairs that the cone or an absent object masks, so some excluded reciprocal entries show hits. The report lists these hits, and the exclusion stands because no pair that adds to a sum can select them.

Results
-------

The figures below were measured by ``make coverage`` (``dv/coverage/run_coverage.sh correlator``) in the CI run of ``make check``, over the 65 tests of ``tests.list``, all passing. The exclusions remove 164 annotated lines and 84 branch arms.

============================== ========================= =========================
Scope                          Lines                     Branch arms
============================== ========================= =========================
RTL, with exclusions           100 % (1,836 of 1,836)    100 % (966 of 966)
Every file, with exclusions    100 %                     100 %
============================== ========================= =========================

Every port cover point and every stimulus cover point was hit, 81 in all.
