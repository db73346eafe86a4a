=========================
Fusilier-PF design review
=========================

.. sectnum::

Findings
========

The plan was reviewed before design work by reviewers who had no part in it. Each finding below names the failing case, its severity, the fix now in the design, and the test or run that covers it. Test names are those of ``dv/tests/tests.list`` and run under ``make test``.

.. list-table:: Findings of the plan review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test
   * - 1
     - The charged sort keys of event k live from about C+45 to the merge near C+250, so events k+1 to k+3 overwrite them when only two key banks exist. Every event at the full rate comes out wrong.
     - critical
     - Charged blocks are sorted and merged on arrival into one ordered list in a four-bank key store.
     - back_to_back_full
   * - 2
     - fu_pv needs event k's vertex z near C+40, while the next event's vertex frame can arrive from C+1 and no store kept it. Charged candidates are classified against the wrong vertex.
     - critical
     - The vertex positions and valid bits travel in the event descriptor.
     - back_to_back_full, random_mix
   * - 3
     - Hadronic and EM words arrive in the same cycle and one shared cluster store, a one-write macro, gets two writes. A cluster is lost in normal barrel traffic.
     - critical
     - Separate hadronic and EM cluster stores.
     - calo_aligned
   * - 4
     - A link skips one event. Under a rule that waits for matching IDs no event ever closes again. A reset released in mid-frame reaches the same state.
     - critical
     - One pending frame per link, replaced by a newer header, and pending frames older than the newest ID are discarded at once.
     - silent_track, silent_hadronic, silent_em, silent_muon, silent_vertex, reset_mid_traffic, reset_near_close
   * - 5
     - An endcap track links to a merged cluster with the EM flag, but the flag lived only in fu_esum's store, read after fu_pv typed the candidate. The electron is emitted as a charged hadron.
     - major
     - Lanes hold the EM flag and per-track results carry an EM-linked bit.
     - endcap_full
   * - 6
     - In endcap mode the EM link carries clusters, or in forward mode the track link carries tracks, and only fu_link masked them. They reached the sums and the output.
     - major
     - fu_in zeroes the object counts of the links the mode does not use, so every unit ignores them.
     - endcap_full, forward_full, mode_switch_all_orders
   * - 7
     - Forward references come from the neutral list, which held no pT squared. No forward weight could be computed.
     - major
     - fu_puppi squares every reference on its input with one shared squarer.
     - forward_full, make accuracy (forward samples against the NumPy float model)
   * - 8
     - The sink holds tready low for 400 cycles with SLACK 63, and header-only events wait for their deadlines while later events arrive. Three output slots overflow.
     - major
     - Four output slots, candidates in one 128 x 64 RAM and headers in flops.
     - sink_stall_mix, sink_stall_forever
   * - 9
     - A barrel event with 35 residuals. An index-ordered cap of 32 dropped the last EM clusters, one a hard photon, while overlap neutrals that are never emitted kept their slots.
     - major
     - All 35 are listed. A five-entry tracker ranks overlap lowest, then by pT, then by position, and the lowest beyond 32 are discarded and flagged.
     - saturated
   * - 10
     - After reset no close had latched a bank, and writes to the active bank were refused, so the tables could never be programmed before enable.
     - major
     - While disabled and empty both banks are writable and a swap is immediate.
     - every top-level test programs both banks before enable
   * - 11
     - A track frame loses its tlast and the next header is read as a track, so event k is emitted with event k+1's tracks and no flag.
     - major
     - Bit 63 marks header words, and a header inside an open frame is a framing error.
     - lost_tlast_track, lost_tlast_hadronic, lost_tlast_em, lost_tlast_muon, lost_tlast_vertex
   * - 12
     - An APB read of a table in the active bank competes with fu_esum or fu_puppi for the table's one read port.
     - minor
     - Table reads of a busy bank return PSLVERR.
     - apb_busy_banks, apb_retire_edge, and an assertion in fu_csr_checker
   * - 13
     - Barrel linking needs 30 x 39 = 1,170 pairs per event, and ten comparators give 630 pair slots in 63 cycles.
     - major
     - Twenty dR2 lanes in two passes of 30 tracks, 1,200 pair slots.
     - back_to_back_full, make synth

Second review
=============

A second reading of the plan against the requirements found the cases below. Each held for the plan as written.

.. list-table:: Findings of the second review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test
   * - 14
     - Links run while the block is disabled. Setting enable after part of an event arrived closes that event with mixed geometry, or closes a pending event late, so the next legal event is discarded as early.
     - major
     - Setting enable discards every open and pending frame, and each link waits for its next header. The 63-cycle spacing counts across the disabled period, so a pending event can no longer close late and push the next one out.
     - enable_mid_frame
   * - 15
     - Up to 30 tracks of 65,535 can link to one cluster, and an 18-bit sum that wraps turns five saturated tracks into a false neutral of 13,111 LSB.
     - major
     - The cluster track sum saturates at 262,143.
     - cluster_sum_saturate
   * - 16
     - A stall longer than SLACK delays a committed event, and the next event is still presented within its slack, so no error is set although the sink held the link four times longer than allowed.
     - major
     - OUTPUT_STALL is set when one event is held more than SLACK cycles in total, whether or not a later event is dropped.
     - sink_stall_before_gap, sink_slack_edges
   * - 17
     - The first neutral block of event k is written near C+175 and read until the merge near C+270, so the next event's first block overwrites it when only one bank exists.
     - major
     - The neutral block keys have two banks selected per event, and a bound assertion checks that no bank is written before its merge has ended.
     - back_to_back_full with fu_sort_checker

Review of the scalable build
============================

The units were later made to scale with the top's parameters for the reduced build of the layout flow, and the vertex finder's units were reworked for area. That plan was reviewed by a reviewer who had no part in it, with the requirements, the datasheet and the plan. The reviewer found nothing that fails in the vertex finder. The correlator findings are listed below.

.. list-table:: Findings of the review of the scalable build
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test
   * - 18
     - The reference count holds only until the next ``pv_done`` at T0+135 and the keep and reference masks until the next ``esum_done`` at T0+179, while the second PUPPI pass still runs. At the full rate an event of 20 primary tracks followed by one of 3 would weigh its second block against 3 references.
     - major
     - fu_puppi copies the reference count at ``esum_done`` and both masks when it loads the event. The RTL did so already, and the plan now says so.
     - alternate_large_small at both sizes, which alternates events at every link's capacity with events of at most three candidates at one close every 63 cycles, and back_to_back_full and forward_full.
   * - 19
     - The sorter's phase table gave neutral block 1 as sorted at its load cycle, so the final merge would read it two or three cycles before its last stage.
     - major
     - The table named the load as the sort. The merge compares against block 1 only from the cycle after the sorted block is copied to its hold register, and the table now lists both cycles.
     - equal_pt_ties, random_mix at both sizes, the sorter unit tests and the fu_sort_block proofs
   * - 20
     - A slot of CANDIDATES words cannot hold a header and CANDIDATES candidates, and a header written at ``sort_start`` would miss the drops counted while it waits.
     - major
     - The buffer holds candidate words only. The header is built from the slot's registers and the drop counter when it is loaded into the output registers. The RTL did so already, and the plan now says so.
     - saturated, sink_long_stalls, sink_stall_mix
   * - 21
     - A block size of half of TRACKS rounded down leaves one track of an odd TRACKS unsorted.
     - major
     - B is the smallest power of two with 2B at least TRACKS, as the RTL computes it. The plan's wording is corrected.
     - None at an odd TRACKS. The suites run the sorter at TRACKS 30 and 8.
   * - 22
     - The esum tracker depth NEUTRALS less the smaller limit is zero or negative when the lists never drop a neutral.
     - minor
     - The tracker keeps one entry in that case and drops nothing.
     - None in CI
   * - 23
     - CANDIDATES 33 to 49 and LINK_LANES 21 to 32 passed the units' checks, though the datasheet does not support them, and CANDIDATES 49 would read the output buffer in the cycle it is written.
     - minor
     - fu_top stops elaboration outside the datasheet's ranges, at a missing module named for the parameter.
     - None in CI. Verilator and slang stop at CANDIDATES 33 and LINK_LANES 21.

Vertex finder
=============

The vertex finder's plan was reviewed before its design work by a reviewer who had no part in it, with the requirements, the plan and the correlator's datasheet. Each finding below names the failing case, its severity, the fix now in the design, and the test or run that covers it. Test names are those of ``dv/vtx/tests.list`` and run under ``make vtx-test-top``, except vtx_review_two_modes, which ``make vtx-two-modes`` runs, and the proofs of ``make vtx-formal``.

.. list-table:: Findings of the vertex finder plan review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test
   * - V1
     - At W = 1 a peak test without neighbours makes every non-empty bin a peak. A hard scatter split over bins 152 (120) and 153 (200) gives both vertices, and the pile-up vertex at bin 60 (80) is lost.
     - major
     - The peak test compares the neighbours at d = 1 to W, so two peaks are at least W + 1 apart.
     - vtx_review_window1_split, vtx_window1, vtx_window2, vtx_window3, vtx_window4
   * - V2
     - The accept decision comes at C + 3, so the histogram stage runs at least three cycles behind the ports. The last track's write then lands after the merge has read word 0, or both need the one read port, and a write in flight at the flip goes to the wrong bank.
     - critical
     - Every read-modify-write stage carries its bank, the merge starts at C + 6 after the last write has landed, and a header's clear cancels only the in-flight writes of its own bank.
     - vtx_review_last_word_edges with the bound checkers of fu_vtx_hist, the fu_vtx_hist and fu_vtx_bank proofs
   * - V3
     - A COMMIT applied at close k changes PT_CAP while tracks of event k + 1 have already passed the ports with the old cap, and a rule of "captured at the close" mixes two copies in one event.
     - major
     - An event uses the copy made active at the previous accepted close. Selection and weight are formed at the histogram stage after the flip, and the back-end fields are captured at the accept edge before a commit at that edge.
     - vtx_review_commit_fields
   * - V4
     - One OUTPUT_MODE in the output header cannot feed barrel and endcap correlators from one vertex finder, so endcap regions would run in barrel mode.
     - major
     - Three output links carry the same frames, each with its own OUTPUT_MODE.
     - vtx_review_two_modes

Jet and missing-energy engine
=============================

The jet engine's plan was reviewed before its design work by a reviewer who had no part in it, with the requirements, the plan and the datasheets of the correlator and the vertex finder. The reviewer worked cases through the plan and synthesized small building blocks to check the budget. The bank lifetimes, the seed double-buffering, the clustering read order, the in-flight seed test, the phi wrap, the cone edge and the equivalence of the single pass with the iterative seeded cone held. Each finding below names the failing case, its severity, the fix now in the design, and the test or run that covers it. Test names are those of ``dv/jet/tests.list`` and run under ``make jet-test-top`` and ``make jet-test-reduced``.

.. list-table:: Findings of the jet engine plan review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test
   * - J1
     - REGION_ENABLE bit 17 is cleared by a COMMIT at event 3's accept after region 17 kept 8 candidates in every bank. Region 17 sends no header any more, so its kept counts are never cleared, and events 4, 5 and on take the region-17 candidates of events 0 to 3 into seeds, jets and MET without a flag.
     - critical
     - Every accepted close clears the kept counts of the new fill bank on every region before any word of the next frames reaches the store stage, and a region disabled for the event, by the mask captured at its accept edge, contributes nothing.
     - jet_review_j1, and the bank proof fu_jet_bank of ``make jet-formal``
   * - J2
     - The cell tally of measured blocks (cone unit 577 cells, 16 x 16 multiply 1,207, sine table port 595) over 50 cone units, 8 multipliers, 8 table ports, the input side and the merge buffers came to about 58,700 before the accumulators, sorter, CORDIC, registers and output, against 60,000. Flip-flops came to about 11,400 before the registers, against 12,000.
     - major
     - Ten jets instead of twelve (30 clustering and 10 seeding cone units), MHT on MET lane 0 between passes, a budget per unit checked by synthesizing each unit alone, and targets of 65,000 cells and 14,000 flip-flops set before design.
     - ``make jet-synth`` and each unit synthesized alone. The cell target is missed, see the README's known issues
   * - J3
     - A COMMIT that enables region 5 applies at C + 3 while region 5's header of event k + 1 arrived at C + 1 under the old copy and was ignored, so event k + 1 never closes and FRAMING is raised on valid input. Disabling a region mid-frame leaves a frame open, and enabling it again reports a lost ``tlast``.
     - minor
     - Frames are tracked on every link at all times. REGION_ENABLE gates only the close condition, the older-ID rule and the use of candidates. A frame that spans an accept edge on a disabled link keeps its candidates.
     - jet_review_j3
   * - J4
     - REGION_FLAG was set by any correlator flag, and CANDIDATE_TRUNC, NEUTRAL_TRUNC and PUPPI_SATURATE are raised by routine full events, so the sticky bit and the interrupt fire on nearly every event and hide real upstream errors.
     - minor
     - REGION_FLAG_MASK selects the correlator flags that count, by default its CAPACITY, RANGE, FRAMING and DISCARD flags.
     - jet_review_j4
   * - J5
     - With REGION_ENABLE all zero the close condition holds with no frame, so an event with no defined ID closes every 63 cycles.
     - minor
     - No event closes while REGION_ENABLE is zero.
     - jet_review_j5

Reset of one block alone
========================

The finding below lies between blocks that feed each other on one clock, each with its own ``rst_n``, and holds for all three block tops, which share the reset synchronizer. reset_alone runs under ``make test``, vtx_reset_alone under ``make vtx-test-top`` and jet_reset_alone under ``make jet-test-top``.

.. list-table:: Finding between blocks
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test
   * - B1
     - One block is reset while its neighbours run. The synchronizer cleared its flops as soon as ``rst_n`` fell, so the link and handshake outputs changed off the clock edge, inside a neighbour's setup and hold window and on no timed path. The jet engine's ``region_tready`` fell in mid-cycle and a correlator's flops could see two values of ``out_tready`` at one edge, which retires a word twice or hangs a bank. A vertex word with ``tvalid`` and ``tlast`` high and some z0 bits already cleared was taken by a correlator as a complete frame.
     - critical
     - Both edges of ``rst_n`` pass the synchronizer's two flops, which have no reset, so every other flop is cleared just after a clock edge and every output changes only after an edge, where its timing is checked.
     - The port-edge monitors of the three top-level testbenches, reset_alone, vtx_reset_alone, jet_reset_alone, the vertex finder reset-alone run of ``make vtx-two-modes``, the structural reset check of ``make elab``, and the clear-arc output lines of the layout sign-off
