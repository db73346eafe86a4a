===========================
Fusilier-PF formal proofs
===========================

.. sectnum::

Method
======

The formal proofs check the units where simulation most easily misses a fault: the output buffer and drop rule, the register file and its two configuration banks, the link frame tracker, the bitonic sort block, the cluster track sums and the filter that feeds them, the vertex association, and the minimum tree and muon arbitration of the linker. Each proof is a SymbiYosys job in ``dv/formal``. Its harness instantiates one unit, drives the inputs as the neighbouring units and the APB host may drive them, and states every property as an immediate assertion or a clocked ``assert property`` of one expression. Yosys reads the RTL and the harness through ``read_slang``.

A proof runs in one of three modes. In prove mode the property holds in every reachable state, shown by k-induction (smtbmc with yices or bitwuzla) or by property-directed reachability (abc pdr). Where k-induction needs more than the properties, the harness states the strengthening invariants as further assertions (named ``i_`` and unnamed ones in generate loops), so they are proved as well. In bmc mode the property holds on every trace up to the stated depth in cycles from reset, and nothing is claimed beyond it. In cover mode every cover statement of the harness is reached within the stated depth, which shows that the traces a proof speaks of exist. Proofs that name a reduced size hold at that size only.

``dv/formal/run_formal.sh <build>`` runs every ``.sby`` file of ``dv/formal``, or of the folder named by a second argument, up to ``FORMAL_JOBS`` at a time (default four, or the core count when that is lower) with the deepest first. It prints one line per proof with its mode, depth, engine, result and run time, then the wall time of the whole run, and ends with ``formal: N passed, M failed``. A proof that fails, errors, ends undecided or passes its time limit of 1,800 s (``FORMAL_TIMEOUT``) counts as failed, and so does a cover run that leaves a cover statement unreached. The formal make target runs this script with the build folder ``build/formal``.

Every property is also written as a concurrent assertion in a bindable checker module, ``dv/formal/fu_formal_<unit>_sva.sv``, so that the testbench checks it in Verilator on every test. Section 5 lists the checkers.

Proofs
======

The proofs are listed below. Times are those of one run of ``dv/formal/run_formal.sh`` over the whole list, the script of ``make formal``, with two proofs at a time (``FORMAL_JOBS=2``) on an 8-core machine shared with other jobs (load average 20 to 23), and vary with the machine and its load. That run took 304 s of wall time in all. The last column names what each proof leaves out, and section 4 gives the limits in full.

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
     - 45 s
     - Counters other than the busy counts, sticky bits, interrupt, read-back of bank registers and table contents.
   * - fu_sort_block
     - fu_formal_sort_block.sv
     - With one-bit keys, after a load or sixteen shifts and then stages 0 to 9 in order, the keys are ordered (non-increasing) and hold as many ones as went in.
     - bmc, depth 28, which spans the whole program
     - pass
     - 48 s
     - Keys wider than one bit, which fu_sort_threshold covers up to width 4.
   * - fu_sort_threshold
     - fu_formal_sort_threshold.sv
     - At key width 4, every step of the block (load, shift or any stage, in any order) commutes with every threshold map. The block is then a compare-exchange network, so the one-bit result of fu_sort_block holds for 4-bit keys.
     - prove, k-induction, depth 1
     - pass
     - 21 s
     - Key widths above 4, up to the 23 bits of fu_sort. The merge, the ordered key store and the truncation to CANDIDATES in fu_sort.
   * - fu_sort_block_reduced
     - fu_formal_sort_block.sv
     - The properties of fu_sort_block for the block of four keys of the reduced size, after a load or four shifts and then stages 0 to 2 in order.
     - bmc, depth 10, which spans the whole program
     - pass
     - 2 s, in a run of the four sort proofs alone
     - As fu_sort_block.
   * - fu_sort_threshold_reduced
     - fu_formal_sort_threshold.sv
     - The property of fu_sort_threshold for the block of four keys of the reduced size, at key width 4.
     - prove, k-induction, depth 1
     - pass
     - 3 s, in a run of the four sort proofs alone
     - As fu_sort_threshold.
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
     - 7 s
     - A count above CANDIDATES, which fu_out_order bounds. The proof runs at CANDIDATES = 2.
   * - fu_out_order
     - fu_formal_out_order.sv
     - Events are resolved (presented or dropped) in close order and at most two wait. A header presented belongs to the oldest unresolved event and carries its ID, mode, bank, flags and count, and its drops field equals the number of drops since the previous header, saturating at 255. A header comes no earlier than S and no later than S + SLACK, and the oldest waiting event is presented in the cycle after a free link from S on. A drop takes the oldest unresolved event and retires its bank, only at or after its deadline and only while the link was busy, and it is taken at the edge that ends cycle S + SLACK - 1 when the link is still held after that edge. The oldest event is resolved within two cycles of its deadline, or of the resolution of the event before it when its deadline passed while that one waited. An emit and a drop never share a cycle, and an emit retires the bank of the event presented last. Every candidate word accepted equals the word built from the index and payload that the sorter and payload stores gave for its position. A sort start finds a free slot and never takes the slot of a waiting event or of the event on the link, and buffer writes go only to the slot of the newest event. So no event is emitted after a later one, at any number of events.
     - prove, k-induction (bitwuzla), depth 1
     - pass
     - 37 s
     - Events of more than 2 candidates, which fu_out_order_full covers without candidate words. OUTPUT_STALL and the ``out_status_set`` pulses. The proof runs at CANDIDATES = 2.
   * - fu_out_order_full
     - fu_formal_out_order.sv
     - The properties of fu_out_order apart from the candidate words, at CANDIDATES = 32. An event is then scheduled as early as 20 cycles after its sort start, so it can be presented or dropped while its words are still being written.
     - prove, k-induction (bitwuzla), depth 1
     - pass
     - 44 s
     - Candidate words. OUTPUT_STALL and the ``out_status_set`` pulses.
   * - fu_out_order_cover
     - fu_formal_out_order.sv
     - Within 120 cycles a drop is reached, a late header that follows the previous last word with no idle cycle is reached, and an event is emitted after a later event was dropped.
     - cover, depth 120
     - pass
     - 91 s
     - Nothing beyond the fu_out_order proof.
   * - fu_esum_accumulate
     - fu_formal_esum_accumulate.sv
     - For any stream of updates, one a cycle in either bank to any cluster, the same cluster in consecutive cycles included, a scan read returns the saturating sum of the updates to its bank and cluster since the last clear of that bank. The newest value the unit holds for an entry (the modify stage, else the write-back stage, else the stored sum under its touched flag, else zero) always equals a shadow sum that takes each update in the cycle it enters, so no update is lost or counted twice. The watched bank and cluster are free and held, so this holds for every entry.
     - prove, k-induction, depth 8
     - pass
     - 6 s
     - The filter in fu_esum that turns link results into updates, which fu_esum_filter proves, and the scan, calibration and neutral stages. The proof runs at the full size, EM = 15.
   * - fu_esum_accumulate_cover
     - fu_formal_esum_accumulate.sv
     - Three updates of the watched entry in consecutive cycles, an update of the same cluster in the other bank between two of them, and a scan read of a saturated sum are each reached.
     - cover, depth 16
     - pass
     - 11 s
     - Nothing beyond the fu_esum_accumulate proof.
   * - fu_esum_filter
     - fu_formal_esum_filter.sv
     - One cycle after a link result, fu_esum_accumulate takes an update exactly when the result lies in the first TRACKS cycles from ``link_start`` of a barrel or endcap event, its track is valid, it names a cluster, and no muon is linked to it. The update carries the result's cluster, its track pT and bit 0 of the event's SLOT4 field as the bank, so every such result gives exactly one update and no other update occurs. Updates and scan reads name clusters below 20 + EM. A clear of a bank at ``link_start`` meets no update of that bank in the same cycle or the two before, a scan read meets no update of its bank in the same cycle or the two before, and the scan of an event ends before the next handover.
     - prove, k-induction, depth 4
     - pass
     - 3 s
     - The scan against the mode's cluster counts, the calibration and the neutral list. The proof runs at the full size, TRACKS = 30, HADRONIC = 20 and EM = 15.
   * - fu_esum_filter_reduced
     - fu_formal_esum_filter.sv
     - The fu_esum_filter properties at the reduced size, TRACKS = 8, HADRONIC = 6 and EM = 4, where the scan starts late enough to end before the next handover rather than three cycles after the last result.
     - prove, k-induction, depth 4
     - pass
     - 2 s
     - As fu_esum_filter.
   * - fu_esum_filter_cover
     - fu_formal_esum_filter.sv
     - At the full size, an update from the last result slot of an event and a scan read of an event after the next event's ``link_start`` are each reached.
     - cover, depth 70
     - pass
     - 65 s
     - Nothing beyond the fu_esum_filter proof.
   * - fu_pv_vertex
     - fu_formal_pv.sv
     - Three cycles after a result in the first TRACKS cycles from ``link_start``, ``pv_key_valid`` is high exactly when the track is valid, primary and not an overlap track, with the track's pT and index. A track is primary when no vertex is valid, or when abs(z0 - z_vertex) is at most Z0_CUT of its eta band, where the vertex choice, the eta edges and the cuts are those of the datasheet for the event's mode and bank. A reference list write occurs exactly for every primary track, overlap tracks included, at the next list position of the event in its SLOT3 bank, with the track's phi, eta and pT. The reference count at ``pv_done`` is the number of primary tracks of the event.
     - prove, k-induction, depth 4
     - pass
     - 7 s
     - The charged payload store, the NO_VERTEX flag and status pulse, and the timing of ``pv_start`` and the descriptor. The proof runs at the full size, TRACKS = 30.
   * - fu_link_min_tree
     - fu_formal_link_min_tree.sv
     - Three cycles after its inputs, the tree output is valid exactly when an input was valid. The payload names a valid lane whose key is the output key, no valid lane has a smaller key, and no lower valid lane has an equal key. Each lane carries its index as payload, as in fu_link.
     - prove, k-induction (bitwuzla), depth 4
     - pass
     - 160 s
     - Tree sizes other than 1 to 8 and 20 inputs, which hold the lane counts 3 and 20 of the reduced and the full-size build. The lane distances and the cut test of fu_link that feed the tree.
   * - fu_link_muon
     - fu_formal_link_muon.sv
     - After every update, the best track of each muon is its hit (a valid track within MUON_CUT) with the smallest dR2, lower track index on equal dR2. Three cycles after the last track of an event, a muon is linked exactly when it has a hit and no other muon with the same best track has a smaller dR2, or an equal dR2 and a lower index. A linked muon names its best track, which is a hit of that muon, and no two linked muons name one track. The linked outputs change only at a resolve. A muon has one track field, so it links at most one track.
     - prove, k-induction, depth 8
     - pass
     - 175 s
     - Events of more than 4 tracks, where fu_link sends 30. Muons that update in different passes, which fu_link has when a pass boundary falls between two muon lanes, and which fu_link_muon_split proves for one split. The distances of fu_link_lane and the track match and result flags of fu_link. The proof runs at MUONS = 4 with every muon updated in one pass.
   * - fu_link_muon_split
     - fu_formal_link_muon.sv
     - The fu_link_muon properties with muons 0 and 1 updated in a first pass over the tracks and muons 2 and 3 in a second, as where a pass boundary of fu_link falls between muon lanes. The search of an event ends with the last track of the second pass.
     - prove, k-induction, depth 8
     - pass
     - 51 s
     - Other splits and more than two muon passes, which fu_link has with fewer lanes. The rest as for fu_link_muon.
   * - fu_link_muon_cover
     - fu_formal_link_muon.sv
     - For every muon, a loss of its best track to another muon and a tie between two of its hits are reached, and muon 0 keeps a track on a tie with another muon.
     - cover, depth 16
     - pass
     - 12 s
     - Nothing beyond the fu_link_muon proof.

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
   * - fu_sort_block, fu_sort_block_reduced
     - The block is driven as fu_sort drives it: a load in one cycle or shifts in B cycles, then stages 0 to S - 1 in consecutive cycles. B is 16 with S = 10 for fu_sort_block and 4 with S = 3 for the reduced proof. Keys are one bit wide.
   * - fu_sort_threshold, fu_sort_threshold_reduced
     - Load, shift, sort and stage are free in every cycle, and the threshold is held. The two blocks start from equal images.
   * - fu_out_stream, fu_out_framing
     - Reset in the first cycle, then ``rst_n`` free. ``sort_start`` at least 63 cycles apart and only out of reset, ``sort_count`` at most CANDIDATES, ``sort_index_valid`` in the first ``sort_count`` cycles from ``sort_start``. Descriptor, indices, payload read data and ``out_tready`` are free. SLACK of each bank is free and held for the whole trace. CANDIDATES is 2 for framing and 4 for the stream proof.
   * - fu_out_order, fu_out_order_full
     - Reset in the first cycle, then ``rst_n`` free. ``sort_start`` at least 63 cycles apart and only out of reset, ``sort_count`` at most CANDIDATES, ``sort_index_valid`` in the first ``sort_count`` cycles from ``sort_start``. Descriptor, indices, payload read data and ``out_tready`` are free. SLACK of a bank is free and may change in any cycle in which no unresolved event and no event on the link belongs to that bank, which the bank rules of fu_csr guarantee because a bank stays busy until its events retire. CANDIDATES is 2 for fu_out_order and 32 for fu_out_order_full.
   * - fu_out_order_cover
     - Those of fu_out_order at CANDIDATES = 2, and besides them reset only in the first cycle and the first sort start in cycle 1 (``COVER_TRACE``). The run has no candidate words (``CHECK_WORDS`` = 0), because a cover run reads no assertion.
   * - fu_esum_accumulate, fu_esum_accumulate_cover
     - Reset in the first cycle, then ``rst_n`` free, with no update in reset. Updates, clears and scan reads are free in every cycle, with clusters and read addresses below 20 + EM. A clear or a scan read of a bank meets no update of that bank in the same cycle or in the two before, as fu_esum schedules them. fu_esum_filter proves this of fu_esum, and the checker of section 5 asserts it in every test. The watched bank and cluster are free and held.
   * - fu_esum_filter, fu_esum_filter_reduced, fu_esum_filter_cover
     - Reset in the first cycle, then ``rst_n`` free. ``link_start`` at least 63 cycles apart and only out of reset, and bit 0 of the SLOT4 field of each event differs from that of the event before since reset, because fu_in steps SLOT4 once per event. The descriptor and the link results are free in every cycle, outside the window of an event included, except that a valid result that names a cluster names a hadronic cluster below HADRONIC or an EM cluster from 20 to 19 + EM. Configuration, cluster records and the gain are tied to zero, because no property reads them.
   * - fu_pv_vertex
     - Reset in the first cycle, then ``rst_n`` free. ``link_start`` at least 63 cycles apart and only out of reset. The configuration of both banks, the descriptor and the link results are free in every cycle, except that an event in the reserved mode carries no valid result, because fu_in masks its track link.
   * - fu_link_min_tree
     - Reset in the first cycle, then ``rst_n`` free. Valid bits and keys are free in every cycle. Keys are 14 bits and payloads 6 bits wide, as in fu_link.
   * - fu_link_muon, fu_link_muon_split, fu_link_muon_cover
     - Reset in the first cycle, then ``rst_n`` free, with no update in reset. Each event updates tracks 0 to 3 in index order with first on track 0 and last on track 3, gaps between updates are allowed, and the next event starts at least three cycles after the last update, where fu_link leaves more than 30. Track valid and the distances are free at every update. The muon valid bits and MUON_CUT are free and held within an event. In fu_link_muon_split an event is two such passes, with any gap between them.

Limits
======

The proofs leave the following to simulation. Each item is checked by the concurrent checkers of section 5 and the top-level tests, not by a proof.

* fu_out_order and fu_out_order_full hold in every reachable state at their sizes. Their induction rests on invariants that tie the event records of the harness to the order queue, slots, timers, buffer words, drop counter and emission state of fu_out, and these are proved with the properties. Candidate words are proved at CANDIDATES = 2 only. fu_out_order_cover reaches a drop, a late header and an emit after a drop on the same harness at CANDIDATES = 2 only. A drop is first reached about 115 cycles after reset, so the cover run keeps reset released and starts the first event in cycle 1. Without these two assumptions the run was still searching step 113 after seven minutes and was stopped.
* fu_out_order bounds the resolution of the oldest event from its deadline or from the resolution of the event before it. A bound from the deadline alone does not hold in general. When the two banks have different SLACK, an event whose deadline passes while an earlier event waits is dropped only once that event is resolved, as the drop rule of the interface datasheet states, which takes three events. The checker of section 5 uses the same bound. A cover statement of this case (an unresolved oldest event more than two cycles past its deadline), added to the fu_out_order_cover harness and run once outside ``make formal`` with depth 190, was reached at step 180 after 541 s. In that trace three events start at steps 1, 64 and 127, the first holds the link, and the second and third are dropped at steps 178 and 180. The statement is not part of ``make formal`` because of its run time.
* OUTPUT_STALL and the out_status_set pulses of fu_out are not proved.
* fu_out_stream and fu_out_framing hold SLACK for the whole trace. fu_out_order lets SLACK change while its bank holds no waiting event and no event on the link.
* fu_csr proves no counter other than the busy counts, no register read-back value other than STATUS, and no table contents. The interrupt and sticky bits are not proved.
* fu_sort_block proves ordering and permutation for one-bit keys, and fu_sort_threshold carries them to key width 4, not to the full width of 23 bits. The blocks of 16 and of 4 keys are proved, not those of 2 and 8. The two-block merge of fu_sort, its ordered key store and truncation to CANDIDATES are not proved.
* fu_in_frame proves one link tracker alone. The close decision over five links, the older-ID discard and the close spacing of fu_in are not proved.
* fu_esum_accumulate proves the track sums of fu_esum_accumulate alone, and fu_esum_filter the updates, clears and scan reads that fu_esum gives it. Every assumption of fu_esum_accumulate is a property of fu_esum_filter, so together they give the track sum of the datasheet at each scan read. The two proofs are joined by this argument, not by one run. The scan against the mode's cluster counts, the calibration and the neutral list are checked in simulation only.
* fu_link_min_tree proves the trees of 1 to 8 and 20 inputs, and fu_link_muon the muon unit with events of 4 tracks, in one pass and in two. The lane distances, the pass combine across any number of passes, the result flags and the track read sequencer of fu_link are checked in simulation only.
* fu_pv_vertex proves the vertex choice, the primary test, the keys and the reference list of fu_pv. Its charged payload store, the NO_VERTEX flag and the event strobes are checked in simulation only.
* No proof covers fu_puppi.

Simulation checkers
===================

The checker modules below restate the properties as concurrent assertions with implications, and each file ends with the ``bind`` that places it in its unit. The sort block checkers bind into fu_sort, once per block, because the block has no reset. The testbench build compiles them with the bound checkers of ``dv/checkers``. With all nine bound, the 63 tests that ``dv/tests/tests.list`` held then ran without an assertion failure and passed the log checker (``dv/tests/run_suite.sh``, the script of ``make test-top``).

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
     - Stages run in order, each stage equals a reference compare-exchange stage at full key width and keeps the keys a permutation, and the keys are ordered after the last stage.
   * - fu_formal_out_sva.sv
     - fu_out
     - The fu_out_stream, fu_out_framing and fu_out_order proofs, with whole candidate words compared against what the sorter and payload stores supplied at CANDIDATES = 32. The header and drop decisions of the oldest waiting event are due in the cycle that the drop rule names, and resolution is bounded from its deadline or from the resolution of the event before it.
   * - fu_formal_esum_accumulate_sva.sv
     - fu_esum_accumulate
     - A shadow sum for every entry of both banks, compared with the sum at every scan read. The entry invariant that carries the induction stays in the proof. The environment of the proof: updates and reads in range, and no clear or scan read of a bank in the cycle of an update to that bank or the two after.
   * - fu_formal_esum_filter_sva.sv
     - fu_esum
     - The fu_esum_filter update properties and the end of the scan before the next handover. The clear, scan and range properties are those of fu_formal_esum_accumulate_sva.sv.
   * - fu_formal_pv_sva.sv
     - fu_pv
     - The fu_pv_vertex proof, with the same vertex choice and primary test.
   * - fu_formal_link_min_tree_sva.sv
     - fu_link_min_tree
     - Three cycles after its inputs, the tree gives the key and payload of the lowest-index minimum of the valid inputs, and is valid exactly when an input was.
   * - fu_formal_link_muon_sva.sv
     - fu_link_muon
     - The fu_link_muon proof over all 32 track slots, with the same reference best track and arbitration. Each muon is recorded in its own updates, and the event resolves when the last track of every muon has been updated, so muons that update in different passes of fu_link are checked too.
