===========================
Fusilier-PF formal proofs
===========================

.. sectnum::

Method
======

The formal proofs check the units where simulation most easily misses a fault: the output buffer and drop rule, the register file and its two configuration banks, the link frame tracker, the bitonic sort block, the cluster track sums, and the minimum tree and muon arbitration of the linker. Each proof is a SymbiYosys job in ``dv/formal``. Its harness instantiates one unit, drives the inputs as the neighbouring units and the APB host may drive them, and states every property as an immediate assertion or a clocked ``assert property`` of one expression. Yosys reads the RTL and the harness through ``read_slang``.

A proof runs in one of three modes. In prove mode the property holds in every reachable state, shown by k-induction (smtbmc with yices or bitwuzla) or by property-directed reachability (abc pdr). In bmc mode the property holds on every trace up to the stated depth in cycles from reset, and nothing is claimed beyond it. In cover mode every cover statement of the harness is reached within the stated depth, which shows that the traces a proof speaks of exist. Proofs that name a reduced size hold at that size only.

``dv/formal/run_formal.sh <build>`` runs every ``.sby`` file of ``dv/formal``, or of the folder named by a second argument, up to ``FORMAL_JOBS`` at a time (default four, or the core count when that is lower) with the deepest first. It prints one line per proof with its mode, depth, engine, result and run time, then the wall time of the whole run, and ends with ``formal: N passed, M failed``. A proof that fails, errors, ends undecided or passes its time limit of 1,800 s (``FORMAL_TIMEOUT``) counts as failed, and so does a cover run that leaves a cover statement unreached. The formal make target runs this script with the build folder ``build/formal``.

Every property is also written as a concurrent assertion in a bindable checker module, ``dv/formal/fu_formal_<unit>_sva.sv``, so that the testbench checks it in Verilator on every test. Section 5 lists the checkers.

Proofs
======

The proofs are listed below. Times are those of one run of ``dv/formal/run_formal.sh build/formal``, the command of ``make formal``, with four proofs at a time on an 8-core machine shared with other jobs (load average about 19), and vary with the machine and its load. That run took 382 s of wall time in all. The last column names what each proof leaves out, and section 4 gives the limits in full.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 11 13 32 11 5 5 23

   * - Proof
     - Harness
     - Properties
     - Mode and depth
     - Result
     - Time
     - Leaves out
   * - fu_in_frame
     - fu_formal_in_frame.sv
     - A header in an open frame raises the error. A header on a pending frame that is not closed, dropped or flushed raises the error, and no other word does. A frame becomes pending only after a word with ``tlast`` inside a frame. A close, drop or flush takes the pending frame. Open and pending follow a model of the framing rules and are never both set, and the pending ID is the ID of the frame's header.
     - prove, k-induction, depth 4
     - pass
     - 3 s
     - The close decision over five links, the older-ID discard and the close spacing of fu_in.
   * - fu_csr
     - fu_formal_csr.sv
     - The busy count of each bank equals the events latched and not yet retired, so it never wraps. A configuration vector changes only with the edge that ends the first access cycle of an error-free write to its bank while the bank was writable under the bank rules. A write to a bank that is not writable returns PSLVERR. A table RAM is written only by such a write. A table read of a busy bank never issues a RAM read and returns PSLVERR. PREADY comes only in the access phase and never in reset, PSLVERR only with PREADY, and read data is zero on error and on writes. PREADY is low in the first access cycle of every transfer. A write takes one wait state, and its PSLVERR is the decision of its first access cycle. A read takes one, and a table read that goes to the RAM exactly two. The STATUS value and the busy error of a read come from the cycle before it completes. Enable, active bank and swap pending follow a model of the bank rules, and STATUS reads back that model.
     - prove, k-induction, depth 4
     - pass
     - 34 s
     - Counters other than the busy counts, sticky bits, interrupt, read-back of bank registers and table contents.
   * - fu_sort_block
     - fu_formal_sort_block.sv
     - With one-bit keys, after a load or sixteen shifts and then stages 0 to 9 in order, the keys are ordered (non-increasing) and hold as many ones as went in.
     - bmc, depth 28, which spans the whole program
     - pass
     - 49 s
     - Keys wider than one bit, which fu_sort_threshold covers up to width 4.
   * - fu_sort_threshold
     - fu_formal_sort_threshold.sv
     - At key width 4, every step of the block (load, shift or any stage, in any order) commutes with every threshold map. The block is then a compare-exchange network, so the one-bit result of fu_sort_block holds for 4-bit keys.
     - prove, k-induction, depth 1
     - pass
     - 21 s
     - Key widths above 4, up to the 23 bits of fu_sort. The merge, the ordered key store and the truncation to 32 in fu_sort.
   * - fu_out_stream
     - fu_formal_out.sv
     - ``out_tvalid`` is held and ``out_tdata`` and ``out_tlast`` are stable until the handshake. No gap inside an event. ``out_tvalid`` is low in reset.
     - prove, k-induction, depth 3
     - pass
     - 4 s
     - Nothing of the stream rules. The proof runs at CANDIDATES = 4.
   * - fu_out_framing
     - fu_formal_out.sv
     - Every event is a header followed by exactly count candidate words with ``tlast`` on the last, and a header-only event has ``tlast`` on the header. Every retire is an emit or a drop and never both, and an emit retires in the cycle after its last handshake.
     - prove, abc pdr, unbounded
     - pass
     - 6 s
     - A count above CANDIDATES, which fu_out_order bounds. The proof runs at CANDIDATES = 2.
   * - fu_out_order
     - fu_formal_out.sv
     - A watched event is presented in close order with its own ID, mode, bank, flags and count, no earlier than S and no later than S + SLACK. It is dropped only after its deadline and only while the link was busy, is resolved within two cycles of its deadline, and retires once with its bank. Its candidate word at a chosen position carries the index that the sorter gave. Its buffer slot is neither reallocated nor written by another event while it is held. At most four events wait, and a free slot exists at every sort start.
     - bmc, abc bmc3, depth 70
     - pass
     - 381 s
     - Everything past 70 cycles. A second event starts no earlier than cycle 63 and reaches its schedule after the bound, so no drop, hold across events or slot reuse is reached here. fu_out_drop reaches the drop and the late header. Candidate word fields other than the index. The proof runs at CANDIDATES = 2.
   * - fu_esum_accumulate
     - fu_formal_esum_accumulate.sv
     - For any stream of updates, one a cycle in either bank to any cluster, the same cluster in consecutive cycles included, a scan read returns the saturating sum of the updates to its bank and cluster since the last clear of that bank. The newest value the unit holds for an entry (the modify stage, else the write-back stage, else the stored sum under its touched flag, else zero) always equals a shadow sum that takes each update in the cycle it enters, so no update is lost or counted twice. The watched bank and cluster are free and held, so this holds for every entry.
     - prove, k-induction, depth 8
     - pass
     - 7 s
     - The filter in fu_esum that turns link results into updates, and the scan, calibration and neutral stages. The proof runs at the full size, EM = 15.
   * - fu_esum_accumulate_cover
     - fu_formal_esum_accumulate.sv
     - Three updates of the watched entry in consecutive cycles, an update of the same cluster in the other bank between two of them, and a scan read of a saturated sum are each reached.
     - cover, depth 16
     - pass
     - 8 s
     - Nothing beyond the fu_esum_accumulate proof.
   * - fu_link_min_tree
     - fu_formal_link_min_tree.sv
     - Three cycles after its inputs, the tree output is valid exactly when an input was valid. The payload names a valid lane whose key is the output key, no valid lane has a smaller key, and no lower valid lane has an equal key. Each lane carries its index as payload, as in fu_link.
     - prove, k-induction (bitwuzla), depth 4
     - pass
     - 145 s
     - Tree sizes other than 1 to 8 and 20 inputs, which hold the lane counts 6 and 20 of the reduced and the full-size build. The lane distances and the cut test of fu_link that feed the tree.
   * - fu_link_muon
     - fu_formal_link_muon.sv
     - After every update, the best track of each muon is its hit (a valid track within MUON_CUT) with the smallest dR2, lower track index on equal dR2. Three cycles after the last track of an event, a muon is linked exactly when it has a hit and no other muon with the same best track has a smaller dR2, or an equal dR2 and a lower index. A linked muon names its best track, which is a hit of that muon, and no two linked muons name one track. The linked outputs change only at a resolve. A muon has one track field, so it links at most one track.
     - prove, k-induction, depth 8
     - pass
     - 114 s
     - Events of more than 4 tracks, where fu_link sends 30. The distances of fu_link_lane and the track match and result flags of fu_link. The proof runs at MUONS = 4.
   * - fu_link_muon_cover
     - fu_formal_link_muon.sv
     - For every muon, a loss of its best track to another muon and a tie between two of its hits are reached, and muon 0 keeps a track on a tie with another muon.
     - cover, depth 16
     - pass
     - 14 s
     - Nothing beyond the fu_link_muon proof.
   * - fu_out_drop
     - fu_formal_out_drop.sv
     - Every header presented belongs to the oldest unresolved event, with its count and bank, and comes no earlier than S and no later than S + SLACK. The oldest waiting event is presented in the cycle after a free link from S on, up to S + SLACK. A drop takes the oldest unresolved event and retires its bank, only at or after its deadline and only while the link was busy, and it is taken at the edge that ends cycle S + SLACK - 1 when the link is still held after that edge. Every waiting event is resolved within two cycles of its deadline, nothing resolves while no event waits, an emit and a drop never share a cycle, an emit retires the bank of the event presented last, and a slot is free at every sort start. So no event is emitted after a later one.
     - bmc, abc bmc3, depth 120
     - pass
     - 268 s
     - Everything past 120 cycles, where a third event would start. Candidate words, and ID bits above the close sequence number. The proof runs at CANDIDATES = 2.
   * - fu_out_drop_cover
     - fu_formal_out_drop.sv
     - Within 120 cycles a drop is reached, a late header that follows the previous last word with no idle cycle is reached, and an event is emitted after a later event was dropped.
     - cover, depth 120
     - pass
     - 100 s
     - Nothing beyond the fu_out_drop proof.

Environment
===========

Each harness constrains only what the neighbouring units and the APB host guarantee, apart from the reduced sizes and value ranges that its row names. The assumptions are listed below, and a proof says nothing about inputs that break them.

.. list-table:: Assumptions of each proof
   :header-rows: 1
   :widths: 18 82

   * - Proof
     - Assumptions
   * - fu_in_frame
     - Reset in the first cycle. Every other input is free in every cycle, including close, drop and flush on a link without a pending frame.
   * - fu_csr
     - Reset in the first cycle, then ``rst_n`` free. The APB host keeps the protocol: a setup phase before each access phase, and address, direction, data and strobes held until PREADY. A retire names a bank with an event in flight, and at most 8 events are in flight, since the schedule holds far fewer. TRACKS, HADRONIC, EM and MUONS are 4, 3, 2 and 1, which changes only CONFIG_ID.
   * - fu_sort_block
     - The block is driven as fu_sort drives it: a load in one cycle or shifts in sixteen, then stages 0 to 9 in consecutive cycles. Keys are one bit wide.
   * - fu_sort_threshold
     - Load, shift, sort and stage are free in every cycle, and the threshold is held. The two blocks start from equal images.
   * - fu_out_stream, fu_out_framing, fu_out_order
     - Reset in the first cycle, then ``rst_n`` free. ``sort_start`` at least 63 cycles apart and only out of reset, ``sort_count`` at most CANDIDATES, ``sort_index_valid`` in the first ``sort_count`` cycles from ``sort_start``. Descriptor, indices, payload read data and ``out_tready`` are free. SLACK of each bank is free and held for the whole trace. CANDIDATES is 2 for framing and order and 4 for the stream proof.
   * - fu_esum_accumulate, fu_esum_accumulate_cover
     - Reset in the first cycle, then ``rst_n`` free, with no update in reset. Updates, clears and scan reads are free in every cycle, with clusters and read addresses below 20 + EM. A clear or a scan read of a bank meets no update of that bank in the same cycle or in the two before, as fu_esum schedules them, and the checker of section 5 asserts this in every test. The watched bank and cluster are free and held.
   * - fu_link_min_tree
     - Reset in the first cycle, then ``rst_n`` free. Valid bits and keys are free in every cycle. Keys are 14 bits and payloads 6 bits wide, as in fu_link.
   * - fu_link_muon, fu_link_muon_cover
     - Reset in the first cycle, then ``rst_n`` free, with no update in reset. Each event updates tracks 0 to 3 in index order with first on track 0 and last on track 3, gaps between updates are allowed, and the next event starts at least three cycles after the last update, where fu_link leaves more than 30. Track valid and the distances are free at every update. The muon valid bits and MUON_CUT are free and held within an event.
   * - fu_out_drop, fu_out_drop_cover
     - Reset in the first cycle only. The first sort start is in cycle 1. Before it the unit is idle and holds its reset state, apart from timers of empty slots that a start reloads, so a later first start only shifts the trace. Later sort starts at least 63 cycles apart, ``sort_count`` at most 2 and ``sort_index_valid`` as for the other fu_out proofs. Payloads and indices are zero, and the descriptor carries the close sequence number as its ID and a free bank. SLACK of each bank is free and held. ``out_tready`` is free.

Limits
======

The proofs leave the following to simulation. Each item is checked by the concurrent checkers of section 5 and the top-level tests, not by a proof.

* fu_out_order is bounded at 70 cycles. Sort starts are at least 63 cycles apart and at CANDIDATES = 2 an event is presented no earlier than 50 cycles after its sort start, so within that bound only the first event is presented and no event is ever dropped. The properties of a single event (schedule, deadline, header fields, candidate index, slot ownership while filling and emitting) are proved to that depth. An unbounded run of the same properties with abc pdr proved none of them within 600 s.
* fu_out_drop carries the order, time and drop properties to 120 cycles, with the first sort start in cycle 1. The second event starts in cycle 64 or later, and while the sink holds the first event it is dropped or presented late, as fu_out_drop_cover shows with a drop in cycle 115 and a late header in cycle 116. A third event starts in cycle 127 at the earliest, after the bound, so the order of three or more events, holds across more than one event boundary, and slot reuse are reached only in simulation. A run to 180 cycles, which would present a third event, passed 132 cycles in 244 s and was stopped.
* The candidate word check of fu_out_order covers the index field only. Type, weight, coordinates and pT of a candidate word are checked in simulation only.
* The drops field of the header, OUTPUT_STALL and the out_status_set pulses of fu_out are not proved.
* A SLACK change while a bank holds no event is not covered, since SLACK is held for the whole trace.
* fu_csr proves no counter other than the busy counts, no register read-back value other than STATUS, and no table contents. The interrupt and sticky bits are not proved.
* fu_sort_block proves ordering and permutation for one-bit keys, and fu_sort_threshold carries them to key width 4, not to the full width of 23 bits. The two-block merge of fu_sort, its ordered key store and truncation to 32 are not proved.
* fu_in_frame proves one link tracker alone. The close decision over five links, the older-ID discard and the close spacing of fu_in are not proved.
* fu_esum_accumulate proves the track sums of fu_esum alone. The filter that turns link results into updates, the scan, the calibration and the neutral list are checked in simulation only.
* fu_link_min_tree proves the trees of 1 to 8 and 20 inputs, and fu_link_muon the muon unit with events of 4 tracks. The lane distances, the pass combine, the result flags and the track read sequencer of fu_link are checked in simulation only.
* No proof covers fu_pv or fu_puppi.

Simulation checkers
===================

The checker modules below restate the properties as concurrent assertions with implications, and each file ends with the ``bind`` that places it in its unit. The sort block checkers bind into fu_sort, once per block, because the block has no reset. The testbench build compiles them with the bound checkers of ``dv/checkers``. With all seven bound, the 60 tests of ``dv/tests/tests.list`` ran without an assertion failure and passed the log checker (``make test-top``).

.. list-table:: Concurrent checkers
   :header-rows: 1
   :widths: 32 18 50

   * - File
     - Bound into
     - Properties
   * - fu_formal_in_frame_sva.sv
     - fu_in_frame
     - The fu_in_frame proof, with the same frame model.
   * - fu_formal_csr_sva.sv
     - fu_csr
     - The fu_csr proof, with the same bank model, and every retire names a busy bank.
   * - fu_formal_sort_block_sva.sv
     - fu_sort_block
     - Stages run in order, each stage equals a reference compare-exchange stage at full key width and keeps the keys a permutation, and the keys are ordered after stage 9.
   * - fu_formal_out_sva.sv
     - fu_out
     - The fu_out_stream, fu_out_framing, fu_out_order and fu_out_drop proofs for every event rather than one watched event, with whole candidate words compared against what the sorter and payload stores supplied. The header and drop decisions of the oldest waiting event are due in the cycle that the drop rule names.
   * - fu_formal_esum_accumulate_sva.sv
     - fu_esum_accumulate
     - A shadow sum for every entry of both banks, compared with the sum at every scan read. The entry invariant that carries the induction stays in the proof. The environment of the proof: updates and reads in range, and no clear or scan read of a bank in the cycle of an update to that bank or the two after.
   * - fu_formal_link_min_tree_sva.sv
     - fu_link_min_tree
     - Three cycles after its inputs, the tree gives the key and payload of the lowest-index minimum of the valid inputs, and is valid exactly when an input was.
   * - fu_formal_link_muon_sva.sv
     - fu_link_muon
     - The fu_link_muon proof over all 32 track slots, with the same reference best track and arbitration.
