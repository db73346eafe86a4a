=============================================================
Fusilier-PF jet and missing-energy engine microarchitecture
=============================================================

.. sectnum::

Design
======

The jet and missing-energy engine is a chain of fixed-schedule units with no backpressure. Every event runs the same program whatever its occupancy, so the latency is a constant L = 196 cycles from C, the cycle of the event's last input word, to the last word of its result frame. The schedule offsets are kept once in ``rtl/include/fu_jet_schedule.vh``, and the widths, fields, flags and the event descriptor in ``rtl/include/fu_jet_fields.vh``. The units are listed below in dataflow order.

=============== ============================================================================
Unit            Work
=============== ============================================================================
fu_jet_in       Input registers, frame tracking and checks of every link, newest pending ID over the enabled links, event close and accept, keeping rule and global coordinates at the store stage, fill bank, event descriptor
fu_jet_store    One per region. Four banks of KEPT kept candidates in two copies written together, kept counts in flops
fu_jet_seed     Binary merge tree over the regions' seed copies, one candidate a cycle in examination order, the seed rule with 10 cone units and the test against candidates in flight, two seed buffers
fu_jet_cluster  Every kept candidate against the 10 seeds, JET_CLUSTER_LANES candidates a cycle, jet sums, MET lanes with the trigonometric table and two multiplies each, MHT on lane 0 between passes
fu_jet_sums     Jet sort, HT, CORDIC vectoring of MET and MHT with the gain removed by a constant multiply
fu_jet_out      Result frame at the fixed latency
fu_jet_csr      APB registers, staging and active configuration, commit, status, counters and interrupt
fu_jet_cone     The shared cone test, instantiated by fu_jet_seed and fu_jet_cluster
=============== ============================================================================

``rst_n`` reaches only the shared reset synchronizer ``fu_reset_sync``, which synchronizes both of its edges with two flops that have no reset. ``syn/fu_constraints.sdc`` makes ``rst_n`` a false path into the first flop. Every other flop with a reset is cleared asynchronously by the synchronizer's output ``rst_n_sync``, which changes only just after a clock edge. ``region_tready`` is that output on every link.

Schedule
========

The table below gives the cycle of each step for an event whose last input word is on the ports in cycle C. A word on the ports in cycle t reaches the store stage in cycle t + 3.

==================== ============ ======================================================
Step                 Cycle        Signal
==================== ============ ======================================================
Pending set complete C + 2        Close taken from the frame trackers
Accept decision      C + 3        ``in_accept``, fill bank advances with the edge ending it
Last store write     C + 3        Edge ending C + 3
Event start          C + 4        ``in_event_start`` with the event descriptor
Seeds final          C + 76       ``seed_done``
Jets and vectors     C + 146      ``cluster_done``
Sums final           C + 182      ``sums_done``
Header word          C + 194 - J  ``jet_tvalid``
Last word            C + 196      ``jet_tvalid``, ``jet_tlast``, ``out_event_done``
==================== ============ ======================================================

Internal interfaces
===================

Each unit's outputs are named after the unit. The timing of every internal interface is listed below.

=================================== ==========================================================================
Signals                             Timing and meaning
=================================== ==========================================================================
in_store_write, in_store_position   Cycle t + 3 for a word on the ports in cycle t. A kept candidate of an open frame, written at its position with the edge ending that cycle
in_store_data                       The kept candidate with pT, eta_g, phi_g and type
in_store_clear                      A header of that region at the store stage, which clears its kept count in the fill bank
in_fill_bank                        Bank filled by the words at the store stage in this cycle
in_accept                           High in cycle C + 3 of an accepted close. The fill bank advances, every store clears the kept count of the new fill bank, and a pending commit applies, with the edge ending it
in_event_start, descriptor          Strobe in C + 4. The descriptor holds until the next strobe
in_error_capacity, range, order     High in cycle t + 2 for a word on the ports in cycle t
in_error_region_flag                High in cycle t + 2 for a header on the ports in cycle t
in_error_framing                    High in t + 2 for a replacing or lost-tlast header and for a count mismatch at ``tlast``, and one cycle after an older-ID discard
in_discard                          High in C + 4 of a close discarded for spacing
seed_read_*, cluster_read_*         Read in cycle m, data in m + 1. Seed read data hold until the next read, cluster read data only in m + 1
store_count                         The kept counts of the four banks of a region
seed_*                              Strobe ``seed_done`` in C + 76, seeds and descriptor held until the next strobe
cluster_*                           Strobe ``cluster_done`` in C + 146, results held until the next strobe
sums_*                              Strobe ``sums_done`` in C + 182, results valid until the cycle before the next ``cluster_done``, at least to C + 208
out_event_*                         High in C + 196 with the emitted event's ID, flags, jet count, MET, MET angle and HT
csr_enable, csr_enable_set          ENABLE, and a strobe in cycle E + 1 when a write set ENABLE with the edge ending E
csr_* configuration                 The active copy
=================================== ==========================================================================

Stores and bank lifetimes
=========================

Each region's store holds four banks of KEPT kept candidates of 42 bits, in a seed copy and a cluster copy written in the same cycle, because the seeding of event k + 1 overlaps the clustering of event k and each RAM has one read port. At the full size each copy is a fakeregfile_32x46 macro behind ``fu_ram_1r1w``, 36 in all. The kept count of each bank sits in flops.

The fill bank advances at every accepted close. Event k's bank is filled up to C_k + 3, read by fu_jet_seed from C_k + 4 and by fu_jet_cluster up to about C_k + 130. The next three events fill the other three banks, and event k + 4 starts to fill bank k again at C_(k+3) + 4, which is at least C_k + 193. A discarded close leaves its bank as the fill bank, and the next frame's header clears that region's kept count, so nothing of a discarded or replaced frame survives. Every accepted close clears the kept counts of the new fill bank on every region, so a region that sends nothing, enabled or not, never leaves an older event's candidates in a bank.

fu_jet_in
=========

A word on the ports in cycle t passes three register stages. In its last stage, the store stage, the keeping rule and the global coordinates are formed from the active configuration of that cycle and written to the region's store with the edge ending it. The stages are listed below.

===== ========= ========================================================================================
Stage Cycle     Work
===== ========= ========================================================================================
P1    t + 1     Input registers, frame trackers and checks, newest pending ID, older-ID discard, close take
P2    t + 2     Error pulses, accept or spacing discard decided for a take in the cycle before
P3    t + 3     Store stage: keeping rule, global coordinates, ``in_store_*``
===== ========= ========================================================================================

The event steps are listed below for an event whose last input word is on the ports in cycle C.

===================== ====== ===============================================================================
Step                  Cycle  Signal
===================== ====== ===============================================================================
Pending set complete  C + 2  Close taken from the frame trackers with the edge ending C + 2
Accept decision       C + 3  ``in_accept``, fill bank advances and the descriptor loads with the edge ending it
Last store write      C + 3  Every word of the event is written with the edge ending C + 3 at the latest
Event start           C + 4  ``in_event_start`` with ``in_event_descriptor``, carry of spanning frames
Spacing discard       C + 4  ``in_discard`` of a close that was not accepted
===================== ====== ===============================================================================

Input registers
---------------

The range test (reserved bits 62:53, type above 4, eta or phi equal to 10'h200) is formed from the port word ahead of the input register, so each link stores one range flag in place of the reserved bits. The register keeps bits 35:0 of the word and its type. Header words use the same bits for the event ID, the count field and the correlator flags. Only the valid bits of the input register are reset, so words sampled while the logic is in reset are never framed.

Frame trackers
--------------

Each link has a frame tracker (``fu_jet_in_frame``) on every link, enabled or not. It holds an open and a pending bit, the event ID, the count of accepted candidate words (0 to 32), the candidate words still expected from the count field with an excess bit, the pT of the previous candidate word and the five findings of the frame (CAPACITY, RANGE, ORDER, count mismatch and REGION_FLAG). A close, an older-ID discard or ``csr_enable_set`` takes the pending frame with the same edge that frames the P1 word of the link, so the P1 word sees the link without a frame. ``csr_enable_set`` flushes every tracker, and the P1 word of its cycle raises nothing.

The previous pT is loaded with all ones by the header, so the first candidate word never rises above it and no separate first-word bit is kept. The ORDER comparison is written as a carry chain. The count check loads the count field at the header and counts it down with every candidate word. A ``tlast`` word flags a mismatch when the count was already exhausted or is not at one. A header with ``tlast`` flags one when its count field is not zero. REGION_FLAG is the header's flags ANDed with ``csr_region_flag_mask`` in P1. Every tracker also gives the pulse of each finding in P1, and the OR over the links is registered, so every error pulse is high in t + 2.

Older pending frames
--------------------

The newest pending ID (``fu_jet_in_newest``) follows the fixed pair tree of the datasheet with the structure of the vertex finder. A link is present when its frame is pending and its bit of ``csr_region_enable`` is set in the cycle of the comparison. A stored ID changes only when a header is framed, so each tracker gives the ID of the next cycle on ``frame_next_id``. The comparisons of the first level and the four link pairs under each second-level node are registered from these next IDs, and the present bits of the cycle only steer those levels. The upper levels and the final comparison of each present link with N compare in the cycle. The discards of a cycle are registered as a vector and reduced in the pulse cycle, so ``in_error_framing`` reports them one cycle after the discard edge. The flush masks them.

Event close
-----------

The close condition is that of cycle C, two cycles before the take, so ENABLE and REGION_ENABLE are both delayed by two cycles (``enable_p2``, ``region_enable_p2``). ``fu_jet_in_match`` picks the next ID of the lowest link enabled in the next cycle with a tree of two-way selections, compares every link's next ID with it and registers the reference and the comparisons. The take in cycle X then needs only flops: REGION_ENABLE not zero, every enabled link pending with the reference ID, ENABLE set and no flush. It takes every pending frame with the reference ID, which covers the disabled links with the event's ID.

The spacing counter counts cycles since the last accept and saturates at 63, starting there after reset. A take is accepted when the counter has reached 62 and no accept is in the cycle. The fill bank advances by one, modulo 4, with the edge ending C + 3.

Descriptor and flags
--------------------

The findings of the frames taken from the enabled links (``region_enable_p2``) are ORed at the take and held until the accept. For an accepted close this mask equals REGION_ENABLE of cycle C + 3, because a commit can apply between C and C + 3 only at the accept edge of a close less than 63 cycles earlier. The descriptor loads with the accept edge: the event ID, the filled bank, the front flags, a kept total of zero, and SEED_PT_MIN, CONE_R2, HT_JET_PT_MIN, HT_ETA_MAX and REGION_ENABLE from ``csr_*`` of C + 3. FRAMING collects the discards (replaced frames, lost ``tlast``, older IDs) from the previous accept edge on. A count mismatch counts only through the close. The discard pulse in C + 4 reports discards with the accept edge itself, so the descriptor takes it in that cycle and keeps it. DISCARD collects the spacing discards between the two accepts.

Store stage
-----------

Each link has a store stage (``fu_jet_in_keep``) with its P2 and P3 registers (pT, local eta and phi, type and three control bits) and the kept count of the frame at the store stage. A header resets the count. A candidate that the tracker accepted is kept when its type bit is set in ``csr_type_mask``, its pT is at least ``csr_candidate_pt_min`` and fewer than KEPT candidates of the frame are kept. Its position is the kept count.

eta_g is one 12-bit add. For phi_g the 12-bit sum of the sign-extended local phi and PHI_OFFSET is formed, together with one correction by a full turn. A negative local phi can only take the sum below zero and a positive one only to 1,440 or more, so the sign of phi selects +1,440 or -1,440, and the corrected sum is taken when the plain sum is negative or the corrected one is not. The whole stage is combinational from flops and ``csr_*`` and meets timing with more than a nanosecond to spare.

Carry of a spanning frame
-------------------------

A frame of a region that is disabled for an event can be open or pending across that event's accept edge with candidates already written to the old fill bank, and a commit at that edge can enable the region for the next event, which then takes the frame whole. The store stage therefore marks, in the cycle after every accept (C + 4), each link whose frame existed in C + 2, was not taken, discarded or replaced there, and has kept at least one candidate. It signals this on ``in_store_clear``. No region has written the new fill bank in that cycle, so a header clear there would change nothing and is not sent. The store then carries the frame into the new fill bank, as below. Enabled links never carry, because their frames are taken by the close and the next frames start after C.

fu_jet_store
============

Each region has its own instance with two copies, the seed copy and the cluster copy. Each copy is a ``fu_ram_1r1w`` of 4 x KEPT words of 42 bits, which maps to one fakeregfile_32x46 at full size when ``FU_ASAP7_MACROS`` is defined. Both copies are written with the same edge. A word's address is the physical bank times KEPT plus its position. A seed leaf of fu_jet_seed takes its candidate from the read data until the merge tree pops it, so the seed copy keeps its read data until the next read. fu_jet_cluster takes each word in the cycle after its read, so the cluster copy is built with READ_HOLD set to zero. With the macros its read data is then defined only in the cycle after a read, and the wrapper adds no hold register to it. The flop build holds the read data of both copies.

The kept counts of the four banks are flops. The accept clears the count of the new fill bank on every region. A write at position p leaves the count of the fill bank at p + 1, and a header clears it. A region that sends nothing therefore never leaves an older event's candidates in a bank, and a disabled region's counts in an event's bank are ignored by the readers through the event's enable mask.

The readers and ``in_fill_bank`` name logical banks. A map of four two-bit entries, reset to the identity, gives the physical bank of each. A carry in the cycle after an accept swaps the physical banks of the old and the new fill bank, and moves the old bank's count, or p + 1 of a write in that cycle, to the new one. The carried frame keeps its candidates in one physical bank, and the old fill bank of the region gets the free physical bank. A write in the carry cycle goes to the frame's physical bank, which the map gives the new fill bank from the next cycle. The map of an event's bank is fixed from C + 5 until the bank is filled again three accepts later, long after the event's clustering ends at C + 146, so the event's reads never meet a write. The one exception is a carried write in C + 4, which can meet a read of the closing event's bank in the same region, and that region is disabled for the closing event.

Registers, area and timing
==========================

The registers of fu_jet_in per link and in total are listed below.

===================================================== ======== =====
Registers                                             Per link Total
===================================================== ======== =====
Input register                                        43       774
Frame tracker                                         52       936
Store stage pipeline and kept count                   88       1,584
Newest ID and close tests                             --       59
Enable alignment, close, spacing, descriptor, pulses  --       197
Total                                                 --       3,550
===================================================== ======== =====

Each unit was synthesized alone at full size (REGIONS 18, KEPT 8) with ``syn/synth.sh``, ``FU_SYNTH_TOP`` set to the unit and ``FU_ASAP7_MACROS`` defined, with unit boundaries kept. The results are listed below against the unit budgets.

================================== ======= ========== ============ =====================
Unit                               Cells   Flip-flops Budget       Slow-corner slack
================================== ======= ========== ============ =====================
fu_jet_in                          17,503  3,550      12,000       -108.3 ps
  18 x fu_jet_in_frame             4,860   936
  18 x fu_jet_in_keep              5,958   1,584
  fu_jet_in_newest                 3,653   25
  fu_jet_in_match                  999     34
  top level of the unit            2,033   971
================================== ======= ========== ============ =====================

Every failing path of fu_jet_in starts at the ``csr_region_enable`` input, which the unit's constraints give an input delay of 588 ps, and runs through the newest-ID tree into a frame tracker. Within the block this input leaves a flop of fu_jet_csr. With the ``csr_*`` inputs given 60 ps, the same netlist has a worst slack of +363.3 ps on the same path, and the store-stage outputs have +1,192.4 ps.

The store was synthesized alone at full size (KEPT 8) with ``syn/synth.sh``, ``FU_SYNTH_TOP`` set to the unit, with unit boundaries kept. The results are listed below.

================================== ======= ========== ============ =====================
Unit                               Cells   Flip-flops Budget       Slow-corner slack
================================== ======= ========== ============ =====================
fu_jet_store, one region           355     68         --           +1,460.3 ps
  seed copy, read data hold        138     43
  cluster copy                     2       0
  counts, map, addresses           215     25
fu_jet_store, 18 regions           6,444   1,224      1,000 with   --
                                                      the top
================================== ======= ========== ============ =====================

The figure for 18 regions is that of the run of make jet-synth with unit boundaries kept, where each store takes 358 cells. The worst path that ends on a flip-flop of a store in that run has +1,094.1 ps.

fu_jet_seed
===========

fu_jet_seed reads the kept candidates of the event's bank from the seed copies of the stores, merges the REGIONS region lists into the examination order with a binary tree of two-input merge nodes, and applies the seed rule to the first SEED_EXAMINE + 1 candidates of that order, one a cycle. Phases below count cycles after ``in_event_start`` (cycle C + 4), and the steps at the full size are listed below.

============================= ====== ========== ==========================================================
Step                          Phase  Cycle      Signal or register
============================= ====== ========== ==========================================================
Event start                   0      C + 4      ``in_event_start``, phase counter and working registers cleared
Kept total                    1      C + 5      Sum of the enabled regions' kept counts, loaded with the edge ending it
First reads                   5      C + 9      ``seed_read_enable`` of every region with kept candidates
Candidate i at the root       9 + i  C + 13 + i Taken every cycle for i = 0 to 48, cone tests start
Decision of candidate i       11 + i C + 15 + i Seed made and the seed count moved with the edge ending it
Last decision, SEED_LIMIT     59     C + 63     Candidate 48
Results set aside             62     C + 66     Count, SEED_LIMIT and descriptor with the edge ending it
Next event start, earliest    63     C + 67
Outputs loaded                71     C + 75     Edge ending C + 75
``seed_done``                 72     C + 76     Outputs held until the next ``seed_done``
============================= ====== ========== ==========================================================

At REGIONS 6 the tree has two registered levels instead of three, so the first reads move to phase 6 and every later step keeps its phase.

Leaves
------

The head of region r is the store's read data, which holds while no new read is made. A leaf reads its next position in the cycle its head is popped, so the next candidate is on ``store_seed_data`` one cycle later and a region can give one candidate a cycle with no prefetch buffer. A leaf holds a position counter (0 to KEPT) and a bit for an unconsumed head. Its kept count is the store's count of the event's bank, or zero for a region disabled for the event, read from ``store_count`` throughout the event: the counts are final from ``in_event_start``, and the bank is cleared only at the accept of the third event after, at least C + 192. A leaf whose positions are all read and whose head is popped stands at the end of its stream, and so does every leaf outside phases 1 to 62.

Merge tree
----------

``fu_jet_seed_tree`` pairs entries 2i and 2i + 1 at every level and passes an entry without a partner up unchanged, so the lower regions stay in the left subtrees. A node (``fu_jet_seed_node``) compares the pT of its two heads and takes the left one on a tie, which is the lower region, and an end-of-stream head loses to any real one. Because the head rule is associative over disjoint region sets, the root yields exactly the examination order of the datasheet, also for lists that flag ORDER.

The nodes over the leaves compare the store read data directly and hold nothing. From there every second level, and the root, holds its head in a register, so at the full size the levels 2, 4 and 5 (six nodes) are registered and levels 1 and 3 (eleven nodes) pass the better head on. A registered node refills in the cycle its head is popped. The pop goes to the chosen input in the same cycle, through the unregistered levels down to the leaf's read enable, so the loop of one cycle is one comparison at the root followed by the pop chain, and a stream moves one candidate a cycle with no bubble once the tree is full. The root is taken every cycle from phase 9 until candidate 48 has been seen. A tree of empty regions is full sooner, but its end marker is taken from phase 9 too, so candidate i is always at the root in phase 9 + i.

The design keeps one head register per registered node, with the ready of a node formed in the same cycle, in place of two-entry buffers on every node input. The pop chain crosses five levels in a handful of gates, and it measured no worse than the input paths below.

Seed rule
---------

A candidate enters the ten ``fu_jet_cone`` units when the root yields it (e0) and is decided when their results arrive two cycles later (e2). In e0 the seeds made so far are those of candidates up to i - 3, and candidates i - 2 and i - 1 are still undecided. The seed slots past the seed count n hold them: slot n the candidate in e2 and slot n + 1 the one in e1. Cone unit s always tests the root candidate against slot s, so the ten units cover the seeds made and the two candidates in flight, and a decision only moves n. There are eleven slots. With nine seeds made, a seed among the two in flight fills slot 9 and ends the seeds, so the spare slot 10 only holds the e1 candidate and has no cone unit.

In e2 candidate i is in the cone of an earlier seed when a unit below n reports it inside, or unit n reports it inside and candidate i - 2 became a seed, or unit n + 1 reports it inside and candidate i - 1 became a seed, n being the count in its e0 cycle. Both decisions are known by e2. A candidate becomes a seed when it was examined (index below 48, no earlier examined candidate below SEED_PT_MIN, a real candidate), its pT is at least SEED_PT_MIN, the count is below 10 and it is in no cone. The count includes every decision up to the cycle before, so the rule is exactly the sequential one. SEED_LIMIT is set when candidate 48 is real, no examination stopped, its pT is at least SEED_PT_MIN and the count is below 10 at its decision.

With n' the count after a cycle's decision, slot n' takes the e1 candidate from slot n' + 1 unless a seed was just made, in which case it holds that candidate already, and slot n' + 1 takes the root candidate. Slots below n' are never written. The slots are written only from phase 9 to phase 62.

Seed buffers and results
------------------------

The slots are the working seed buffer and the output registers are the buffer the cluster unit reads, so one buffer is read while the other is written. The next event may start 63 cycles after this one and clears the working registers, so the seed count, SEED_LIMIT and the descriptor (kept total filled in, SEED_LIMIT added to the flags) are set aside with the edge ending phase 62. The outputs take them and slots 0 to 9 with the edge ending phase 71. The next event writes its first slot with the edge ending its phase 9, at least phase 72 of this one. ``seed_done`` is high in phase 72. Every timing condition above is a generate check on the schedule offsets, and the bound checker asserts it in simulation.

``in_event_descriptor`` holds from ``in_event_start`` to the next one, so the bank, the enable mask, SEED_PT_MIN and CONE_R2 are read from the port during the event and the descriptor is stored only with the results.

Cone unit
---------

``fu_jet_cone`` has two register stages. Stage 1 forms the 13-bit eta difference and the 12-bit phi difference, the near tests and the 7-bit magnitudes. The wrapped phi difference is not formed. The raw difference lies in -1,439 to 1,439, and it is near directly within -127 to 127 or across the wrap from 1,313 up and from -1,313 down, where only the low seven bits of the wrapped value are needed (1,440 is 32 modulo 128). Stage 2 adds the partial products of both squares and the complement of CONE_R2 plus one in one carry-save sum, so the candidate is inside exactly when the top two bits of the 16-bit margin are zero and the near bit is set. CONE_R2 is registered with the magnitudes, so the result in X + 2 is the test of the inputs of cycle X.

Registers
---------

The registers of fu_jet_seed at the full size are listed below.

================================================ =====
Registers                                        Bits
================================================ =====
Phase, done wait, start follow and ``seed_done`` 13
Leaves: position counters and head bits          90
Kept total                                       8
Stream index and stop bit                        7
Seed rule pipeline, count and SEED_LIMIT         19
Seed slots (11 x eta_g, phi_g)                   253
Results set aside (descriptor and count)         114
Outputs (descriptor, count, seeds)               344
Merge tree heads (6 x 41)                        246
Cone units (10 x 30)                             300
Total                                            1,394
================================================ =====

Area and timing
---------------

The units were synthesized alone at the full size with ``syn/synth.sh``, ``FU_SYNTH_TOP`` set to the unit and a file list of ``fu_jet_cone``, ``fu_jet_seed_node``, ``fu_jet_seed_tree`` and ``fu_jet_seed``, with unit boundaries kept, and fu_jet_seed once more flattened (``FU_SYNTH_FLATTEN=1``). The results are listed below against the budget.

===================================== ======= ========== ====== =================
Unit                                  Cells   Flip-flops Budget Slow-corner slack
===================================== ======= ========== ====== =================
fu_jet_cone, alone                    689     30         580    +1,186.6 ps
fu_jet_seed, unit boundaries kept     14,895  1,394      10,000 +69.4 ps
  10 x fu_jet_cone                    7,060   300
  fu_jet_seed_tree                    3,424   246
  top level of the unit               4,411   848
fu_jet_seed, flattened                13,005  1,268      10,000 not measured
===================================== ======= ========== ====== =================

The unit is over its budget. The ten cone units alone take about 7,000 cells, so the budget leaves about 3,000 for the tree, the slots and the registers. Each of the 17 merge nodes costs a 16-bit comparison and a 39-bit multiplexer, about 150 cells, and the 711 bits held with a load enable (slots, results set aside, outputs) cost a flip-flop and about two cells of multiplexer each. The flattened run merges the copies of CONE_R2 that the ten cone units register.

The worst path runs from the bank field of ``in_event_descriptor`` through the kept count multiplexer, the leaf's end test and the merge tree to ``seed_read_enable``, with the 588 ps port delays of the synthesis constraints on both ends. Between flip-flops the worst path has +1,199.4 ps, from an input port to a flip-flop +540.7 ps, and from a flip-flop to an output +728.1 ps.

fu_jet_cluster
==============

The unit starts on ``seed_done`` in C + 76, reads every kept candidate of the event once from the cluster copies, tests it against the ten seeds, and forms the jet sums, the MET vector and the scalar sum in one pass of at most 48 cycles. Between this pass and the next event's, lane 0 takes the jets that pass the HT cuts and forms the MHT vector with the same arithmetic. Every output is loaded with the edge ending C + 145, so ``cluster_done`` is high in C + 146, and the outputs hold until the next ``cluster_done``.

A pass counter counts the cycles after ``seed_done`` up to phase 54, and a finish counter takes over for the MHT and the load, which overlap the next event's pass. The steps are listed below, as phases after ``seed_done`` and for the longest pass of 48 cycles.

========= ================ =======================================================================
Phase     Cycle            Work
========= ================ =======================================================================
0         C + 76           ``seed_done``, lane read counters loaded
3 to 50   C + 79 to 126    Cluster copy reads, pass cycle c in phase 3 + c
4 to 51   C + 80 to 127    Store answers, one candidate selected per lane
5 to 52   C + 81 to 128    Lane inputs, cone tests start
7 to 54   C + 83 to 130    Seed choice, jet sums, constituent counts and scalar sum updated
8 to 55   C + 84 to 131    MET sums updated
54        C + 130          Event copy of the descriptor, seed count, eta and phi taken
55 to 64  C + 131 to 140   MHT select of jet 0 to 9, one a cycle
56 to 65  C + 132 to 141   MHT jets in lane 0
59 to 68  C + 135 to 144   MHT sums updated
69        C + 145          Load of every output, every sum cleared
70        C + 146          ``cluster_done``
========= ================ =======================================================================

The next event's ``seed_done`` can come in phase 63. Its reads start in phase 66 and its first lane input is in phase 68, two cycles after the last MHT jet, and its first jet sum update is with the edge ending phase 70, one edge after the load. The gap that lane 0 has between two passes is 63 - 48 = 15 cycles at the full size. The jets are final three cycles after the last candidate's lane input, ten cycles carry the MHT jets, and two cycles are left over. A generate check in the unit fails the build if the schedule offsets leave less than this.

Read order
----------

The unit has JET_CLUSTER_LANES lanes, three at the full size and one at REGIONS 6, KEPT 4. The regions are listed group by group, with lane group l holding regions l, l + LANES, l + 2 x LANES and so on, and each region contributes its KEPT positions in turn. Lane l reads the entries l x P to (l + 1) x P - 1 of this list, one a cycle, where P = ceil(REGIONS x KEPT / LANES) is at most 48. When REGIONS is a multiple of LANES, as at both built sizes, every lane reads exactly its own group, so lane l serves regions l, l + 3, ..., l + 15 at the full size, 48 cycles of 8 positions. At the sizes where a group would need more than 48 cycles (REGIONS 13 with KEPT 7, 19 with KEPT 5 or 7, and 20 with KEPT 7), the first region of a group can be split between two lanes. The lanes are P >= KEPT entries apart, so two lanes never read one region in the same cycle.

Each lane keeps an ordinal into the list and a position counter. A region is read when the lane whose turn it is has it at its ordinal, the region is set in the event's enable mask and the position lies below the region's kept count in the event's bank, taken from ``store_count`` with the bank of ``seed_descriptor``. Other positions are never requested and enter the lane as an empty slot with pT zero, so every position that takes part is read exactly once. ``cluster_read_bank`` is the bank field of ``seed_descriptor``. The lane keeps its ordinal for one cycle and selects the answering region's ``store_cluster_data`` with an AND-OR multiplexer over the regions it can serve.

Lanes
-----

``fu_jet_cluster_lane`` holds the ten cone units of its lane, the trigonometric reads and the two multiplies. Its stages are listed below.

===== ======================================================================================
Stage Work
===== ======================================================================================
s0    Lane input register: pT (zero for an empty slot), eta_g, phi_g, candidate and MHT flags. The ten ``fu_jet_cone`` units take eta_g and phi_g with the seeds from the ports
s1    Quadrant q, k = phi_g - 360q and 360 - k, the octant fold, one read of ``fu_jet_trig_table``, the swaps and the signs
s2    Cone results, seed choice, jet sums. Two 16 x 16 multiplies of pT by the magnitudes
s3    Products and subtract flags registered for the vector sums
===== ======================================================================================

The seed choice is the lowest set bit of the cone results ANDed with the seeds below ``seed_count`` and the candidate flag, which is the first seed in seed order whose cone holds the candidate. The seed mask is decoded from ``seed_count`` and registered. The table values are unsigned, at most 32,768, so the products fit 31 bits and the sign goes to the accumulation.

Jet sums
--------

``fu_jet_cluster_jets`` holds a 16-bit sum, a sticky carry and an 8-bit constituent count for each of the ten jets. In every cycle each jet adds the pT of every lane whose choice is that jet, up to three, and the count of those lanes. Because pT is never negative, the 16-bit sum with the sticky carry gives both the saturated jet pT and the datasheet's SATURATE finding of the exact sum. The sums of jets at or above the seed count stay zero, because no choice selects them.

Vector and scalar sums
----------------------

``fu_jet_cluster_vector`` collects -SX and -SY directly, so a positive cosine or sine subtracts its product. A subtracted product enters a carry-save sum as its ones' complement, and the number of subtracted products is added once as the carry. The MET sums are 40 bits at the full size (31 product bits, ceil(log2(REGIONS x KEPT + 1)) bits of growth and a sign) and the MHT sums 36 bits, so both are exact. The MHT jets reach the sums after the last candidate of the pass, so one adder per component serves both: its other operand is the MET sum for a candidate cycle and the MHT sum for a jet cycle, and only the selected sum is written. The scalar sum is 16 bits with a sticky carry, as the jet sums.

X = floor(-SX / 2^11) is the arithmetic shift of the collected sum. At the load the sum is tested for bits 39 to 32 all equal to the sign. If they are, X is bits 32 to 11, and otherwise X is clamped to 2^21 - 1 or -2^21 by the sign and flags SATURATE. MHT is clamped the same way.

MHT select
----------

The finish counter selects jet 0 to 9 in phases 55 to 64. The select multiplexes the jet's saturated pT, the copied eta_g and phi_g, and tests the jet against the seed count and the HT cuts of the copied descriptor, pT at least HT_JET_PT_MIN and the magnitude of eta_g at most HT_ETA_MAX. The magnitude is a 12-bit conditional negation, so -2,048 gives 2,048. A jet that passes enters lane 0 in the next cycle with its pT and phi_g and the MHT flag, and a jet that fails enters as an empty slot. The cone results of these cycles are not used.

Event copy, results and reset
-----------------------------

The seed ports hold only until the next ``seed_done``, which can come in phase 63, before the MHT of this event ends and before its load. The pass reads the seed ports directly, and the MHT select and the load read a copy of the descriptor, the seed count and the seeds' eta_g and phi_g taken in phase 54. The outputs hold the previous event until phase 69, so the copy and the output registers are separate.

``cluster_descriptor`` is the copied descriptor with SATURATE set when a jet sum or the scalar sum overflowed or a MET or MHT component was clamped. ``cluster_jet_count`` is the seed count. The jets at or above the count carry pT and constituents zero, and the eta and phi of the seed ports. The load edge also clears every sum. The control state, the valid flags, the seed mask, the seed choice and all sums are reset. The lane data registers, the event copy and the output registers are not. Each is written before it is read, and every data register of a lane is used only with its valid flag.

Trigonometric table
-------------------

``fu_jet_trig_table`` covers the first octant of the phi circle and is written by ``rtl/gen/fu_jet_trig.py``. Entry k, for k = 0 to 180, holds TRIG[k] and TRIG[360 - k], the cosine and sine of k phi steps. TRIG[360 - k] runs over TRIG[180] to TRIG[360] as k runs from 0 to 180, so the 181 entries hold every value of the datasheet's TRIG exactly. Its ports are listed below.

============= ========= ====== ======================================
Port          Direction Width  Meaning
============= ========= ====== ======================================
trig_index    input     8      Octant index k, 0 to 180
trig_cosine   output    16     TRIG[k]
trig_sine     output    16     TRIG[360 - k]
============= ========= ====== ======================================

In stage s1 the lane forms k = phi_g - 360q and 360 - k as before. It reads the table at k when k is at most 180 and at 360 - k otherwise, and in the second case it swaps the two values read, so that it always has TRIG[k] and TRIG[360 - k] of the quadrant. Quadrants 1 and 3 swap them again and the quadrant sets the signs, as in the datasheet's table. The case statement is split into pieces of 32 entries so that synthesis infers no constant array over its size limit, and indices above 180 read zero. Each lane has one table read.

Registers, area and timing
--------------------------

The registers of fu_jet_cluster at the full size are listed below. Synthesis merges the ten copies of CONE_R2 that the cone units of one lane register.

========================================================= =====
Registers                                                 Bits
========================================================= =====
Pass and finish counters, seed mask                       22
Read counters, ordinals and answer flags                  42
Lane pipelines, three lanes                               564
Cone unit pipelines, 30 units                             522
Jet sums, sticky carries and constituent counts           250
MET, MHT and scalar sums                                  169
Event copy                                                344
Outputs and ``cluster_done``                              689
Total                                                     2,602
========================================================= =====

The unit was synthesized alone with ``syn/synth.sh``, ``FU_SYNTH_TOP`` set to the unit and a file list of the unit, ``fu_jet_cone`` and ``fu_jet_trig_table``, at the full size. The results are listed below against the budget.

================================== ======= ========== ====== =================
Build                              Cells   Flip-flops Budget Slow-corner slack
================================== ======= ========== ====== =================
Full size, unit boundaries kept    42,910  2,602      27,000 +773.0 ps
  fu_jet_cluster_lane, three       29,998  1,086
  fu_jet_cluster_jets              4,508   250
  fu_jet_cluster_vector            3,098   169
  fu_jet_cluster_read              1,789   42
  top level of the unit            3,517   1,055
Full size, flattened               41,823  2,566      27,000 not measured
================================== ======= ========== ====== =================

The reduced size was not synthesized alone with the octant table. In the run of make jet-synth with unit boundaries kept, fu_jet_cluster takes 41,396 cells and 2,566 flip-flops.

The unit is over its budget. The octant table alone takes 874 cells, against 822 for one port of a 361-entry table, and each lane needs one read of it. The 30 cone units (689 cells each measured alone) and the six registered multiplies (1,594 each) remain most of the three lanes. The worst path of the run with unit boundaries runs from the bank field of ``seed_descriptor`` through the kept count multiplexer and the position compare to ``cluster_read_enable``, with the port delays of the synthesis constraints on both ends. In that run the worst path that ends on a flip-flop of fu_jet_cluster has +863.3 ps.

fu_jet_sums
===========

The unit runs a fixed program of 36 cycles from ``cluster_done`` in C + 146 to ``sums_done`` in C + 182. The cluster results hold until the next ``cluster_done``, at least 63 cycles later, so every step reads them in place and nothing is copied at the start. A step counter counts the cycles after ``cluster_done``. The results are valid from ``sums_done`` until the cycle before the next ``cluster_done``, so for at least 27 cycles, which covers every read of fu_jet_out up to C + 196. The steps are listed below.

=========== ============== ====================================================================================
Step        Cycle          Work
=========== ============== ====================================================================================
0           C + 146        ``cluster_done``, the CORDIC engine takes the MET vector
1 to 10     C + 147 to 156 Pick pass: jet j is picked in step j + 1
2 to 11     C + 148 to 157 Rank and HT of the jet picked one step before, and its write to the output slot of its rank
1 to 12     C + 147 to 158 MET iterations 0 to 11
13          C + 159        MET angle and first product step, the engine takes the MHT vector
14 to 22    C + 160 to 168 MET product steps 1 to 9, MET result held in step 22
14 to 25    C + 160 to 171 MHT iterations 0 to 11
26          C + 172        MHT angle and first product step
27 to 35    C + 173 to 181 MHT product steps 1 to 9, MHT magnitude and saturation registered in step 35
36          C + 182        ``sums_done``
=========== ============== ====================================================================================

Jet order
---------

The jets are ordered by rank. The rank of a valid jet (seed number below ``cluster_jet_count``) is the number of valid jets ahead of it, where jet k is ahead of jet j when its key {pT, ~k} is greater than {pT_j, ~j}. The inverted seed number puts the lower seed first at equal pT, and a jet is never ahead of itself, so the ranks of the J valid jets are exactly 0 to J - 1. Ten 20-bit comparators test the picked jet against all ten jets in one cycle, a population count gives its rank, and the rank is written to the jet's 4-bit rank register. The ten ranks are final after step 11.

Output slots
------------

The rank stage holds the picked jet's pT, eta_g, phi_g and constituent count with its seed number, and writes them to the output slot of its rank with the edge ending its step. A jet at or past ``cluster_jet_count`` is not picked, so its fields enter the rank stage as zero, and it writes them with seed number zero to its own slot. The J valid jets take slots 0 to J - 1 and the others slots J to 9, so every slot is written once in the pass and the ten slots are final after step 11. The output slots are the only copy of the sorted jets, 10 x 51 bits, each slot with one write enable decoded from the rank.

HT
--

HT is summed in the rank stage of the pick pass, one jet a cycle. A jet passes when it is valid, its saturated pT is at least HT_JET_PT_MIN and abs(eta_g) is at most HT_ETA_MAX, both from ``cluster_descriptor``. abs(eta_g) is a 12-bit conditional negation, which gives 2,048 for -2,048. The sum saturates at 65,535 in every step and a sticky bit records an overflow. Because the addends are not negative, saturating every step gives the saturated total and the overflow bit is the datasheet's flag. Jet 0 restarts the sum. Outside the pass the addend is zero, so the sum register holds without an enable.

CORDIC engine
-------------

``fu_jet_sums_cordic`` computes magnitude and angle of one vector with the datasheet's rule, one iteration a cycle. MET and MHT share the one engine. A vector starts in cycle s, where the engine takes the 22-bit components, their signs and the zero-vector bit, and loads abs(X) and abs(Y) by conditional negation. The iterations run in s + 1 to s + 12 with ``cordic_busy`` high. x (24 bits, unsigned) and y (24 bits, signed) take the barrel-shifted other component, with the arithmetic shift of the rule for y. The shifted operands are masked to zero while the engine is idle, so the registers hold without an enable. A new vector can start in s + 13.

The angle register does not add and subtract A_i. With sigma_i = 2b_i - 1, z_12 + 32 = 32 - 25,563 + sum(b_i x 2A_i), so it starts at 32 - 25,563 and adds 2A_i only when y_i >= 0. In s + 13 it holds z_12 + 32. Its bits 15:6 are t before the clamp to 0 to 360, and the quadrant map forms 0, 720 or 1,440 plus or minus t. 1,440 - 0 is the only value that reaches 1,440, and it and the zero vector give 0. The angle is registered in s + 13 and holds until the next vector reaches that point.

The gain removal runs on its own adder, so it overlaps the iterations of the next vector. The sum starts at 2^19, the rounding term, and adds x_12 once for each set bit of 39,797 (bits 0, 2, 4, 5, 6, 8, 9, 11, 12 and 15), shifting right to the next set bit after each add and by 5 after the last. Every bit of the product is added at or above the weight of the bits already dropped, so the sum ends at exactly (x_12 x 39,797 + 2^19) >> 20. The add for bit 0 is folded into s + 13 and the other nine run in s + 14 to s + 22. The sums stay below 2^22. An x_12 of 2^21 or more always saturates, so only its low 21 bits enter the sum and the upper bits only set the saturation. ``cordic_done`` is high in s + 22, the only cycle in which the magnitude and its saturation bit are valid. A canonical signed-digit form of 39,797 would need seven steps but an add-subtract, and the nine-step add-only form fits the schedule exactly.

MET starts at ``cluster_done`` and is done in step 22, when the unit holds its magnitude, angle and saturation bit. MHT starts in step 13, the first cycle the engine is free, and is done in step 35, the load step, so it is loaded from the engine without a holding register. The generate check of the unit fails the build if the schedule offsets leave less than this.

Results and reset
-----------------

``sums_descriptor`` is ``cluster_descriptor`` with SATURATE set when the cluster already set it, HT overflowed, or the MET or MHT magnitude saturated. It, ``sums_jet_count`` and ``sums_scalar_sum`` are taken from the cluster results without a copy. The other results come from registers of the unit that the next event overwrites only after its ``cluster_done``, as listed below.

=========================== ==================================== ===============================
Result                      Source                               First change for the next event
=========================== ==================================== ===============================
Descriptor, count, scalar   Cluster results                      Step 0 (``cluster_done``)
Jet slots                   Output slots                         Edge ending step 2
HT                          HT sum                               Edge ending step 2
MET and its angle           MET result hold                      Edge ending step 22
MHT angle                   Angle register of the engine         Edge ending step 13
MHT                         MHT magnitude register               Edge ending step 35
=========================== ==================================== ===============================

A generate check of the unit fails the build if JET_OUT_LAST_OFFSET is not below JET_CLUSTER_DONE_OFFSET + JET_EVENT_INTERVAL, the earliest next ``cluster_done``. The control state and the saturation bits of HT, MET and MHT are reset. The output slots, the rank stage, the MET and MHT magnitudes and the other datapath registers are not. Each is written in every event before it is read. fu_jet_out frames the results only after a ``sums_done``, and the registers take them only with ``out_event_done``.

Registers, area and timing
--------------------------

The registers of fu_jet_sums are listed below.

========================================================= =====
Registers                                                 Bits
========================================================= =====
Step counter                                              7
Rank stage                                                53
HT sum and overflow                                       17
MET result hold                                           29
Output slots                                              510
MHT magnitude and saturation, ``sums_done``               18
CORDIC engine: iteration, angle, product and control      133
Total                                                     767
========================================================= =====

The unit was synthesized alone at full size (REGIONS 18) with ``syn/synth.sh``, ``FU_SYNTH_TOP`` set to the unit. The results are listed below against the budget.

================================== ======= ========== ====== =================
Unit                               Cells   Flip-flops Budget Slow-corner slack
================================== ======= ========== ====== =================
fu_jet_sums, unit boundaries kept  5,583   765        6,000  +820.6 ps
  fu_jet_sums_cordic               1,951   131
  top level of the unit            3,632   634
fu_jet_sums, flattened             5,472   765        6,000  not measured
================================== ======= ========== ====== =================

In the run of make jet-synth with unit boundaries kept, fu_jet_sums takes 5,540 cells and 765 flip-flops. The worst path of the unit alone runs from the ``cluster_done`` input through the vector multiplexer and the absolute value into the iteration registers. In the block run the worst path that ends on a flip-flop of fu_jet_sums has +1,136.7 ps.

fu_jet_out
==========

The unit frames the results of fu_jet_sums, which hold from ``sums_done`` in C + 182 until the cycle before the next ``cluster_done``, at least to C + 208, so it stores none of them. The result frame leaves from registers. The word on the link in cycle X is chosen in cycle X - 1 by its distance from the last word, which is a down counter loaded with 12 by the edge ending C + 182 and stopped after it reaches 0 in C + 195. With J = ``sums_jet_count`` the words are chosen as listed below.

=============== ================= =====================================================
Distance        Cycle on the link Word
=============== ================= =====================================================
J + 2           C + 194 - J       Header
J + 1           C + 195 - J       Sums word 0 (MET, MET angle, scalar sum)
J               C + 196 - J       Sums word 1 (MHT, MHT angle, HT)
J - 1 - i       C + 197 - J + i   Jet word of slot i, for i = 0 to J - 1
above J + 2     --                None, ``jet_tvalid`` low and ``jet_tdata`` zero
=============== ================= =====================================================

A jet word at distance d comes from slot J - 1 - d of the jet arrays through a ten-way multiplexer. The header takes the event ID, flags and kept total from ``sums_descriptor`` and the jet count, and the sums words take their fields as the datasheet lists them, with every other bit zero. ``jet_tlast`` and ``out_event_done`` are registered from distance 0, so both are high in C + 196 with the last word. The ``out_event_*`` fields are taken straight from the held results, which fu_jet_csr samples with the edge ending C + 196. The generate check of the unit fails the build when the offsets leave fewer than 14 cycles from ``sums_done`` to the last word, the length that a frame of ten jets needs.

Every register of the unit is reset, and ``jet_tdata`` is zero whenever ``jet_tvalid`` is low. A ``sums_done`` restarts the counter, so a reset in the middle of a frame ends it and no part of it leaves afterwards.

Registers, area and timing
--------------------------

The unit holds the distance counter and its active bit (5 bits), ``jet_tdata`` (64 bits, of which bits 62 to 51 are always zero and are removed by synthesis), ``jet_tvalid``, ``jet_tlast`` and ``out_event_done``. It was synthesized alone at full size (REGIONS 18) with ``syn/synth.sh`` and ``FU_SYNTH_TOP`` set to the unit. The results are listed below against the budget.

================================== ======= ========== ====== =================
Unit                               Cells   Flip-flops Budget Slow-corner slack
================================== ======= ========== ====== =================
fu_jet_out                         1,299   59         1,500  +1,111.5 ps
================================== ======= ========== ====== =================

The worst path is the combinational jet count from the ``sums_jet_count`` input to ``out_event_jets``, which the unit's constraints budget as a port-to-port path. Within the block both ends are flops.

fu_jet_csr
==========

The register block follows the access, staging and commit rules of the vertex finder's register block, with its own copy of that logic. Every APB transfer is sampled in its first access cycle out of reset and completes one cycle later, with one wait state. The sampling cycle registers the read data, the response bit ``response_ready`` and the error bit ``response_error``, so the read selection, the address check and the write refusal all end on flops, and ``apb_pready``, ``apb_pslverr`` and ``apb_prdata`` are flop outputs with no path from an APB input. ``response_ready`` also blocks a second sample in the completing cycle. ``apb_prdata`` is zero in every cycle that does not complete a read without error.

A write is checked in its first access cycle against the state of that cycle. It returns PSLVERR for an unmapped address, for a staging register while a commit is pending, for CONE_R2 with byte 0 or 1 strobed and a resulting value of 0 or above 16,129, and for a REGION_OFFSET with byte 2 or 3 strobed and a resulting PHI_OFFSET above 1,439. The resulting value merges the strobed bytes with the staging copy. For PHI_OFFSET the staging value of the addressed region comes from the same selection that serves reads, so the check adds only the merge and one 11-bit comparison. An accepted write takes effect with the edge ending its first access cycle, one cycle before ``apb_pready``.

Address decode
--------------

The fixed registers are decoded by full 16-bit comparisons. A region register is decoded from bits 6:2 as the slot and from the remaining bits as the base, which must be 0x080 for the staging copy or 0x180 for the active copy, with bits 1:0 clear and the slot below REGIONS. The slot drives a one-hot region select of REGIONS bits that serves reads, writes and the PHI_OFFSET check. Slots at or above REGIONS, the gaps of the map and every address above 0x1FF are unmapped.

Staging and active copies
-------------------------

The configuration fields form one vector of 88 + REGIONS bits in register-map order (TYPE_MASK, CANDIDATE_PT_MIN, SEED_PT_MIN, CONE_R2, HT_JET_PT_MIN, HT_ETA_MAX, REGION_ENABLE, REGION_FLAG_MASK), and the region offsets two buses of 12 and 11 bits per region, in the layout of ``csr_eta_offset`` and ``csr_phi_offset``. Each copy holds 88 + 24 x REGIONS bits, 520 at full size, and the active copy drives every ``csr_*`` output directly.

Both copies are held inverted, with reset values inverted to match. The library's flop with asynchronous reset has only an inverted output, so the inverted sense removes the inverter that a flop would otherwise need behind it, among them one on each of the 520 ``csr_*`` bits at full size.

Each staging bit loads when the write is accepted, the bit's register is addressed and its byte is strobed, and holds otherwise. Each active bit loads the staging bit when a commit applies. The library has no flop with a load enable, so each held bit needs a selection in front of its flop, which the mapper builds from two cells when the hold term is the inverse of the load term. The block therefore keeps ``response_ready`` and ``commit_pending`` also as inverted copies in flops of their own (``response_ready_n``, ``commit_pending_n``). The hold terms of the staging copy are formed from ``write_accept_copy``, the write acceptance computed from ``response_ready_n``, and the hold term of the active copy ``commit_held`` from ``commit_pending_n``. The two copies are equal to the inverse of their originals in every reachable state, which the bound checker asserts, but the mapper cannot see it, and most held bits then map to one gate. At full size the same description without the two copies gives 5,512 cells against 4,623 with them.

COMMIT_PENDING is set by the edge at which the COMMIT write takes effect and clears with the edge that applies it. A commit applies in a cycle with ``in_accept`` high, or in an idle cycle. A cycle is idle when ENABLE and its three earlier values, held in a three-bit history, are clear and the in-flight count is zero. The in-flight count rises with ``in_accept`` and falls with ``out_event_done``, so an event counts from its accept edge to the edge ending C + L. At the 63-cycle spacing at most four events are in flight (C + 3 to C + 196 spans 193 cycles), so the count has three bits. ``csr_enable_set`` is a register set by the write that changes ENABLE from 0 to 1, so it is high in cycle E + 1 for a write that takes effect with the edge ending E, as in the vertex finder.

Status, sticky bits and counters
--------------------------------

STATUS reads COMMIT_PENDING, EMPTY (in-flight count zero), IDLE and ``in_fill_bank`` of the sampled cycle. The STICKY bits are set by ``in_error_capacity``, ``in_error_range``, ``in_error_framing``, ``in_discard``, ``in_error_order`` and ``in_error_region_flag`` in their pulse cycles, and by ``out_event_flags`` with ``out_event_done`` for SEED_LIMIT and SATURATE only. A set with the same edge as a W1C clear wins. ``irq`` is the OR of the STICKY bits ANDed with IRQ_ENABLE, a combinational function of flops. EVENT_COUNT and the LAST registers change with ``out_event_done``, and DISCARD_COUNT with ``in_discard``. CONFIG_ID is a constant of the parameters.

Read data
---------

The read value is an AND-OR of the addressed register. The configuration fields of both copies are picked by one mask per copy, built from the register hits, and each field sits at bit 0 of its register, so the fields are ORed without a shift. The region offsets are selected per copy by the one-hot region select, an AND-OR of REGIONS entries of 23 bits, and the copy is then picked by the staging or active region hit. The result is registered into ``apb_prdata``.

The registers of the unit are listed below for 18 regions.

=================================================== =====
Registers                                           Bits
=================================================== =====
Staging and active configuration vectors            212
Staging and active region offsets                   828
Read data                                           32
EVENT_COUNT and DISCARD_COUNT                       64
LAST_EVENT, LAST_MET and LAST_HT fields             71
STICKY and IRQ_ENABLE                               16
Response, ENABLE, enable strobe and history         7
COMMIT_PENDING and its inverted copy                2
In-flight count                                     3
Inverted copy of the response bit                   1
Total                                               1,236
=================================================== =====

Area
----

The unit was synthesized alone with ``syn/synth.sh`` (FU_SYNTH_TOP set to fu_jet_csr, the unit's file alone in the file list), at full size and at REGIONS 6 and KEPT 4. The results are listed below against the unit's budget of 4,500 cells at full size.

===================== ======= ============ =================== =================
Size                  Cells   Flip-flops   Setup slack (ps)    Budget (cells)
===================== ======= ============ =================== =================
REGIONS 18, KEPT 8    4,623   1,236        1,097               4,500
REGIONS 6, KEPT 4     2,774   660          1,137               none given
===================== ======= ============ =================== =================

The full-size build is 123 cells, or 2.7 percent, over the budget. The flops are 1,236 cells of it, and the 1,040 held configuration bits need at least one further cell each. The count moves by several hundred cells between equivalent descriptions of the same logic, because the mapper optimizes for delay and area rather than for the number of cells. For example, a load enable on the counters in place of an added carry gave 5,256 cells. The worst path runs from ``apb_paddr`` through the address decode to the load and hold terms of the staging copy.

Area
====

The block was synthesized with ``make jet-synth`` at the full size, flattened for the judged totals and with unit boundaries kept for the split. The results are listed below against the plan's budgets. The flattened run optimizes across unit boundaries, so its total is lower than the sum of the split.

======================== ======= ========== ======= ========================
Unit                     Cells   Flip-flops Budget  Result
======================== ======= ========== ======= ========================
fu_jet_in                15,940  3,550      12,000  over
fu_jet_seed              12,882  1,268      10,000  over
fu_jet_cluster           41,396  2,566      27,000  over
fu_jet_sums              5,540   765        6,000   within
fu_jet_out               1,299   59         1,500   within
fu_jet_csr               4,518   1,236      4,500   over
18 x fu_jet_store, top   6,462   1,224      1,000   over
Total, boundaries kept   88,039  10,670     62,000  not judged
Total, flattened         83,477  10,461     65,000  missed
======================== ======= ========== ======= ========================

The worst setup slack of the run with unit boundaries kept is +386.9 ps at the slow corner, from a fu_jet_csr flip-flop through the newest-ID tree of fu_jet_in. The plan's budgets rest on a cone unit of about 580 cells, a 16 x 16 multiply of about 1,200 and a table port of about 600. Synthesized alone here they take 689, 1,594 and 822 (874 for the octant table that returns both values), and the clustering unit holds 30 cone units and six multiplies. Every bit held with a load enable costs a flip-flop and a two-cell multiplexer in this library.

The layout takes the reduced build of ``syn/jet_reduced.mk`` (REGIONS 6, KEPT 4). ``make jet-pnr-synth`` runs the layout flow's synthesis of it whole, which maps without ABC as the flow is set up here. The results are listed below against the size at which a whole layout routes in about an hour here. Because the build stays past 40,000 cells, ``make jet-pnr`` lays it out unit by unit, each unit of ``fu_jet_top`` alone at the sizes the reduced build gives it. The two smaller sizes were run by hand with the same configuration and a changed parameter line.

================== ======= ========== ====== ======== ===============
Build              Cells   Flip-flops Macros Target   Result
================== ======= ========== ====== ======== ===============
REGIONS 6, KEPT 4  42,288  5,864      12     35,000   missed
REGIONS 3, KEPT 4  37,394  4,889      6      35,000   missed
REGIONS 2, KEPT 4  35,522  4,575      4      35,000   missed
================== ======= ========== ====== ======== ===============

About 32,000 cells of the reduced build do not scale with REGIONS. Both fu_jet_seed and the one cluster lane hold ten cone units, and fu_jet_sums, fu_jet_csr and fu_jet_out are the same at every size, so no legal size meets the target with this RTL.
