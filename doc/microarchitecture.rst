====================================
Fusilier-PF microarchitecture
====================================

.. sectnum::

Design
======

The datapath is a chain of fixed-schedule units with no backpressure between them. Every unit starts an event on a strobe from the unit before it, runs a program of fixed length whatever the occupancy, and hands the event on at a fixed offset. Absent objects are masked slots and never skipped cycles. Constant latency follows from this structure and is checked by assertions. The only flow control is at the output port.

The units are listed below in dataflow order.

========= ========================================================================
Unit      Job
========= ========================================================================
fu_in     Frames the five links, checks and converts words, stores objects, closes events
fu_link   Links tracks to clusters and muons in passes over LINK_LANES dR2 lanes
fu_esum   Sums linked track pT per cluster, calibrates clusters, writes the neutral list
fu_pv     Chooses the vertex, removes charged pile-up, writes references and charged payloads
fu_puppi  Weighs 2 x PAIR_UNITS neutrals with PAIR_UNITS pair units in two passes
fu_sort   Sorts charged and neutral keys and merges them to the top CANDIDATES
fu_out    Builds and emits the output words at fixed latency, applies the drop rule
fu_csr    APB registers, the two configuration banks and their tables
========= ========================================================================

Every event carries a descriptor from fu_in to fu_out. Its layout is in ``rtl/include/fu_descriptor.vh``. It holds the event ID, mode, configuration bank, two slot counters that select the banks of per-event stores, the vertex positions and valid bits, the object counts after mode masking, and the error flags collected so far. Each unit reads configuration from the bank that its event's descriptor names.

``rst_n`` reaches only the reset synchronizer ``fu_reset_sync``, whose two flops have no reset and sample it at every rising edge of ``clk``, so both edges of the reset are synchronized. Every other flop with a reset is cleared asynchronously by the synchronizer's output ``rst_n_sync``, which changes only just after a clock edge, so every output port also changes only after an edge at a reset. ``syn/fu_constraints.sdc`` makes ``rst_n`` a false path on every block top, because it ends only on the D input of the synchronizer's first flop, which may go metastable by design.

Schedule
========

T0 is the cycle in which fu_in raises ``in_close``. It is CLOSE_OFFSET = 4 cycles after C, the cycle of the event's last input word. All offsets below are in cycles after T0 and are set once in ``rtl/include/fu_schedule.vh``. They are the same at every legal parameter set, except the pass starts of fu_link and ``puppi_done``, which follow LINK_LANES and PAIR_UNITS. The offset of ``puppi_done`` is the constant function ``puppi_done_offset`` of that file, 217 at the full size and 203 at the reduced size.

============================ ========== =================================================
Strobe or window             Offset     Meaning
============================ ========== =================================================
in_bank_latch                -1         Close accepted, fu_csr tags the bank and applies a pending swap
in_close                     0          Descriptor valid, every store and lane register of the event readable
track reads, first passes    0 to 29    fu_link reads track t of pass p at T0 + p x PASS_STRIDE + t
track reads, last pass       30 to 59   fu_link reads track t at T0 + 30 + t
link_start                   38         First per-track result, then one per cycle for TRACKS slots
pv_start                     41         First charged key, then one per cycle for TRACKS slots
pv_done                      72         Reference count valid
esum_done                    116        Neutral list complete, keep and reference masks valid
puppi_start                  172        First neutral key of block 0
second key block             202        First neutral key of block 1
puppi_done                   201 + P    Last neutral key, final descriptor, P = PAIR_UNITS
sort_start                   240        First sorted index, then one per cycle
last output word             292        Last word on the output port, C + 296
============================ ========== =================================================

Words of the next event can be written from T0 + 1. Every resource serves one event per 63 cycles, and a store whose contents live longer than 63 cycles is banked per event.

Internal interfaces
===================

The port list of every unit is fixed by its instance in ``rtl/fu_top.v``. Every read port of a store has one cycle of latency. The read data is valid in the cycle after the read enable and holds until the next read.

Input to linker
---------------

``in_lane_records`` holds the lane records of the arriving event, hadronic clusters 0 to HADRONIC-1 first, then EM clusters, then muons, each LANE_RECORD_WIDTH bits wide. They are stable in T0, and fu_link copies them at the end of T0. The counts in the descriptor say which entries are valid. The em bit of a hadronic lane record is the raw em_flag, and fu_link applies the mode.

The track store has two banks selected by ``link_track_read_bank``, which is bit 0 of the descriptor's SLOT4 field. Records are at their track index.

Linker to energy sum and vertex
-------------------------------

From ``link_start`` on, one result per cycle leaves in track order for TRACKS cycles. ``link_result_valid`` is high for a track that is present and passes the quality cut. ``link_descriptor`` is valid in the ``link_start`` cycle. The linked cluster index follows the list numbering of the interface datasheet, with EM cluster j at 20 + j. ``link_result_em`` is high when the linked cluster is electromagnetic, and ``link_result_muon`` when a muon is linked to the track.

Energy sum
----------

fu_esum reads the hadronic and EM cluster stores of fu_in, three banks each selected by the descriptor's SLOT3 field. It reads the gain table of fu_csr through ``esum_gain_read_*``. The neutral list has two banks selected by SLOT4 bit 0. At ``esum_done`` the descriptor, the list length, a keep mask over list positions and, for forward mode, a reference mask are valid until the next ``esum_done``.

Vertex association
------------------

From ``pv_start`` on, fu_pv presents one charged key per cycle for TRACKS cycles. ``pv_key_valid`` is high for a primary, owned track. The reference list holds the primary tracks, overlap included, packed from position 0, in three banks selected by SLOT3. ``pv_reference_count`` is valid from ``pv_done`` until the next ``pv_done``. The charged payload store holds one payload per track index in four banks selected by SLOT4.

PUPPI
-----

fu_puppi reads the neutral list through two read ports of two copies of it, ``puppi_neutral_read_*`` for loading pair units and ``puppi_forward_read_*`` for forward references, and the reference list, and the logistic table of fu_csr through ``puppi_logistic_read_*``. It presents one neutral key per cycle in two blocks of PAIR_UNITS, ``puppi_key_strobe`` marking each of the 2 x PAIR_UNITS slots. It copies the reference count at ``esum_done`` and the keep and reference masks when it loads the event, because the producers replace them at their next strobes, T0+135 and T0+179, while the second pass still runs. ``puppi_key_valid`` is high for a neutral that is emitted. The neutral payload store has two banks selected by SLOT4 bit 0 and is addressed by neutral number n.

Sorter and output
-----------------

From ``sort_start`` on, fu_sort presents the sorted candidate indices one per cycle, ``sort_index_valid`` high for the first ``sort_count`` of them. fu_out reads the payloads by index, writes the candidate words into a four-slot output buffer, and emits each event so that its last word leaves at T0 + 292. It raises ``out_retire`` with the event's bank once for every event, when its last word is accepted or when it is dropped.

Unit implementation
===================

The notes below give the choices inside each unit that a reader of the RTL needs first.

fu_in
-----

A word on the ports in cycle C is registered in C+1. Framing and the basic field checks run in C+1, the offset add and phi wrap in C+2, and the span, core and capacity checks in C+3, with the store write at the end of C+3. The close is decided in C+2 from the five frame trackers (``fu_in_frame``) and the enable bit of cycle C, so ``in_bank_latch`` is high in C+3 and ``in_close`` in C+4. ``in_closing`` is high in C+2 and C+3 of an accepted close and keeps fu_csr from treating the block as idle before the latch, because the enable bit may be cleared after C. Header errors are registered once so that they meet the older-ID check in C+2, and the vertex link errors once so that they leave in the stage of the object link errors, so each input error reaches fu_csr at one offset from its word. Conversion reads the active bank one cycle before the span check, so the first word of the next event is converted with the bank that the close latched. The 63-cycle spacing is counted from the last accepted close and survives a disabled period.

fu_link
-------

fu_link compares every track with the lane records in passes over LINK_LANES dR2 lanes. The EM clusters and then the muons fill ceil((EM + MUONS) / LINK_LANES) passes, and the hadronic clusters the ceil(HADRONIC / LINK_LANES) passes after them. Each pass reads the tracks one per cycle. The last pass starts at T0+30, so ``link_start`` stays at T0+38 at every size. The passes before it start PASS_STRIDE apart, which is 30 divided by the number of passes less one and rounded down, and the pass just before the last runs up to T0+30. The passes of the two builds are listed below.

========== ========== ================== =============== ==============
Build      LINK_LANES EM and muon passes Hadronic passes Pass starts
========== ========== ================== =============== ==============
Full size  20         1                  1               0, 30
Reduced    3          2                  2               0, 10, 20, 30
========== ========== ================== =============== ==============

Every pass but the last must read TRACKS slots before the next pass starts, so PASS_STRIDE must be at least TRACKS and at least 2. A parameter set that misses this fails at elaboration on the missing module ``fu_link_error_passes_exceed_schedule``, a lane count outside 1 to 32 on ``fu_link_error_lanes_out_of_range``, and TRACKS below two on ``fu_link_error_tracks_below_two``. At the reduced size three lanes is therefore the fewest.

Each lane selects its record by the pass of the slot, saturates its deltas, squares them with a folded squarer and adds the squares. A generic pipelined minimum tree (``fu_link_min_tree``) keeps ties on the lower index and has a fixed latency of three cycles for up to 32 inputs. Tree keys keep 14 bits, which is exact because only distances within a cut reach the tree.

The best cluster of each track so far sits in one TRACKS-entry RAM bank. Every pass but the last writes slot t at its start + 6 + t, and every pass but the first reads it at its start + 5 + t and compares it with its own tree result. Ties go to the lower cluster index, as in one comparison over all lanes. Within a list an earlier pass holds the lower numbers, and every hadronic index is below every EM index, so a hadronic result takes a tie from a stored EM cluster but not from a stored hadronic one. An entry holds the valid bit, the distance and the number within its list. Where a hadronic pass writes, which takes more than one hadronic pass, it also holds the list and the em bit. At the full size the bank is written in the first pass and read in the second, at T0+6+t and T0+35+t.

Each muon keeps its best track over the pass that holds its lane (``fu_link_muon``). The muons are arbitrated pairwise after the last track of the last muon pass, so the muon-linked bit of every track is known by T0+35, before the first result of the last pass needs it at T0+37.

fu_esum
-------

The accumulator (``fu_esum_accumulate``) reads, adds and writes one track per cycle with forwarding from its two write stages, so tracks on one cluster in consecutive cycles never lose an update. Sums saturate at 262,143 and sit in two RAM instances, one per bank, because the scan of one event and the accumulation of the next both read in T0+102 to T0+105. A touched bit per cluster makes an unwritten sum read as zero. The scan takes one cluster per cycle from T0+71, with the 16 x 10 gain multiply alone in its stage. The tracker (``fu_esum_tracker``) keeps the lowest-ranked neutrals by shift insert and gives the keep and reference masks.

The keep limit is 2 x PAIR_UNITS, the neutrals that the two PUPPI passes weigh. Forward references are the highest-ranked kept neutrals up to the reference limit of 30, so the reference list is the shorter of the two lists. The tracker holds as many entries as that list can drop, NEUTRALS less the smaller limit, and one entry when that difference is zero or less, where it never drops a neutral. The table below gives the sizes of the two builds.

========== ======== ========== =============== ===============
Build      NEUTRALS Keep limit Reference limit Tracker entries
========== ======== ========== =============== ===============
Full size  35       32         30              5
Reduced    10       4          30              6
========== ======== ========== =============== ===============

fu_pv
-----

Three stages register the result, compare the eta band and z0 difference, and take the absolute value against the cut. Keys, reference list writes and payload writes all leave from the third stage.

fu_puppi
--------

References pass from pair unit to pair unit, one unit per cycle, rather than to all units at once. Unit u is loaded the cycle before reference 0 reaches it, and finishes its sum u cycles after unit 0, so the shared weight stage takes one finished sum per cycle without holding registers. pT is clipped and squared once on entry, and absent references enter with pT zero. Forward references carry their list position for the self skip, and barrel and endcap references carry 63, which matches no neutral. Each unit registers the saturated deltas, then dR2, then the cone test and reciprocal bucket, then the table value, then the 16 x 16 product alone, then the 24-bit saturating sum alone. The reciprocal table is generated by ``rtl/gen/fu_puppi_reciprocal.py`` and split into nine 32-entry pieces. A one-bank neutral record store holds each loaded neutral until its weight is computed about 40 cycles later. The logistic index is rounded to nearest by taking half a step off the base when the event is loaded.

Each pass loads one kept neutral into each of the PAIR_UNITS units, so the unit weighs 2 x PAIR_UNITS neutrals. Key u of block 0 leaves at ``puppi_start`` + u and key u of block 1 at ``puppi_start`` + 30 + u. The last key and ``puppi_done`` therefore come at ``puppi_done_offset(PAIR_UNITS)`` in ``rtl/include/fu_schedule.vh``, T0+217 at the full size and T0+203 at the reduced size. The pass length of 30 cycles, the start offset and the first key offset do not depend on the build. The record store has 2 x PAIR_UNITS entries, and the payload store has two banks addressed by the kept-neutral number.

Some builds cannot keep this schedule or the key index layout, and elaboration stops on them with a module name that states the reason. The limits are listed below.

=================================================== ===========================================
Missing module                                      Build refused
=================================================== ===========================================
``fu_puppi_error_pair_units_below_two``             PAIR_UNITS under 2
``fu_puppi_error_kept_neutrals_exceed_key_indices`` PAIR_UNITS over 16, key indices pass 63
``fu_puppi_error_tracks_exceed_pass``               TRACKS over 30, the references of one pass
``fu_puppi_error_neutrals_exceed_positions``        NEUTRALS over 63, position 63 marks a track
=================================================== ===========================================

fu_sort
-------

A key is ``{valid, pT, ~index}``, so one unsigned compare orders by pT and then by the lower index, and absent keys sort last.

The sorter works on blocks of B keys. B is the smallest power of two, at least 2, with B at least PAIR_UNITS and 2B at least TRACKS, so two blocks hold every track also when TRACKS is odd. It is 16 at the full size and 4 at the reduced size. A folded bitonic block (``fu_sort_block``) runs the S = log2(B) (log2(B) + 1) / 2 stages of a B-key network on B / 2 comparators, one stage per cycle. That is ten stages on eight comparators at the full size and three stages on two at the reduced size. The charged keys arrive as two blocks of B, which are sorted and merged on arrival into an ordered list of 2B entries in a four-bank key store. Neutral block 0 drains into a two-bank key store of B entries per bank, and neutral block 1 waits in a hold register of B keys because it lives less than 63 cycles. Two merge nodes, each comparing once per cycle, merge the neutral blocks and then the charged list, and the top node passes on CANDIDATES keys from ``sort_start``. The bank of the neutral keys comes from the charged side of the same event through a four-entry queue, because the final descriptor arrives only with the last key. Both sides of an event start from its ``link_start``, so its charged list enters the queue by T0+116, before its ``puppi_start`` at T0+172. The queue therefore keeps no level, and a bound assertion checks that every ``puppi_start`` finds a list in it.

The internal phases follow from B and S as listed below. The strobes of the schedule, ``sort_start`` among them, do not move. The final merge begins two cycles before neutral block 1 is sorted, because its list node first fetches from the neutral key store and the charged list, and it compares against the hold register of block 1 only from the cycle after the sorted block is copied there.

========================== ============================== ========= ============
Phase                      Cycle                          Full size Reduced size
========================== ============================== ========= ============
Charged block 0 loaded     ``pv_start`` + B               16        4
Charged block 1 loaded     ``pv_start`` + 2B              32        8
Charged merge begins       ``pv_start`` + 2B + 1 + S      43        12
Charged list complete      ``pv_start`` + 4B + 1 + S      75        20
Neutral block 0 loaded     ``puppi_start`` + B            16        4
Neutral block 1 loaded     ``puppi_start`` + 30 + B       46        34
Final merge begins         ``puppi_start`` + 28 + B + S   54        35
Neutral block 1 sorted     ``puppi_start`` + 30 + B + S   56        37
Hold side first compared   ``puppi_start`` + 31 + B + S   57        38
First sorted index         ``puppi_start`` + 68           68        68
========================== ============================== ========= ============

A parameter set that breaks one of the conditions below stops elaboration at a module whose name states the problem. B is therefore at most 16, so PAIR_UNITS is at most 16 and TRACKS at most 32. CANDIDATES is at most 49 at the full size and at most 30 at the reduced size.

================================================ ========================================================
Missing module                                   Condition
================================================ ========================================================
``fu_sort_error_charged_blocks_exceed_interval`` 4B + 1 + S is at most 63 + B and below 131
``fu_sort_error_neutral_blocks_exceed_schedule`` B + S is at most 30
``fu_sort_error_candidates_exceed_merge``        B + S is below 35, and CANDIDATES is at most 23 + B + S
================================================ ========================================================

fu_out
------

Payloads are read by index at ``sort_start`` + j, built into candidate words, and written into the buffer two cycles later. The buffer has four slots of 64-bit words, each slot as deep as CANDIDATES rounded up to a power of two, so it is 128 x 64 at the full size and 32 x 64 at the reduced size. The stored counts are as wide as CANDIDATES needs. A new event takes the lowest free slot and a four-entry queue keeps event order, because a held event can keep its slot while later events are dropped around it. Each slot has a timer relative to its scheduled header cycle. The head event commits when the timer is in range and the link is free, and is dropped when the timer passes SLACK without a commit. The output registers are loaded one word ahead from the buffer. The header word is not stored. It is built from the head slot's registers and the drop counter when it is loaded into the output registers, so it carries the drops counted up to its presentation.

Storage
=======

The stores with their owners and banks are listed below. Every RAM sits behind ``fu_ram_1r1w``, which maps arrays over 4,096 bits to ASAP7 register-file macros in synthesis.

============================ ========= ====== =====================================
Store                        Owner     Banks  Selected by
============================ ========= ====== =====================================
Track store                  fu_in     2      SLOT4 bit 0
Hadronic and EM cluster      fu_in     3      SLOT3, one store each
Lane registers               fu_in     1      Next event, copied by fu_link at T0
Best cluster per track       fu_link   1
Cluster sums                 fu_esum   2      SLOT4 bit 0, one RAM each
Neutral list                 fu_esum   2      SLOT4 bit 0
Reference list               fu_pv     3      SLOT3
Charged payloads             fu_pv     4      SLOT4
Neutral payloads             fu_puppi  2      SLOT4 bit 0
Neutral records              fu_puppi  1      Rewritten 60 cycles after load
Ordered charged keys         fu_sort   4      SLOT4
Neutral block keys           fu_sort   2      SLOT4 bit 0, block 0 only
Output buffer                fu_out    4      Slot taken at ``sort_start``
Gain and logistic tables     fu_csr    2      Descriptor bank
============================ ========= ====== =====================================
