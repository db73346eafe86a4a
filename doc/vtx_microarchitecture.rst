=================================================
Fusilier-PF vertex finder microarchitecture
=================================================

.. sectnum::

Design
======

The vertex finder is a chain of fixed-schedule units with no backpressure. Every event runs the same program whatever its occupancy, so the latency is a constant L = 84 cycles from C, the cycle of the event's last input word, to the last output word. The schedule offsets are kept once in ``rtl/include/fu_vtx_schedule.vh``. The units are listed below in dataflow order.

=============== ============================================================================
Unit            Work
=============== ============================================================================
fu_vtx_in       Input registers, frame tracking of every link, range and capacity checks, bin and lane of each track, newest pending ID, event close and accept, fill bank
fu_vtx_hist     One per link. Two banks of 52 words of 5 partial bins, one read-modify-write per cycle with forwarding, touched bits, saturation flags
fu_vtx_merge    Lockstep readout of the event's bank on every link and five carry-save adder trees, 5 global bins per cycle
fu_vtx_peak     Window sums, the peak test and the running top two, 5 positions per cycle
fu_vtx_centroid Reciprocal table and multiply for both vertices in turn
fu_vtx_out      Header and vertex word on every output link at C + L - 1 and C + L
fu_vtx_csr      APB registers, staging and active configuration, commit, status, counters and interrupt
=============== ============================================================================

``rst_n`` reaches only the shared reset synchronizer ``fu_reset_sync``, which synchronizes both of its edges with two flops that have no reset. ``syn/fu_constraints.sdc`` makes ``rst_n`` a false path into the first flop. Every other flop with a reset is cleared asynchronously by the synchronizer's output ``rst_n_sync``, which changes only just after a clock edge.

Schedule
========

The table below gives the cycle of each step for an event whose last input word is on the ports in cycle C. A word on the ports in cycle t reaches the histogram stage in cycle t + 3.

==================== ============ ======================================================
Step                 Cycle        Signal
==================== ============ ======================================================
Pending set complete C + 2        Close taken from the frame trackers
Accept decision      C + 3        ``in_accept``, fill bank flips with the edge ending it
Close strobe         C + 4        ``in_close`` with the event descriptor
Last write lands     C + 4        Edge ending C + 4
Merge reads          C + 6 to 57  ``merge_read_enable``, word 0 to 51
Global bin groups    C + 11 to 62 ``merge_group_valid``, group g in C + 11 + g
Top two final        C + 70       ``peak_done``
Centroids final      C + 78       ``centroid_done``
Header word          C + 83       ``vertex_tvalid``
Vertex word          C + 84       ``vertex_tvalid``, ``vertex_tlast``, ``out_event_done``
==================== ============ ======================================================

Internal interfaces
===================

Each unit's outputs are named after the unit. The timing of every internal interface is listed below.

=================================== ==========================================================================
Signals                             Timing and meaning
=================================== ==========================================================================
in_hist_object, in_hist_header      Cycle t + 3 for a word on the ports in cycle t. object marks a kept track word of an open frame, header a header word that opens a frame
in_hist_pt, quality, word, lane     Fields of the kept track word, with its histogram word (b * 205) >> 10 and lane b - 5 * word
in_fill_bank                        Bank filled by the words at the histogram stage in this cycle
in_accept                           High in cycle C + 3 of an accepted close. A pending commit applies with the edge ending it
in_close and in_close_*             Strobe in C + 4. The descriptor (bank, event ID, front flags, WINDOW, VERTEX_MIN_SUM, OUTPUT_MODE) holds until the next strobe
in_error_capacity, in_error_range   High in cycle t + 2 for a word on the ports in cycle t
in_error_framing                    High in t + 2 for a replacing or lost-tlast header, and one cycle after an older-ID discard
in_discard                          High in C + 4 of a close discarded for spacing
merge_read_*, hist_read_data        Read in cycle m, data in m + 1, zero for a word not touched since its bank's last clear
hist_saturate                       One flag per bank, set with the edge ending H1 of a saturating update, cleared with the edge ending H0 of a header in that bank. A bank is filled only after a header of its own
merge_group_*                       Group g of 5 global bins in cycle C + 11 + g, with the event descriptor and HIST_SATURATE
peak_*                              Strobe ``peak_done`` in C + 70, results held until the next strobe
centroid_*                          Strobe ``centroid_done`` in C + 78, results held until the next strobe
out_event_*                         High in C + 84 with the emitted event's ID, flags, vertex word and sums
csr_enable, csr_enable_set          ENABLE, and a strobe in cycle E + 1 when a write set ENABLE with the edge ending E
csr_* configuration                 The active copy
=================================== ==========================================================================

fu_vtx_in
=========

A word on the ports in cycle t passes three register stages. The stages of fu_vtx_in are listed below.

===== ========= =====================================================================================
Stage Cycle     Work
===== ========= =====================================================================================
P1    t + 1     Input registers, frame trackers, newest pending ID, older-ID discard and close take
P2    t + 2     Error pulses, accept or spacing discard decided for a take in the cycle before
P3    t + 3     ``in_hist_*`` with the word and lane of the bin
===== ========= =====================================================================================

The range test (reserved bits 62:50, and eta, phi or z0 equal to 10'h200) and the bin b = (z0 + 512) >> 2 are formed from the port word ahead of the input register, so each link stores one range flag and eight bin bits in place of 43 field bits. The bin is the sign-inverted top eight bits of z0 and needs no adder. Header words share the pT bits of the register for their event ID. Only the valid bits of the input register are reset, so words sampled while the logic is in reset are never framed.

Each link has a frame tracker (``fu_vtx_in_frame``) with an open and a pending bit, the event ID, a kept-word count of six bits and the CAPACITY and RANGE flags of its frame. The event ID register has no reset, because it is read only while its frame is open or pending, and the header that opens the frame loads it. A close, an older-ID discard or a flush takes the pending frame with the same edge that frames the P1 word of the link. The P1 word therefore sees the link without a frame, so a header framed in C + 2 opens a new frame and is no replacement. ``csr_enable_set`` flushes every tracker and the P1 word of its cycle raises nothing.

The newest pending ID (``fu_vtx_in_newest``) follows the fixed pair tree of the datasheet, and each pending link is then compared with its result. A stored ID changes only when a header is framed, so the IDs of cycle X are known in cycle X - 1. Each frame tracker gives this next ID, the input of its ID register, on ``frame_next_id``. The comparisons of the first level (links 2i and 2i + 1) and of the second level (the four link pairs under each node) are registered from these next IDs. The pending bits of cycle X then only steer the selections of those levels, and only the upper levels and the final comparison with N compare in the cycle. This keeps the recurrence from the pending bits through the discard back to the pending bits within one cycle at 425 MHz. For 18 links the tree holds 25 registered comparisons, against the 153 of a pairwise test. No extra test for a pending set of one ID is needed, because no pending frame is then older than N.

The close is taken in C + 2 when every link is pending, every ID equals that of link 0 and ENABLE was set two cycles earlier. The IDs are equal when every neighbour pair of links holds one ID. Of the 17 neighbour pairs of 18 links, the 9 first-level pairs and the 4 pairs across the middle of a second-level entry are registered from the next IDs beside the tree's own tests, and the other 4 compare in the cycle. The spacing counter counts cycles since the last accept and saturates at 63, starting there after reset. The take is accepted when the counter has reached 62 and no accept is in the cycle, so ``in_accept`` leaves a flop in C + 3. The fill bank flips with the edge ending C + 3, and the descriptor is loaded with the same edge, so it holds the bank that was filled, the event ID and CAPACITY and RANGE captured at the take, and WINDOW, VERTEX_MIN_SUM and OUTPUT_MODE from ``csr_*`` of C + 3. FRAMING and DISCARD are collected from the previous accept edge. The older-ID discards of a cycle are registered as a vector and reduced in the pulse cycle, which keeps the wide OR off the path through the newest-ID tree. ``in_error_framing`` therefore leaves a small OR of flops, and it reports the discards of the edge before it. The pulse in C + 4 reports discards with the accept edge, which still belong to the closing event, so the FRAMING bit of the descriptor takes that pulse in the close cycle itself and keeps it from then on.

The histogram word is b / 5 and the lane b mod 5, both formed between P2 and P3 by a long division of four steps. Each step takes two bin bits, from the top down, and is a small function of those bits and the three-bit remainder, which stays below 5. It gives two quotient bits, so the division needs neither a multiplier nor a wide adder. Selection and weight are left to fu_vtx_hist, which applies the active configuration of the histogram stage, so P2 and P3 carry pT, quality, the bin and then the word and lane of each link.

fu_vtx_csr
==========

Every APB transfer is sampled in its first access cycle out of reset and completes one cycle later, with one wait state. The sampling cycle registers the read data, the response bit ``response_ready`` and the error bit ``response_error``, so the read multiplexer, the address check and the write refusal end on flops, and ``apb_pready``, ``apb_pslverr`` and ``apb_prdata`` are flop outputs with no path from an APB input. ``response_ready`` also blocks a second sample in the completing cycle. ``apb_prdata`` is zero in every cycle that does not complete a read without error.

A write is checked in its first access cycle. It returns PSLVERR for an unmapped address, for a staging register while a commit is pending, and for WINDOW with byte 0 strobed and a value of 0 or above 4. An accepted write takes effect with the edge ending its first access cycle, one cycle before ``apb_pready``.

The staging and active copies are each one configuration vector of 58 + 2 x OUTPUT_LINKS bits, and the active vector drives ``csr_*``. COMMIT_PENDING is set by the edge at which the COMMIT write takes effect and clears with the edge that applies it. A commit applies in a cycle with ``in_accept`` high, or in an idle cycle. A cycle is idle when ENABLE and its three earlier values, held in a three-bit history, are clear and the in-flight count is zero. The in-flight count rises with ``in_accept`` and falls with ``out_event_done``, so an event counts from its accept edge to the edge ending C + L. At most two events are in flight at the 63-cycle spacing.

The STICKY bits are set by ``in_error_capacity``, ``in_error_range``, ``in_error_framing`` and ``in_discard`` in their pulse cycles, and by ``out_event_flags`` with ``out_event_done`` for HIST_SATURATE and NO_VERTEX. A set with the same edge as a W1C clear wins. EVENT_COUNT and the LAST registers change with ``out_event_done``, and DISCARD_COUNT with ``in_discard``.

fu_vtx_peak
===========

fu_vtx_peak handles the five window positions of one group per cycle. Every register stage shifts in every cycle, and a phase counter started by ``merge_group_first`` tells which group each stage holds. The input bins are forced to zero while ``merge_group_valid`` is low, so the two cycles after group 51 feed the zero groups 52 and 53 that the right-hand tests of the last positions need. WINDOW, the minimum sum max(VERTEX_MIN_SUM, 1), the event ID, the flags and the output modes are latched with group 0. The steps for the positions 5j to 5j + 4 of group j are listed below.

===================== ========== =================================================================================
Step                  Cycle      Work
===================== ========== =================================================================================
Bins in               C + 11 + j Group j is registered
Window sums           C + 12 + j S(5j) to S(5j + 4) from group j and the first three bins of group j + 1
Left test             C + 13 + j Rises S(p) > S(p - d) for d = 1 to W, and S(p) at or above the minimum sum
Right test and update C + 14 + j S(p) >= S(p + d) from the rises of groups j and j + 1, then the running top two
Last update           C + 65     Group 51
Results               C + 70     ``peak_done``, loaded with the edge ending C + 69
===================== ========== =================================================================================

The sums of group 0 are preceded by the forced-zero sums of a group -1, so S(q) is zero for q below zero. A sum at a position above 256 - W is forced to zero rather than summed over the zero bins 256 to 259, which would give a nonzero S(255) at W = 2 or more. The seven pair sums h(q) + h(q + 1) of a group's eight source bins are shared by its five windows. A window adds two halves, the pair sum at p or h(p) alone, and the pair sum at p + 2, h(p + 2) alone or zero, as W selects. A W above 4 sums four bins. The adders and the comparators are written as ripple-carry chains, because these paths have time to spare and synthesis maps the operators to larger parallel-prefix circuits.

One comparison serves two tests. The rise S(b) > S(b - d) is the left test of b at distance d, and its inverse S(b - d) >= S(b) is the right test of b - d at distance d. The left test of group j + 1 runs in the cycle of the right test of group j, so the rises whose lower position lies in group j + 1 serve the right test at once. The ten rises whose two positions both lie in group j are registered for one cycle. The unit has 20 rise comparators and 5 minimum-sum comparators.

The update ranks the group's five positions and then merges the best two with the running top two. Entry a beats entry b on a higher sum, or on an equal sum at a lower position. The ten registered rises of the group compare every pair of its positions, so the group's ranking needs no comparator. The group's best entry is the peak that no peak beats, and its second the peak that exactly one peak beats. A one-hot AND-OR selects their sums, lanes and bins, and a group without a second peak gives sum zero. The running entries lie below every position of the group and are in order, so three comparisons merge the two sorted pairs. The running first stays first when its sum is at least the group's first. The second is then the running second or the group's first, and otherwise the running first or the group's second. An empty entry holds sum zero, which no peak can have, so the merge needs no valid bits. Each entry carries the four bins from its position upward, taken from the two delayed bin groups, and the bins beyond W are masked when the results are loaded.

The results are loaded four cycles after the last update and hold until the next ``peak_done``. An invalid vertex has position, sum and bins zero, and NO_VERTEX is set in ``peak_flags`` when vertex 0 is missing. ``merge_group_last`` is not used, and the bound checker holds the group framing. The registers of the unit are listed below.

==================================================== ====
Registers                                            Bits
==================================================== ====
Phase counter and active bit                         7
Event descriptor                                     50
Bins of the three previous groups                    255
Window sums of two groups                            190
Left test results                                    5
Rises within the group                               10
Running top two with sums, positions and bins        190
Results                                              224
Total                                                931
==================================================== ====

Bin h(p) of each window, held in the running entries and the results, has weight zero in the centroid and is unused when the design is flattened.

fu_vtx_centroid
===============

One datapath serves both vertices. Vertex 0 enters it in C + 72 and vertex 1 in C + 73, so vertex 1 leaves the last stage in C + 77, when every result is loaded at once and z0 of vertex 0 waits one cycle in its own register. The peak results hold until the next ``peak_done``, so each stage reads the field that it needs from them rather than carrying it. The stages are listed below with the cycles of vertex 0.

===== ======= ==================================================================================
Stage Cycle   Work
===== ======= ==================================================================================
S0    C + 72  e = msb(S) by a priority encoder, S with eight zeros below it shifted right by e
S1    C + 73  R from the 256-entry table at index n - 256, and M = h(p + 1) + 2h(p + 2) + 3h(p + 3)
S2    C + 74  M x R as eight radix-4 Booth rows, product bits 13 to 34 kept
S3    C + 75  The four product bits from e + 13 upward
S4    C + 76  z = 4p - 510 + (F >> 3), modulo 1,024
Done  C + 78  ``centroid_done``, loaded with the edge ending C + 77
===== ======= ==================================================================================

Shifting S with eight zeros below it right by e leaves its leading one at bit 8, which is n, and the eight bits below it are the table index. The rounding of the datasheet's rule keeps only F >> 3, because z8 + 4 = 8(4p - 510) + F. S3 therefore selects the four product bits from e + 13 upward, and S4 needs only a 10-bit adder. F >> 3 is at most 4(W - 1), because M <= (W - 1)S and R is within 0.2% of 2^(e + 15) / S. With p <= 256 - W the result lies in -510 to 510, so the clamp of the rule never applies and is not built. The reciprocal table is the generated module ``fu_vtx_reciprocal``, eight case pieces of 32 entries, written by ``rtl/gen/fu_vtx_reciprocal.py``.

S2 recodes R in eight radix-4 Booth digits of -2 to 2, so the product sums eight rows in place of the fifteen of a plain array. Each digit selects a row of M, 2M or zero, inverted for a negative digit, whose one is added at the row's lowest column. Each row carries its sign as an inverted top bit, and the constant of those bits is taken off the sum, which is exact modulo 2^35 and so equals M x R. Every product column below e + 13 still reaches F >> 3 through its carry, and every column up to 34 is needed at e = 18, so no column can be left out for all e. S2 registers product bits 13 to 34, the only ones that S3 can select.

The registers of the unit are listed below.

==================================================== ====
Registers                                            Bits
==================================================== ====
Phase counter and active bit                         4
S1 index and exponent                                13
S2 reciprocal, moment and exponent                   40
S3 product bits 13 to 34 and exponent                27
S4 quotient bits                                     4
z0 of vertex 0                                       10
Results                                              89
Total                                                187
==================================================== ====

fu_vtx_out
==========

A counter started by ``centroid_done`` loads the header word into the output registers of every link with the edge ending C + 82 and the vertex word with the edge ending C + 83. The edge ending C + 84 clears them, so ``vertex_tdata`` is zero whenever ``vertex_tvalid`` is low. The links differ only in the mode field of the header. ``out_event_done`` is a register set with the vertex word. The other ``out_event_*`` fields are wired from the centroid results, which hold until the next ``centroid_done`` at C + 141 or later. The unit holds 203 register bits, the 198 of the output ports, the counter and ``out_event_done``, and synthesis merges the bits that are equal on every link.

fu_vtx_hist
===========

Each link has its own instance. Its two banks are ``fu_ram_1r1w`` instances of 52 words of 60 bits, which map to one fakeregfile_64x64 each when ``FU_ASAP7_MACROS`` is defined. Lane l of word w holds bin 5w + l in bits 12l + 11 to 12l, so lanes 1 to 4 of word 51 are never written. A track in H0, the cycle in which ``in_hist_*`` are valid, takes the bank ``in_fill_bank`` of that cycle and carries it to the end. The read-modify-write runs in the two stages listed below.

===== ====== =======================================================================================
Stage Cycle  Work
===== ====== =======================================================================================
H0    t + 3  Selection, weight, forwarding compare, read of the word from the fill bank
H1    t + 4  Base word, lane add with saturation, write of the whole word with the edge ending H1
===== ====== =======================================================================================

A track is selected when quality >= QUALITY_MIN and pT >= PT_MIN. Its weight min(pT, PT_CAP) >> 1 equals min(pT >> 1, PT_CAP >> 1), and any weight of 4,096 or more saturates every bin in the same way. PT_CAP >> 1 is therefore clamped to 4,096 first, so the comparison with pT >> 1 takes 13 bits and a test of the two bits above them, and the result is registered as the weight. The add is 13 bits wide, and a carry into bit 12 writes 4,095 and sets the bank's saturation flag.

The RAM is not read at the address that it writes in the same cycle, because the read-during-write result of the macro is undefined. When the track in H0 hits the bank and word of the track in H1, its RAM read is dropped, and in H1 it takes its base word from a forwarding register that holds the word written in the cycle before. Tracks two or more cycles apart read the RAM after the earlier write has landed, so one register is enough. Otherwise the base word is the RAM data when the word's touched bit is set and zero when it is clear. The last track of an event is in H0 at C + 3 at the latest, so its write lands with the edge ending C + 4, two cycles before the first merge read.

The forwarding register and the fields of the track in H1 load in every cycle, without an enable. The fields are used only while ``op_valid_h1`` is set, and the forwarding register only after a hit, whose write in the cycle before is never cancelled because a header and a track never share a cycle.

Every bank has 52 touched bits and one saturation flag in flops. The flops hold the touched bits inverted, as clean bits reset to one, because the library's flop with asynchronous reset has only an inverted output and the inverted sense lets synthesis leave out most of the inverters behind it. A write sets the touched bit of its word through a row and column decode of the word (seven rows of eight words). A header in H0 clears the touched bits and the flag of the bank ``in_fill_bank`` with the edge ending H0. A track of the same bank in H1 in that cycle belongs to the frame that the header ends, and its write, touched bit and flag are dropped. A dropped write sets no touched bit, so the clear needs no priority over the set. A track of the other bank lands, because the accept edge flipped the bank between the two frames. No track of the old frame can follow its header, and no track is in H1 in the cycle after a header, so the forwarding register needs no clear.

The merge reads through the read port of the bank that it names. By the schedule it never reads the fill bank, so the read address of a bank is the track's word while the bank is filled and the merge word otherwise. Each bank looks up the touched bit at its read address and registers it inverted with the read, once as a track read and once as a merge read. The edge that ends a track's read cannot change that bit, because a write of the same word is a hit and a clear comes only with a header. In the next cycle these four bits select the RAM data with the touched mask applied, so each port takes the AND-OR of the two banks and an untouched word gives zero. The base word is the OR of that track read and the forwarding register, which never both apply, and ``hist_read_data`` is the merge read, zero in a cycle after no merge read. Every use of RAM data is in the cycle after its read, so the unit does not rely on the read data holding. The registers of one instance are listed below.

==================================================== ====
Registers                                            Bits
==================================================== ====
Touched bits of two banks, held as clean bits        104
Saturation flags                                     2
H1 track (valid, forward, bank, word, lane, weight)  25
Forwarding word                                      60
Touched bits of the reads, two per bank, inverted    4
Total                                                195
==================================================== ====

The banks are built with READ_HOLD set to zero, so the RAM wrapper adds no read-data hold register to the macros.

fu_vtx_merge
============

``in_close`` starts a phase counter that counts the cycles since the strobe, and the read port and the group strobes are registered from its next value. The read bank is latched from ``in_close_bank`` with the strobe. Word w is read on every link in C + 6 + w, its data arrive in C + 7 + w, and group w leaves in C + 11 + w. The steps for word w are listed below.

============== ========== ==============================================================
Step           Cycle      Work
============== ========== ==============================================================
Read           C + 6 + w  ``merge_read_enable`` with word w of the event's bank
Tree           C + 7 + w  Partial words in, 18 lane values reduced to the 17-bit global bin
Delay          C + 8 + w  Three registers pad the tree to four cycles
Group out      C + 11 + w ``merge_group_valid`` with bins 5w to 5w + 4
============== ========== ==============================================================

Each lane has its own adder tree (``fu_vtx_merge_tree``), generic in the number of links. Levels of 3:2 compressors take the values in threes and pass the one or two left over, so six levels bring 18 values down to two. One ripple-carry adder then forms the 17-bit global bin. Every vector is 17 bits wide and drops the carries out of its top bit, which is exact because the sum of 18 partial bins is at most 73,710. The whole tree settles in the cycle of the read data, although that cycle also carries the RAM output and the wires from the 18 links. Its root is registered, and three delay registers on the root make up the rest of the four cycles. A register stage inside the tree would need more bits than the 17 of the root. Lanes 1 to 4 of group 51 are zero because no link writes bins 256 to 259 and a word that is not touched reads as zero. The merge does not mask them, and the bound checker asserts it.

The event ID, the four front flags, WINDOW, VERTEX_MIN_SUM and OUTPUT_MODE are loaded from ``in_close_*`` with the edge ending C + 10, so they are valid with group 0 and hold until the next group 0. fu_vtx_in holds its descriptor until the next ``in_close``, which is at least 63 cycles on, so the merge does not keep a copy of its own. HIST_SATURATE is the OR over links of ``hist_saturate`` of the event's bank, taken with the same edge. The bank's last write landed with the edge ending C + 4, and no header clears the bank before the next event but one. NO_VERTEX is zero here and is set by fu_vtx_peak. The registers of the unit are listed below.

==================================================== ====
Registers                                            Bits
==================================================== ====
Phase counter and busy bit                           7
Read port                                            8
Group strobes                                        3
Root sums, 5 lanes of 17 bits                        85
Delay registers, 3 x 5 lanes of 17 bits              255
Event descriptor                                     50
Total                                                408
==================================================== ====

Area
====

The figures below were measured by ``make vtx-synth``, which runs ``syn/synth.sh`` on ``fu_vtx_top`` twice, Yosys and ABC for ASAP7 with the RAM macros excluded from the cells. The flattened run is judged against the target of 45,000 cells and 10,000 flip-flops. The run with unit boundaries kept gives the split between units, and its cells add up to more, because the flattened run optimizes across the boundaries. They are listed below.

.. list-table:: Synthesized cells (make vtx-synth)
   :header-rows: 1
   :widths: 50 25 25

   * - Run or unit
     - Cells
     - Flip-flops
   * - Flattened, whole block
     - 44,700
     - 7,704
   * - Unit boundaries kept, whole block
     - 50,816
     - 7,818
   * - fu_vtx_hist, 18 instances
     - 23,922
     - 3,510
   * - fu_vtx_in
     - 9,966
     - 2,283
   * - fu_vtx_peak
     - 6,902
     - 931
   * - fu_vtx_merge
     - 4,445
     - 407
   * - fu_vtx_centroid
     - 3,475
     - 278
   * - fu_vtx_csr
     - 1,556
     - 333
   * - fu_vtx_out
     - 548
     - 74

The worst setup slack of the run with unit boundaries kept is +393.5 ps at the slow corner, before layout. ABC maps every unit with a delay-driven script, and the cells of a unit can move by a few hundred between two runs whose RTL differs only in other units, so a change of less than that in one unit's count says little about that unit.
