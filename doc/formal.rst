===========================
Fusilier-PF formal proofs
===========================

.. sectnum::

Method
======

The formal proofs check the units where simulation most easily misses a fault: the output buffer and drop rule, the register file and its two configuration banks, the link frame tracker and the bitonic sort block. Each proof is a SymbiYosys job in ``dv/formal``. Its harness instantiates one unit, drives the inputs as the neighbouring units and the APB host may drive them, and states every property as an immediate assertion or a clocked ``assert property`` of one expression. Yosys reads the RTL and the harness through ``read_slang``.

A proof runs in one of two modes. In prove mode the property holds in every reachable state, shown by k-induction (smtbmc with yices) or by property-directed reachability (abc pdr). In bmc mode the property holds on every trace up to the stated depth in cycles from reset, and nothing is claimed beyond it. Proofs that name a reduced size hold at that size only.

``dv/formal/run_formal.sh <build>`` runs every ``.sby`` file, prints one line per proof with its mode, depth, engine, result and run time, and ends with ``formal: N passed, M failed``. A proof that fails, errors, ends undecided or passes its time limit of 600 s counts as failed. The formal make target runs this script with the build folder ``build/formal``.

Every property is also written as a concurrent assertion in a bindable checker module, ``dv/formal/fu_formal_<unit>_sva.sv``, so that the testbench checks it in Verilator on every test. Section 5 lists the checkers.

Proofs
======

The proofs are listed below. Times are those of one run of ``dv/formal/run_formal.sh`` on one core and vary with the machine. The last column names what each proof leaves out, and section 4 gives the limits in full.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 12 38 12 6 6 26

   * - Proof
     - Properties
     - Mode and depth
     - Result
     - Time
     - Leaves out
   * - fu_in_frame
     - A header in an open frame raises the error. A header on a pending frame that is not closed, dropped or flushed raises the error, and no other word does. A frame becomes pending only after a word with ``tlast`` inside a frame. A close, drop or flush takes the pending frame. Open and pending follow a model of the framing rules and are never both set, and the pending ID is the ID of the frame's header.
     - prove, k-induction, depth 4
     - pass
     - 1 s
     - The close decision over five links, the older-ID discard and the close spacing of fu_in.
   * - fu_csr
     - The busy count of each bank equals the events latched and not yet retired, so it never wraps. A configuration vector changes only after an error-free write to its bank while the bank was writable under the bank rules. A write to a bank that is not writable returns PSLVERR. A table RAM is written only by such a write. A table read of a busy bank never issues a RAM read and returns PSLVERR. PREADY comes only in the access phase and never in reset, PSLVERR only with PREADY, and read data is zero on error and on writes. Register accesses take no wait state and table reads exactly one. Enable, active bank and swap pending follow a model of the bank rules, and STATUS reads back that model.
     - prove, k-induction, depth 4
     - pass
     - 13 s
     - Counters other than the busy counts, sticky bits, interrupt, read-back of bank registers and table contents.
   * - fu_sort_block
     - With one-bit keys, after a load or sixteen shifts and then stages 0 to 9 in order, the keys are ordered (non-increasing) and hold as many ones as went in.
     - bmc, depth 28, which spans the whole program
     - pass
     - 14 s
     - Keys wider than one bit, which fu_sort_threshold covers up to width 4.
   * - fu_sort_threshold
     - At key width 4, every step of the block (load, shift or any stage, in any order) commutes with every threshold map. The block is then a compare-exchange network, so the one-bit result of fu_sort_block holds for 4-bit keys.
     - prove, k-induction, depth 1
     - pass
     - 8 s
     - Key widths above 4, up to the 23 bits of fu_sort. The merge, the ordered key store and the truncation to 32 in fu_sort.
   * - fu_out_stream
     - ``out_tvalid`` is held and ``out_tdata`` and ``out_tlast`` are stable until the handshake. No gap inside an event. ``out_tvalid`` is low in reset.
     - prove, k-induction, depth 3
     - pass
     - 1 s
     - Nothing of the stream rules. The proof runs at CANDIDATES = 4.
   * - fu_out_framing
     - Every event is a header followed by exactly count candidate words with ``tlast`` on the last, and a header-only event has ``tlast`` on the header. Every retire is an emit or a drop and never both, and an emit retires in the cycle after its last handshake.
     - prove, abc pdr, unbounded
     - pass
     - 2 s
     - A count above CANDIDATES, which fu_out_order bounds. The proof runs at CANDIDATES = 2.
   * - fu_out_order
     - A watched event is presented in close order with its own ID, mode, bank, flags and count, no earlier than S and no later than S + SLACK. It is dropped only after its deadline and only while the link was busy, is resolved within two cycles of its deadline, and retires once with its bank. Its candidate word at a chosen position carries the index that the sorter gave. Its buffer slot is neither reallocated nor written by another event while it is held. At most four events wait, and a free slot exists at every sort start.
     - bmc, abc bmc3, depth 70
     - pass
     - 177 s
     - Everything past 70 cycles. A second event starts no earlier than cycle 63 and reaches its schedule after the bound, so no drop, hold across events or slot reuse is reached, and the drop properties are not exercised. Candidate word fields other than the index. The proof runs at CANDIDATES = 2.

Environment
===========

Each harness constrains only what the neighbouring units and the APB host guarantee. The assumptions are listed below, and a proof says nothing about inputs that break them.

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

Limits
======

The proofs leave the following to simulation. Each item is checked by the concurrent checkers of section 5 and the top-level tests, not by a proof.

* fu_out_order is bounded at 70 cycles. Sort starts are at least 63 cycles apart and at CANDIDATES = 2 an event is presented no earlier than 50 cycles after its sort start, so within the bound only the first event is presented and no event is ever dropped. The properties of a single event (schedule, deadline, header fields, candidate index, slot ownership while filling and emitting) are proved to that depth. The drop properties, the order of several events, holds by the sink across events and slot reuse are reached only in simulation. An unbounded run of the same properties with abc pdr proved none of them within 600 s.
* The candidate word check of fu_out_order covers the index field only. Type, weight, coordinates and pT of a candidate word are checked in simulation only.
* The drops field of the header, OUTPUT_STALL and the out_status_set pulses of fu_out are not proved.
* A SLACK change while a bank holds no event is not covered, since SLACK is held for the whole trace.
* fu_csr proves no counter other than the busy counts, no register read-back value other than STATUS, and no table contents. The interrupt and sticky bits are not proved.
* fu_sort_block proves ordering and permutation for one-bit keys, and fu_sort_threshold carries them to key width 4, not to the full width of 23 bits. The two-block merge of fu_sort, its ordered key store and truncation to 32 are not proved.
* fu_in_frame proves one link tracker alone. The close decision over five links, the older-ID discard and the close spacing of fu_in are not proved.
* No proof covers fu_link, fu_esum, fu_pv or fu_puppi.

Simulation checkers
===================

The checker modules below restate the properties as concurrent assertions with implications, and each file ends with the ``bind`` that places it in its unit. The sort block checkers bind into fu_sort, once per block, because the block has no reset. The testbench build compiles them with the bound checkers of ``dv/checkers``. With all four bound, the 59 tests of ``dv/tests/tests.list`` ran without an assertion failure and passed the log checker.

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
     - The three fu_out proofs for every event rather than one watched event, with whole candidate words compared against what the sorter and payload stores supplied.
