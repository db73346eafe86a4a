================================================================
Fusilier-PF jet and missing-energy engine formal proofs
================================================================

.. sectnum::

Method
======

The formal proofs of the jet and missing-energy engine cover six places where a fault would not show in the schedule. They are the ownership of the four store banks between the store stage and the readers, the framing of the result link, the order rule of one merge node of the seed tree, the refill of every node of the seed tree within fu_jet_seed, the hold of the event descriptor between starts, and the staging and commit rule of the register file. Each proof is a SymbiYosys job in ``dv/jet/formal``. Its harness instantiates the unit, drives every input that the neighbouring units or the APB requester drive as a free input under the assumptions listed with the proof, and states each property as an immediate assertion. Yosys reads the RTL and the harness through ``read_slang``, and the harness reads unit internals by hierarchical name.

A proof runs in prove mode with abc pdr, which shows that the properties hold in every reachable state with no bound, or in cover mode with smtbmc and yices, which shows that every cover point is reached within the stated depth from reset. The cover runs show that the states the properties speak about occur, so that no proof passes because its assumptions exclude them.

``dv/formal/run_formal.sh <build> dv/jet/formal`` runs every ``.sby`` file of the folder, the deepest first, prints one line per proof with its mode, bound, engine, result and run time, and ends with ``formal: N passed, M failed``. A proof that fails, errors, ends undecided or passes its time limit of 1,800 s (``FORMAL_TIMEOUT``) counts as failed, and so does a cover point that is not reached. ``make jet-formal`` runs it with JOBS proofs at a time. The times in the tables come from one earlier run of ``FORMAL_JOBS=2 bash dv/formal/run_formal.sh <build> dv/jet/formal`` on a machine of 8 cores shared with a layout and other builds, 243 s of wall time in all. They vary with the machine and its load.

Store bank ownership
====================

Harness
-------

``fu_formal_jet_bank`` instantiates ``fu_jet_in`` and one ``fu_jet_store`` per region, wired as ``fu_jet_top`` wires them, at REGIONS = 2 with KEPT = 2 and at REGIONS = 3 with KEPT = 1. The stores use the flop build of ``fu_ram_1r1w``. The harness has no reader, so the read ports of the stores are tied off and the RAM arrays drop out. No property depends on the stored words. The region links are free in every cycle, which covers every frame, gap, error and event ID, and ``rst_n`` is free after a reset in the first cycle. The units see ``rst_n`` directly, so resets of any length are included.

The register file outputs are free inputs under the rule of the datasheet. ENABLE is clear in reset and its set strobe is high in the first cycle with ENABLE set, as ``fu_jet_csr`` drives it. The active configuration, every field and every region offset, may change only with the edge ending an accept cycle, or the edge ending a cycle X in which ENABLE was clear in cycles X - 3 to X. This allows every commit that the datasheet allows and more, because the in-flight part of the idle condition is left out. A spanning frame of a disabled region, and a commit at the accept edge that enables that region, are therefore part of the proof and not excluded, and the cover run reaches the carry of such a frame.

The harness keeps three models. The ownership model holds, for the last three accepts, the cycles since the newest, the gaps between them, and the bank and the region enable mask of each, taken in the accept cycle. The bank of an accepted event is owned from its accept edge in C + 3 through cycle C + 146, the end of its clustering (``JET_CLUSTER_DONE_OFFSET``), and the owner's mask is that event's mask. The live model marks, per region, whether the frame at the store stage may count in the fill bank: its header reached the store stage after the last accept edge, or the frame was open or pending in the accept cycle, which the datasheet lets it keep across the edge. The third model keeps the values of the cycle before.

Properties
----------

The properties of the bank ownership proof are listed below. The proof is split in two runs on the same harness. The spacing run (``SPACING_PROOF`` = 1) shows that accepted closes are at least 63 cycles apart. The ownership run takes that spacing as an assumption, which the spacing run discharges, and shows the rest. Every property holds for every region and every bank.

.. list-table:: Bank ownership proof
   :header-rows: 1
   :widths: 40 12 14 10 8 8

   * - Property
     - Harness
     - Method
     - Depth
     - Result
     - Time
   * - ``a_no_write_owned``: no store write of a region reaches the RAM bank of an owned bank whose event has that region enabled.
     - fu_formal_jet_bank
     - prove, abc pdr
     - unbounded
     - pass
     - 74 s at 2 regions, 93 s at 3 regions
   * - ``a_carry_write_only``: a write reaches the RAM bank of an owned bank only in C + 4, for the closing event's bank, and only for a region that the event has disabled. That is the carried write of a spanning frame, and the map moves the event's bank to another RAM bank with the same edge.
     - fu_formal_jet_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_owned_count_holds``, ``a_owned_map_holds``: the kept counts of an owned bank do not change on any region, and its place in the RAM does not change for an enabled region, nor for any region after C + 4.
     - fu_formal_jet_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_fill_not_owned``, ``a_oldest_released``, ``a_fill_last_accept``, ``a_gap_history``: the fill bank is never owned, the bank that an accept clears was released before, and the fill bank advances by one with every accept.
     - fu_formal_jet_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_new_fill_empty``: in C + 4 the kept count of the new fill bank is zero on every region, before any write of the next frames lands.
     - fu_formal_jet_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_fill_count_live``: in every other cycle the kept count of the fill bank of a region equals the kept count of its frame at the store stage when that frame is live, and zero otherwise. A region that sends nothing after an accept therefore shows zero in the bank of the next event, whatever the older events left there.
     - fu_formal_jet_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_event_count``: in C + 4 the kept count of the event's bank of every region enabled for the event equals the kept count of the frame that the close took from that region, including candidates kept before a carry.
     - fu_formal_jet_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_write_lands``: every write lands in the RAM bank that the fill bank of its cycle maps to after the edge, so a carried write follows its frame.
     - fu_formal_jet_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_start_after_accept``, ``a_descriptor_bank``, ``a_close_mask``: ``in_event_start`` follows every accept by one cycle with the bank of the event and its enable mask, and REGION_ENABLE in the accept cycle equals REGION_ENABLE of cycle C, which decided the close.
     - fu_formal_jet_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_write_live``, ``a_frame_live``, ``a_map_permutation``: a write comes only from a live frame, a frame that exists with its header past the store stage is live, and the map is a permutation. They make the proof inductive.
     - fu_formal_jet_bank
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_accept_spacing``, ``a_spacing_counter``: accepted closes are at least 63 cycles apart, and the spacing counter of fu_jet_in follows the cycles since the last accept.
     - fu_formal_jet_bank
     - prove, abc pdr
     - unbounded
     - pass
     - 5 s at 2 regions, 9 s at 3 regions
   * - Cover points: a carry, a carry with a write in the same cycle, a carry of a region that a commit at the accept edge enabled, an accept with a region disabled, a write in C + 4, a write while a bank is owned, and a second accept.
     - fu_formal_jet_bank
     - cover, smtbmc yices, 2 regions
     - 72
     - all reached, the second accept at step 67
     - 15 s

Together these give finding J1 of the plan review its proof. The bank of every event in flight is neither written nor cleared, nor are its kept counts changed, until its clustering has ended, and the only write that reaches its RAM bank is the carried write of a region that the event does not use, which the map moves away with the same edge. When the event starts, its kept count of every enabled region is that of the frame it took, and a region that sent nothing shows zero.

Environment
-----------

The assumptions of the bank ownership proof are listed below with the place where each is shown.

.. list-table:: Assumptions of the bank ownership proof
   :header-rows: 1
   :widths: 40 60

   * - Assumption
     - Where it is discharged
   * - Reset in the first cycle, then ``rst_n`` free
     - No further constraint
   * - Region link words, valid and last free in every cycle
     - No constraint, ``region_tready`` is high whenever the logic is out of reset
   * - ENABLE clear in reset, set strobe in the first cycle with ENABLE set
     - ``a_enable_set`` of the staging proof for the strobe. ENABLE resets to 0 in fu_jet_csr, which no proof states.
   * - Active configuration changes only with the edge ending an accept cycle or a cycle with ENABLE clear in X - 3 to X
     - ``a_active_only_by_commit`` of the staging proof, whose idle condition also needs no event in flight
   * - Accepted closes at least 63 cycles apart (ownership run only)
     - ``a_accept_spacing`` of the spacing run

Result frame
============

``fu_formal_jet_out`` instantiates ``fu_jet_out`` at REGIONS = 2. ``sums_done`` comes in any cycle at least 63 cycles after the one before, and the first after reset in any cycle. The jet count is at most 10 in the cycle of ``sums_done`` and holds from there through the last word of the frame, the cycles in which fu_jet_out reads it, and it is free at any other time. Every other result field is free in every cycle, and ``rst_n`` is free after a reset in the first cycle. The model counts the cycles since the last ``sums_done``.

.. list-table:: Result frame proof
   :header-rows: 1
   :widths: 40 12 14 10 8 8

   * - Property
     - Harness
     - Method
     - Depth
     - Result
     - Time
   * - ``a_valid_window``, ``a_no_frame_without_done``: ``jet_tvalid`` is high exactly in the 3 + J cycles that end JET_LATENCY - JET_SUMS_DONE_OFFSET (14) cycles after ``sums_done``, and never before the first ``sums_done`` or after a reset.
     - fu_formal_jet_out
     - prove, abc pdr
     - unbounded
     - pass
     - 5 s
   * - ``a_last_cycle``, ``a_last_valid``, ``a_done_with_last``: ``jet_tlast`` is high on the last word only, 14 cycles after ``sums_done``, and ``out_event_done`` with it.
     - fu_formal_jet_out
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_contiguous``, ``a_header_first``, ``a_header_only_first``, ``a_header_jets``, ``a_frame_length``: the words of a frame are contiguous from the header to ``jet_tlast``, the first word has bit 63 set and the jet count J in bits 19:16, no other word has bit 63 set, and a frame has 3 + J words.
     - fu_formal_jet_out
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - Cover points: a frame of 3 words, a frame of 13 words, and a second frame after a second ``sums_done``.
     - fu_formal_jet_out
     - cover, smtbmc yices
     - 82
     - all reached, the second frame at step 78
     - 9 s

Merge node
==========

``fu_formal_jet_seed_node`` instantiates one ``fu_jet_seed_node`` with a key of 3 bits, once with its head register (REGISTERED = 1, the form of the root and every second level) and once without (REGISTERED = 0). The node copies the candidate bits above the key without looking at them, so the harness uses them as a tag of the input and the entry's number within its stream since the last clear. Since the node never reads those bits, the result holds for any candidate data.

The inputs keep the stream rules of the leaves and of the nodes below. An input holds its entry until it is popped, and an input that shows its end (valid and not real) stays at its end. Valid may rise in any cycle, and the keys of the two streams are free, so the proof includes inputs whose keys rise, as a frame that flags ORDER gives. The consumer pops only a valid node. A clear starts new streams on both inputs and at the output, as ``in_event_start`` clears the leaves and every node of the tree together, and ``rst_n`` is free after a reset in the first cycle.

.. list-table:: Merge node proof
   :header-rows: 1
   :widths: 40 12 14 10 8 8

   * - Property
     - Harness
     - Method
     - Depth
     - Result
     - Time
   * - ``a_left_choice``, ``a_right_choice``, ``a_pop_left_real``, ``a_pop_right_real``: the node takes the left entry when its key is at least the right one or the right input has ended, and the right entry only when its key is greater or the left input has ended, so a tie goes to the left input and an ended input loses to a real one.
     - fu_formal_jet_seed_node
     - prove, abc pdr, both forms
     - unbounded
     - pass
     - 3 s registered, 1 s direct
   * - ``a_left_pop_valid``, ``a_right_pop_valid``, ``a_pop_one``: the node pops only a valid input and one input at a time.
     - fu_formal_jet_seed_node
     - prove, abc pdr, both forms
     - unbounded
     - pass
     - as above
   * - ``a_output_order``: while the real entries of both inputs have not risen since the clear, the real entries of the output do not rise either.
     - fu_formal_jet_seed_node
     - prove, abc pdr, both forms
     - unbounded
     - pass
     - as above
   * - ``a_output_next``, ``a_left_inside``, ``a_right_inside``, ``a_output_end_complete``: the output entry is always the next entry of its input, at most one taken entry is inside the node, and the output shows its end only when both inputs have ended and every entry has left. Every input entry therefore leaves exactly once and in order.
     - fu_formal_jet_seed_node
     - prove, abc pdr, both forms
     - unbounded
     - pass
     - as above
   * - ``a_output_holds``, ``a_output_end_stays``, ``a_output_refills``: the output keeps the stream rules that the node assumes of its inputs, so nodes compose into the tree, and a registered node is valid in the cycle after both inputs are valid, so a stream moves one entry a cycle.
     - fu_formal_jet_seed_node
     - prove, abc pdr, both forms
     - unbounded
     - pass
     - as above
   * - Cover points: a tie taken from the left, a left entry after a right one, the end after two entries of each input, a stalled output, a pop after an input rose, and two entries of each input out.
     - fu_formal_jet_seed_node
     - cover, smtbmc yices, registered
     - 16
     - all reached by step 6
     - 2 s

Seed tree refill
================

Harness
-------

``fu_formal_jet_seed_tree`` instantiates ``fu_jet_seed`` as it is built, with its region leaves, its merge tree and the consumer at the root, at REGIONS = 18 with KEPT = 8 and at REGIONS = 3 with KEPT = 1. The tree at 18 regions has every kind of node of the default size. It has a node without register over two leaves, a registered node over two such nodes, a node without register over two registered nodes, and a registered root over a registered node and a node without register. No smaller size has all four. KEPT does not change fu_jet_seed. The proof at 3 regions runs at the size of the bank ownership proof that discharges one of its assumptions.

The store words are free in every cycle, so every key order is included, and so are words that the stores cannot give. The kept counts are free 4-bit values under the rule below, which includes every count from 0 to 15. ``in_event_start`` is free after reset, which includes starts less than 63 cycles apart, and ``rst_n`` is free after a reset in the first cycle. The cone units and the seed slots do not drive the tree and drop out of the proof.

Environment
-----------

The assumptions of the seed tree proof are listed below with the place where each is shown. The rules on the descriptor and on the counts are both needed. A count or a mask that changes while the merge runs can turn an ended leaf into one that waits for a read under a registered head, and the node above can then be popped while that input has no head.

.. list-table:: Assumptions of the seed tree proof
   :header-rows: 1
   :widths: 40 60

   * - Assumption
     - Where it is discharged
   * - Reset in the first cycle, then ``rst_n`` free
     - No further constraint
   * - The bank and the region enable mask of ``in_event_descriptor`` change only into a cycle in which ``in_event_start`` is high
     - ``a_descriptor_hold`` of the descriptor proof below, at REGIONS = 18 and 3
   * - For 62 cycles after ``in_event_start``, while no new start comes, the kept count of the descriptor's bank stays as it was in the start cycle on every region that the descriptor enables
     - ``a_owned_count_holds`` of the bank ownership proof with ``a_start_after_accept`` and ``a_descriptor_bank``. The start comes in C + 4 with the bank of its event, which is owned from C + 4 through C + 146. That proof holds at REGIONS = 2 and 3, so at 18 regions this assumption rests on the bank checker in simulation

``fu_formal_jet_descriptor`` instantiates ``fu_jet_in`` alone at REGIONS = 18 with KEPT = 8 and at REGIONS = 3 with KEPT = 1. Every input is free, the register file outputs included, so the hold needs neither the commit rule nor the spacing of accepts.

Properties
----------

The properties of the seed tree and descriptor proofs are listed below. The seed tree properties hold for every node of the tree at both sizes.

.. list-table:: Seed tree and descriptor proofs
   :header-rows: 1
   :widths: 40 12 14 10 8 8

   * - Property
     - Harness
     - Method
     - Depth
     - Result
     - Time
   * - ``a_pop_loads``: a registered node that is popped in a cycle without a clear loads its next head in that cycle. The arm of ``fu_jet_seed_node`` that empties a popped head without a load is therefore never taken inside ``fu_jet_seed``.
     - fu_formal_jet_seed_tree
     - prove, abc pdr, 18 and 3 regions
     - unbounded
     - pass
     - 66 s at 18 regions, 3 s at 3 regions
   * - ``a_root_ready``: the root holds a head in every cycle from FIRST_CANDIDATE_PHASE to the end of the merge, so the consumer takes one candidate a cycle.
     - fu_formal_jet_seed_tree
     - prove, abc pdr, 18 and 3 regions
     - unbounded
     - pass
     - as above
   * - ``a_pop_inputs_valid``, ``a_root_pop_valid``: every node, with or without register, is popped only while both its inputs hold a head, and the root only while it holds one.
     - fu_formal_jet_seed_tree
     - prove, abc pdr, 18 and 3 regions
     - unbounded
     - pass
     - as above
   * - ``a_head_inputs_valid``, ``a_phase_age``, ``a_leaf_read_open``: a registered node that holds a head has heads on both inputs, the event phase of fu_jet_seed equals the cycles since ``in_event_start`` while the merge runs, and a leaf holds a candidate only once its reads are open. They make the proof inductive.
     - fu_formal_jet_seed_tree
     - prove, abc pdr, 18 and 3 regions
     - unbounded
     - pass
     - as above
   * - Cover points: for every registered node a pop that loads a real head and a cycle of the merge in which its left input waits for a read, and for every leaf a pop with a read of its next position and a pop of its last candidate.
     - fu_formal_jet_seed_tree
     - cover, smtbmc yices, 18 regions
     - 12
     - all 48 reached by step 10
     - 47 s
   * - ``a_descriptor_hold``: the bank and the region enable mask of ``in_event_descriptor`` change only into a cycle of ``in_event_start``.
     - fu_formal_jet_descriptor
     - prove, abc pdr, 18 and 3 regions
     - unbounded
     - pass
     - 6 s at 18 regions, 2 s at 3 regions
   * - Cover point: a descriptor whose mask changes in a start cycle.
     - fu_formal_jet_descriptor
     - cover, smtbmc yices, 3 regions
     - 12
     - reached at step 5
     - 1 s

The arm that the proof rules out would not lose an entry, because the popped head has already gone to the consumer. It would leave the node empty for a cycle, and the root could then miss a cycle of the examination, which ``a_root_ready`` excludes. The order of the tree as a whole is still not proved.

Staging and commit
==================

``fu_formal_jet_csr`` instantiates ``fu_jet_csr`` at REGIONS = 2 and KEPT = 2. The APB inputs are free, except that PENABLE comes only with PSEL and that the access phase ends with the cycle in which PREADY is high. A transfer is sampled in the first cycle of its access phase. ``in_accept``, ``in_fill_bank``, the error pulses and the event results are free. The harness counts the events in flight and drives ``out_event_done`` itself, in any cycle in which an event is in flight, with at most four in flight at once, which is the most that accepts 63 cycles apart allow over the 193 cycles from an accept edge to C + L. The time from an accept to its result is therefore free, which includes the fixed latency of the design.

The commit model follows the datasheet. A COMMIT write, with byte 0 strobed and bit 1 set, makes a commit pending from the next cycle. A pending commit applies with the edge ending a cycle X that is an accept cycle or an idle cycle, where idle means ENABLE clear in X - 3 to X and no event in flight, and a COMMIT write at that edge leaves nothing pending. The staging registers are 0x040 to 0x05C and REGION_OFFSET of every region below REGIONS.

.. list-table:: Staging and commit proof
   :header-rows: 1
   :widths: 40 12 14 10 8 8

   * - Property
     - Harness
     - Method
     - Depth
     - Result
     - Time
   * - ``a_active_only_by_commit``: the active copy changes only with the edge that applies a pending commit, which is an accept edge or the edge ending an idle cycle.
     - fu_formal_jet_csr
     - prove, abc pdr
     - unbounded
     - pass
     - 10 s
   * - ``a_active_whole_copy``: the edge that applies a commit copies the whole staging copy, every field and the offsets of every region, into the active copy.
     - fu_formal_jet_csr
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_pending_write_refused``, ``a_staging_only_by_write``: a staging write sampled while a commit is pending leaves the staging copy unchanged and completes with PSLVERR, and the staging copy changes only by a staging write sampled with no commit pending.
     - fu_formal_jet_csr
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - ``a_pending_model``, ``a_ready_after_sample``, ``a_enable_set``: COMMIT_PENDING follows the commit model, PREADY is high exactly in the cycle after a transfer is sampled, and the set strobe of ENABLE is high exactly in the first cycle with ENABLE set.
     - fu_formal_jet_csr
     - prove, abc pdr
     - unbounded
     - pass
     - as above
   * - Cover points: a commit applied at an accept and one in an idle cycle, each changing the active copy, a refused staging write, a staging write and a COMMIT write in the cycle of an apply, and a pending commit held while ENABLE is clear and an event is in flight.
     - fu_formal_jet_csr
     - cover, smtbmc yices
     - 12
     - all reached by step 4
     - 2 s

Limits
======

The proofs leave the following to simulation.

* The bank ownership proof holds at REGIONS = 2 and 3 with KEPT = 2 and 1. Larger sizes are not proved.
* The stored words are not in the bank ownership proof. The keeping rule, the global coordinates and the order of positions within a bank are checked against the model in simulation. The proof shows where each write lands and that the kept counts are right, not what is written.
* The readers are not in the bank ownership proof. That fu_jet_seed and fu_jet_cluster read only the bank of their event, within the window to C + 146, and ignore the counts of regions that the event has disabled, is not proved. The top-level tests compare every event with the model. The window end is the schedule's ``JET_CLUSTER_DONE_OFFSET``, not the last read of fu_jet_cluster.
* The bank ownership proof allows a configuration change in any cycle with ENABLE clear for four cycles, which includes idle commits with events in flight. The in-flight part of the idle condition is proved by the staging proof alone.
* The merge node proof covers one node. That the tree of nodes gives the examination order of the datasheet follows from the node properties, each node's output keeping the stream rules that its parent assumes, and is not proved. The leaves' stream rules are checked in simulation only, by the merge node checker.
* The result frame proof checks bit 63 and the jet count of the header. The other fields of the result words are checked against the model in simulation.
* The staging proof does not cover reads, the sticky bits, the interrupt or the counters, and holds at REGIONS = 2.
* fu_jet_seed beyond the merge node and the refill of the tree, among it the order of the tree as a whole, fu_jet_cluster, fu_jet_sums and fu_jet_cone have no proof. The RAM macro path of ``fu_ram_1r1w`` (``FU_ASAP7_MACROS``) is in no proof.

Simulation checkers
===================

Each proof is restated as concurrent assertions in a checker of ``dv/jet/formal`` that binds into the design, with the models of its harness. The bank checker is bound into fu_jet_top and reads fu_jet_in and the stores by name. It keeps its own registers of the values of the cycle before and of each check that spans an edge, and states those checks with ``|->`` on the registered condition, because ``$stable`` and ``|=>`` on signals declared in generate blocks give false results in Verilator 5.052. The merge node checker is bound into every node of the tree and checks the input stream rules as assertions, and it checks exactly-once delivery by keeping the entry taken into a registered node until it leaves. The result frame checker states the last word with a sequence (``sums_done |-> ##14 jet_tlast``), and the staging checker the copy with ``$past``.

.. list-table:: Concurrent checkers
   :header-rows: 1
   :widths: 32 18 50

   * - File
     - Bound into
     - Properties
   * - fu_formal_jet_bank_sva.sv
     - fu_jet_top
     - The bank ownership and spacing proofs at the full region count.
   * - fu_formal_jet_out_sva.sv
     - fu_jet_out
     - The result frame proof with the rules of its environment.
   * - fu_formal_jet_seed_node_sva.sv
     - fu_jet_seed_node
     - The merge node proof for both forms, with the stream rules of its inputs.
   * - fu_formal_jet_csr_sva.sv
     - fu_jet_csr
     - The staging and commit proof at the full region count, with the APB rules and the event count of its environment.
   * - fu_formal_jet_seed_tree_sva.sv
     - fu_jet_seed
     - The pop and head rules of the seed tree refill proof, ``a_pop_inputs_valid`` and ``a_head_inputs_valid``, in every node at the build's size.
   * - fu_formal_jet_descriptor_sva.sv
     - fu_jet_in
     - The descriptor hold proof.

``dv/jet/run_test.sh`` and the coverage build bind every checker of ``dv/jet/checkers`` and every ``*_sva.sv`` of ``dv/jet/formal`` by default. Before that default, a run named the files in ``JET_CHECKERS``. With the four checkers above that existed then bound next to those of ``dv/jet/checkers``, except ``fu_jet_cluster_checker.sv``, which did not build against the RTL of the time, the 50 tests of ``dv/jet/tests.list`` ran at REGIONS = 18 and KEPT = 8 without an assertion failure and passed the model check.

