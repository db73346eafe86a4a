=======================================
Fusilier-PF vertex finder formal proofs
=======================================

.. sectnum::

Method
======

The formal proofs of the vertex finder cover the two places where a fault would lose or double-count a track without changing the schedule: the read-modify-write of each partial histogram, and the ownership of the two histogram banks between the link side and the merge. A third proof shows a surviving mutant of the peak search equivalent to the design (section 4). Each proof is a SymbiYosys job in ``dv/vtx/formal``, except the mutant proof, whose job file lies with the mutant table. Its harness instantiates the units, drives every input that the neighbouring units drive as a free input, and states each property as an immediate assertion. Yosys reads the RTL and the harness through ``read_slang``, and the harness reads unit internals by hierarchical name.

A proof runs in one of three modes. In prove mode with smtbmc the properties hold in every reachable state, shown by k-induction at the stated depth. In prove mode with abc pdr they hold in every reachable state with no bound. In cover mode every cover point is reached within the stated depth from reset, which shows that the states the properties speak about occur.

``make vtx-formal`` runs every ``.sby`` file in ``dv/vtx/formal`` with the correlator's script, ``dv/formal/run_formal.sh <build> dv/vtx/formal``, up to four at once (``FORMAL_JOBS``), the deepest first, prints one line per proof with its mode, bound, engine, result and run time, and ends with ``formal: N passed, M failed``. A proof that fails, errors, ends undecided or passes its time limit of 1,800 s (``FORMAL_TIMEOUT``) counts as failed, and so does a cover point that is not reached.

The times in the tables are those of one run of ``dv/formal/run_formal.sh <build> dv/vtx/formal`` with ``FORMAL_JOBS=2``, which is what ``make vtx-formal JOBS=2`` runs, on a machine of 8 cores shared with a layout and other builds, 83 s of wall time in all. They vary with the machine and its load.

Partial histogram
=================

Harness
-------

``fu_formal_vtx_hist`` instantiates one ``fu_vtx_hist`` with the flop build of ``fu_ram_1r1w``, which is what builds without ``FU_ASAP7_MACROS``. The unit has no size parameter, so both banks are full size (52 words of 60 bits). Instead of a model of the whole RAM the harness keeps a shadow of one tracked bin in each bank. The tracked word and lane are free inputs held from the first cycle, so the proof holds for every word and lane, including the four lanes past bin 255 in word 51.

The shadow of a bank is cleared by a header in that bank and takes every selected track of the tracked bin at the histogram stage with the datasheet's rule, the weight min(pT, PT_CAP) >> 1 added and the sum limited to 4,095. A track lands one cycle later unless a header of its bank follows it, and the saturation model of each bank is set by every update that lands and saturates, and cleared by a header.

Properties
----------

The properties of the partial histogram proof are listed below. The proof shows each of them for every tracked bin.

.. list-table:: Partial histogram proof
   :header-rows: 1
   :widths: 40 12 14 10 8 8

   * - Property
     - Harness
     - Method
     - Depth
     - Result
     - Time
   * - ``a_read_matches_shadow``: a merge read of the tracked word returns, in the next cycle, the shadow of its bank in the tracked lane. No update is lost or counted twice, and a word that is not touched reads as zero.
     - fu_formal_vtx_hist
     - prove, smtbmc yices, k-induction
     - 4
     - pass
     - 22 s
   * - ``a_saturate_matches_model``: both saturation flags equal the model in every cycle.
     - fu_formal_vtx_hist
     - prove, smtbmc yices, k-induction
     - 4
     - pass
     - 22 s
   * - ``a_no_read_during_write``: no bank is read at the word that it writes with the same edge, whose result is undefined in the macro.
     - fu_formal_vtx_hist
     - prove, smtbmc yices, k-induction
     - 4
     - pass
     - 22 s
   * - ``a_op_valid``, ``a_op_fields``, ``a_stored0``, ``a_stored1``, ``a_written``, ``a_written_saturate``, ``a_forward``, ``a_op_read``: the update in H1, the stored value of the tracked bin in each bank, the word that H1 writes, the forwarding register and the RAM read data follow the shadow. They make the proof inductive.
     - fu_formal_vtx_hist
     - prove, smtbmc yices, k-induction
     - 4
     - pass
     - 22 s
   * - Cover points: the same bin in consecutive cycles taken from the forwarding register, an update in flight over a bank flip, a header cancelling an update of its bank and one of the other bank landing, a read of a partial and of a saturated bin, and a read while the other bank is written.
     - fu_formal_vtx_hist
     - cover, smtbmc yices
     - 12
     - all reached by step 4
     - 3 s

Whether an update of a bin other than the tracked one saturates is taken from the unit's own carry when the saturation model is formed. ``a_written_saturate`` holds that carry to the shadow for the tracked bin, and since the tracked bin is free this holds for every bin.

Environment
-----------

The harness constrains only what fu_vtx_in and fu_vtx_merge guarantee. The bank ownership proof asserts each of these assumptions at the top, so none is left open.

.. list-table:: Assumptions of the partial histogram proof
   :header-rows: 1
   :widths: 40 60

   * - Assumption
     - Where it is discharged
   * - Reset in the first cycle, then ``rst_n`` free
     - No further constraint, every later reset sequence is included
   * - A track and a header are never at the histogram stage together
     - ``a_header_object_exclusive`` of the bank ownership proof
   * - A track names a bin below 256 and a lane below 5
     - ``a_object_bin`` of the bank ownership proof
   * - The merge reads a word below 52 of the bank that is not filled, and that bank has no selected track in H1
     - ``a_merge_not_fill``, ``a_merge_when_due`` and ``a_read_no_write_pending`` of the bank ownership proof
   * - ``in_fill_bank``, the track fields and the configuration are free in every cycle
     - No constraint, so a bank may flip in any cycle

Bank ownership
==============

Harness
-------

``fu_formal_vtx_bank`` instantiates ``fu_vtx_top`` with OUTPUT_LINKS = 1, so the proof runs on the top level's own wiring of ``fu_vtx_in``, one ``fu_vtx_hist`` per link and ``fu_vtx_merge``. The proof script cuts the eight register file outputs of the top level (``u_top.csr_*``) to free values and checks that there are exactly eight. The APB port is tied off, and fu_vtx_peak, fu_vtx_centroid, fu_vtx_out and the register file have no load after the cut, so Yosys removes them. The track links, ENABLE and every configuration field are therefore free in every cycle. The stages of the reset synchronizer have no reset and start from any value, so ``rst_n`` is held low at the edges ending cycles 0 and 1 and is free after them. Every flop holds its reset value from cycle 2, and the properties are checked from that cycle on, wherever the units are out of reset. The units see the top level's synchronized reset. The set strobe of ENABLE is high in the first cycle with ENABLE set, and ENABLE is low in reset, as the register file drives them. The RAM read ports are cut to free values (``cutpoint``), so the proof holds for any histogram data. No property depends on the data.

The harness keeps three small models. A bank is owned by an accepted event from its accept edge to the merge read of its last word. An epoch counts the accepted closes at the edge where the frames are taken, each frame carries the epoch of its header, and each word reaching the histogram stage carries the epoch of the frame that kept it. The update issued at the histogram stage is kept for one cycle with its bank and word.

Properties
----------

The properties of the bank ownership proof are listed below. The same harness is proved at two sizes, TRACK_LINKS = 2 with LINK_TRACKS = 2 (``fu_vtx_bank``), and TRACK_LINKS = 5 with LINK_TRACKS = 48 (``fu_vtx_bank_links5``). A run of the same harness at TRACK_LINKS = 18 outside the suite (``sby`` on a copy of ``fu_vtx_bank_links5.sby`` with ``-G TRACK_LINKS=18``) passed in 221 s, which is too long for every CI run, so the suite keeps the five-link size, where the newest-ID tree already has an odd entry that passes a level unchanged.

.. list-table:: Bank ownership proof
   :header-rows: 1
   :widths: 40 12 14 10 8 8

   * - Property
     - Harness
     - Method
     - Depth
     - Result
     - Time
   * - ``a_merge_not_fill``: the merge never reads the fill bank.
     - fu_formal_vtx_bank
     - prove, abc pdr
     - unbounded
     - pass
     - 55 s at 2 links, 58 s at 5 links
   * - ``a_read_no_write_pending``: while the merge reads, no link has an update in H1 for the bank that it reads.
     - fu_formal_vtx_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_write_issued``, ``a_issued_lands``: every write lands in the bank and word that its update was issued for at the histogram stage, exactly once, unless a header of the same bank cancels it.
     - fu_formal_vtx_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_merge_owned``, ``a_no_write_owned``, ``a_no_clear_owned``, ``a_released``: the merge reads only an owned bank, and from the cycle after its accept edge. An owned bank takes no write after that cycle and no header clear, and it is released by cycle 54 after the accept.
     - fu_formal_vtx_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_merge_schedule``, ``a_merge_word``: the merge reads exactly in cycles C + 6 to C + 57, word w in C + 6 + w, from the bank of the accepted event.
     - fu_formal_vtx_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_word_epoch``, ``a_frame_epoch``, ``a_fill_epoch``, ``a_close_bank``: every track and header reaches the histogram stage while the fill bank is the bank of its frame's epoch, a live frame always belongs to the current epoch, and the close descriptor names the bank of the frames that it took. Every track of an accepted event therefore lands in the bank that the merge reads for it.
     - fu_formal_vtx_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_header_object_exclusive``, ``a_object_bin``: the inputs that the partial histogram proof assumes.
     - fu_formal_vtx_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - Cover points: a bank flip with an update in flight, a merge read while another link writes the other bank, a second flip and a second flip with an update in flight, a close discarded for spacing after an accepted one, and a header at the histogram stage in the accept cycle.
     - fu_formal_vtx_bank
     - cover, smtbmc yices, 2 links
     - 80
     - all reached, the second flip at step 70
     - 27 s

Together the two proofs give the data property of the histogram. The partial histogram proof shows that each link's bank holds the exact saturated sums of the tracks issued to it since its last header, for every sequence of inputs that the bank ownership proof shows fu_vtx_in and fu_vtx_merge produce. The bank ownership proof shows that those tracks are the tracks of the event that the merge reads, that all of them land before the first read, and that nothing writes or clears the bank until the last read.

Window limit of the peak search
===============================

Harness
-------

Mutant v34 of ``dv/vtx/mutants/mutants.tsv`` computes the last window position of fu_vtx_peak, 256 - W, as W - 256, which is 256 + W in nine bits, so the sums above 256 - W are no longer forced to zero. This proof shows that the mutant and the unchanged unit give the same outputs under the two conditions that the design keeps, so no test can kill it.

``fu_formal_vtx_peak_miter`` in ``dv/vtx/formal`` instantiates fu_vtx_peak twice on the same free inputs. A library map in the job file gives the unchanged ``fu_vtx_peak.v`` and the mutant copy a library each, and a configuration, also in the job file, takes ``u_gold`` from the first and ``u_gate`` from the second. Both copies keep their module name, and the harness reads the registers of both by hierarchical name. The group strobes and bins, the event descriptor and ``rst_n`` after a reset in the first cycle are free in every cycle. The harness makes the two assumptions listed below and no other.

.. list-table:: Assumptions of the mutant v34 proof
   :header-rows: 1
   :widths: 40 60

   * - Assumption
     - Where it comes from
   * - ``merge_window`` is at most 4
     - The WINDOW register refuses a write of a larger value (interface datasheet, Registers)
   * - Every bin that the unit places at position 256 or above is zero. Lane l of the group that the unit takes as group g lies at position 5g + l
     - In the schedule these are bins 256 to 259 of the last group, which no link writes and which the peak checker asserts (``a_tail_bins_zero``). The framing is free in the harness, so a group past the last one lies at 260 or above and is held to the same rule

Properties
----------

The properties of the mutant proof are listed below.

.. list-table:: Mutant v34 proof
   :header-rows: 1
   :widths: 40 12 14 10 8 8

   * - Property
     - Harness
     - Method
     - Depth
     - Result
     - Time
   * - ``a_done_equal``, ``a_valid_equal``: ``peak_done`` and ``peak_valid`` of the two copies are equal in every cycle after the first.
     - fu_formal_vtx_peak_miter
     - prove, smtbmc yices, k-induction
     - 8
     - pass
     - 144 s
   * - ``a_outputs_equal``: every other output of the two copies is equal from the first result load on. Before it the result registers, which have no reset, hold unrelated values in the two copies.
     - fu_formal_vtx_peak_miter
     - prove, smtbmc yices, k-induction
     - 8
     - pass
     - as above
   * - ``a_phase_equal``, ``a_event_equal``, ``a_event_window``, ``a_idle_before_start``, ``a_top_sum_equal``, ``a_top0_equal``, ``a_top1_equal``, ``a_bins_s1_equal`` to ``a_bins_s3_equal``, ``a_sums_s1_equal``, ``a_sums_s2_equal``, ``a_rise_equal``, ``a_left_pass_equal``, ``a_bin_s1_absent`` to ``a_bin_s3_absent``: every register of the two copies is equal once it has been loaded, except the window sums and the rises formed from them at positions 253 to 260, and no bin in the pipeline lies at 256 or above. They make the proof inductive.
     - fu_formal_vtx_peak_miter
     - prove, smtbmc yices, k-induction
     - 8
     - pass
     - as above

The proof runs in ``make vtx-mutants`` rather than in ``make vtx-formal``, because it needs the mutant copy. When v34 survives its test, ``dv/mutants/run_mutants.sh`` runs ``dv/vtx/mutants/v34.sby`` in ``<build>/mutants/v34/sby`` with the unchanged copy in ``gold/`` and the mutant's ``rtl/`` in ``gate/``, and counts the mutant as proved equivalent only when SymbiYosys ends in prove mode with ``DONE (PASS, rc=0)``. The time in the table is that of a run of ``dv/mutants/run_mutants.sh -j 1`` with a table of the v34 row alone and the vertex finder's waivers, open list, proofs and runner, on a machine of 8 cores shared with a layout and other builds.

A bounded run of the same miter without the assumption on bins at 256 or above and without the strengthening properties (mode bmc, depth 64, outside the suite) found outputs of the two copies that differ at step 60. The harness therefore sees the mutant, and the assumption is needed.

Limits
======

The proofs leave the following to simulation.

* The partial histogram proof uses the flop RAM. The macro path of ``fu_ram_1r1w`` (``FU_ASAP7_MACROS``) is not in any proof, and ``a_no_read_during_write`` stands for its undefined read-during-write result.
* The bank ownership proof cuts the RAM read data, so the adder trees, the merge group outputs, the event descriptor fields other than the bank, and the HIST_SATURATE flag of the merge are not proved.
* The outputs of fu_vtx_csr are cut. ENABLE and the configuration are free in every cycle, which includes every sequence the register file can drive. The staging and commit rules are not proved.
* The units see the synchronized reset of fu_vtx_top, which is low for as many cycles as ``rst_n`` is sampled low. The bank ownership proof therefore includes unit resets of every length from one cycle, as the design has them. The proof starts from the state that the first reset leaves and says nothing of the cycles before it.
* fu_vtx_peak has only the proof that mutant v34 is equivalent to it, which shows nothing of its own function. fu_vtx_centroid, fu_vtx_out and fu_vtx_csr have no proof.
* The bank ownership proof holds at TRACK_LINKS = 2 and 5 in the suite, and at 18 in one run outside it, with OUTPUT_LINKS = 1. OUTPUT_LINKS does not reach the histogram path.

Simulation checkers
===================

Each proof of the histogram is restated as concurrent assertions in a checker that binds into the design. The mutant proof compares two copies of one unit and has no simulation form. ``dv/vtx/run_test.sh`` builds the two files into the testbench with the checkers of ``dv/vtx/checkers``. The histogram checker keeps a shadow of every bin of both banks rather than one tracked bin. The bank checker is bound into fu_vtx_top and reads its units by name, with the ownership and epoch models of the proof, and it states the merge schedule with sequences (``in_accept |-> ##3`` the first read, then one word per cycle). With both bound next to the checkers of ``dv/vtx/checkers``, the 50 tests of ``dv/vtx/tests.list`` ran without an assertion failure and passed the model check.

.. list-table:: Concurrent checkers
   :header-rows: 1
   :widths: 32 18 50

   * - File
     - Bound into
     - Properties
   * - fu_formal_vtx_hist_sva.sv
     - fu_vtx_hist
     - The partial histogram proof over every bin, with the input rules of its environment.
   * - fu_formal_vtx_bank_sva.sv
     - fu_vtx_top
     - The bank ownership proof, run in simulation at the full link count.
