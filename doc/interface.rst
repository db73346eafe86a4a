===============================
Fusilier-PF interface datasheet
===============================

.. sectnum::

Overview
========

Fusilier-PF is a fixed-latency particle-flow and PUPPI pile-up correlator for one detector region. It takes up to 30 tracks, 20 hadronic clusters, 15 EM clusters, 4 muons and one vertex word per event on five input links, and emits an event header followed by up to 32 PUPPI-weighted candidates sorted by descending pT. A new event can start every 63 cycles. The last output word of every event leaves exactly L = 296 cycles after the last input word of that event while the sink is ready.

The block runs on one clock (``clk``, 425 MHz) and one active-low reset (``rst_n``), which may change at any time and is synchronized inside (section 10). The APB port is synchronous to ``clk``. There is one clock domain and one reset domain.

This document specifies everything that can be seen at the ports of ``fu_top``: framing, word formats, the arithmetic that decides every output bit, registers, tables, errors and reset. A bit-exact model can be written from it alone.

Ports
=====

The ports of ``fu_top`` are listed below. Every input link is an AXI4-Stream subordinate without ``tready``. The output link is an AXI4-Stream manager.

================== ========= ====== ==================================================
Port               Direction Width  Description
================== ========= ====== ==================================================
clk                in        1      Clock, 425 MHz
rst_n              in        1      Reset, active low, may change at any time, synchronized inside
track_tdata        in        64     Track link word
track_tvalid       in        1      Track link word valid
track_tlast        in        1      Last word of a track frame
hadronic_tdata     in        64     Hadronic cluster link word (merged clusters in endcap mode)
hadronic_tvalid    in        1      Hadronic link word valid
hadronic_tlast     in        1      Last word of a hadronic frame
em_tdata           in        64     EM cluster link word
em_tvalid          in        1      EM link word valid
em_tlast           in        1      Last word of an EM frame
muon_tdata         in        64     Muon link word
muon_tvalid        in        1      Muon link word valid
muon_tlast         in        1      Last word of a muon frame
vertex_tdata       in        64     Vertex link word, carries the event mode
vertex_tvalid      in        1      Vertex link word valid
vertex_tlast       in        1      Last word of a vertex frame
out_tdata          out       64     Output word
out_tvalid         out       1      Output word valid
out_tready         in        1      Sink ready
out_tlast          out       1      Last word of an output event
apb_paddr          in        16     APB byte address
apb_psel           in        1      APB select
apb_penable        in        1      APB enable
apb_pwrite         in        1      APB write
apb_pwdata         in        32     APB write data
apb_pstrb          in        4      APB write byte strobes
apb_pprot          in        3      APB protection, ignored
apb_prdata         out       32     APB read data
apb_pready         out       1      APB ready
apb_pslverr        out       1      APB error
irq                out       1      Interrupt, level, active high
================== ========= ====== ==================================================

Build parameters
----------------

The sizes of ``fu_top`` are Verilog parameters. The defaults are the product. Smaller values give a reduced build with the same ports, registers, word formats and latency. Every strobe of the schedule keeps its offset, except that ``puppi_done`` and the PUPPI_SATURATE edge move with PAIR_UNITS. The reduced build that is placed and routed takes its values from ``syn/reduced.mk``. The parameters, their defaults and their ranges are listed below.

============ ======= ======== ==========================================
Parameter    Default Range    Meaning
============ ======= ======== ==========================================
TRACKS       30      2 to 30  Track capacity per event
HADRONIC     20      1 to 20  Hadronic cluster capacity
EM           15      1 to 15  EM cluster capacity
MUONS        4       1 to 4   Muon capacity
PAIR_UNITS   16      2 to 16  PUPPI pair units
LINK_LANES   20      1 to 20  dR2 lanes of the linker
CANDIDATES   32      1 to 32  Output candidates per event
============ ======= ======== ==========================================

Values above the defaults are not supported. Within the ranges, a set is legal when every unit can serve it at the fixed schedule, and the microarchitecture document gives each unit's condition. An illegal set fails at elaboration, because the unit that cannot serve it instantiates a module that does not exist, named for the problem (for example ``fu_link_error_passes_exceed_schedule``), so lint, simulation and synthesis all stop on it.

LINK_LANES changes no output bit and no cycle at the ports. The other parameters set the limits below, which the rest of this document uses by name. The limits that do not name a parameter are the same at every legal size.

============================== ================== =========
Limit                          Value              Full size
============================== ================== =========
Kept-neutral limit             2 x PAIR_UNITS     32
Forward reference limit        30                 30
First EM cluster number        20                 20
First neutral candidate index  32                 32
Candidates emitted per event   CANDIDATES         32
Latency L                      296 cycles         296
Event spacing                  63 cycles          63
============================== ================== =========

The kept-neutral limit is two neutrals per pair unit, one in each of the two PUPPI passes. At the reduced size both neutral truncation (section 4.6) and candidate truncation (section 4.9) occur in ordinary events.

Link framing
============

Frames
------

Every link sends exactly one frame per event, empty links included. A frame is one header word followed by zero or more object words, with ``tlast`` on the last word. An empty frame is a lone header word with ``tlast``. Bit 63 is one in every header word and zero in every object word. Words are taken only in cycles with ``tvalid`` high, and gaps of any length may appear between the words of a frame.

The vertex frame carries at most one object word. The capacities of the other links are given by the size parameters.

Header word
-----------

The header word layout is the same on every link. The mode field is read from the vertex link only.

====== ========= ==================================================
Bits   Field     Meaning
====== ========= ==================================================
63     header    Always 1
17:16  mode      Vertex link only: 0 barrel, 1 endcap, 2 forward, 3 reserved
15:0   event_id  Event ID, the same on all five links for one event
====== ========= ==================================================

Bits 62:18 are ignored on every link, and bits 17:16 are ignored on the four object links.

Object words
------------

The object word fields are listed below. pT is unsigned with a 0.25 GeV LSB. eta and phi are 10-bit two's complement values in the sending link's own frame, with an LSB of pi/720 for both. z0 is 10-bit two's complement in the track finder's z units.

======== ========== =========================== ====================================
Link     Bits       Field                       Notes
======== ========== =========================== ====================================
Track    15:0       pt
Track    25:16      eta
Track    35:26      phi
Track    45:36      z0
Track    49:46      quality                     Unsigned
Hadronic 15:0       pt
Hadronic 25:16      eta
Hadronic 35:26      phi
Hadronic 36         em_flag                     Used in endcap mode only
EM       15:0       pt
EM       25:16      eta
EM       35:26      phi
Muon     15:0       pt                          Not used
Muon     25:16      eta
Muon     35:26      phi
Muon     36         charge                      Not used
Vertex   9:0        z0 of vertex 0              Same units as track z0
Vertex   10         valid of vertex 0
Vertex   25:16      z0 of vertex 1
Vertex   26         valid of vertex 1
======== ========== =========================== ====================================

Reserved bits are bits 62:50 of a track word, bits 62:37 of a hadronic or muon word, bits 62:36 of an EM word and bits 62:27 of a vertex word.

Input contract
--------------

A source that keeps the rules below gets every event processed. The block checks each rule and section 9 gives what it does when one is broken.

* Every link sends one frame per event, with the same event ID on all five links.
* No link starts the frame of event k+1 before every link has ended its frame of event k.
* The cycle C_k in which the last word of event k is on the input ports, over all five links, is at least 63 cycles after C_(k-1).
* Object counts do not exceed the capacities, and no field is out of range.

Event processing
================

Event modes
-----------

The mode in the vertex header selects the links that the event uses. Objects on a link that the mode does not use are dropped at the close, so they reach neither the output nor any sum. Errors found on an unused link are still flagged, because the checks run before the mode is known.

========== ====================================== ==============================
Mode       Links used                             Notes
========== ====================================== ==============================
0 barrel   track, hadronic, EM, muon, vertex      Hadronic em_flag ignored
1 endcap   track, hadronic, vertex                Hadronic em_flag used
2 forward  hadronic, EM, vertex                   No tracks, no linking
3 reserved vertex                                 Header only, MODE flag
========== ====================================== ==============================

Objects are numbered from 0 in the order in which they are kept within their frame (section 4.3), so a discarded word takes no number. A track keeps its number as its candidate index (0 to 29). Clusters are numbered in one list, hadronic clusters 0 to 19 followed by EM clusters 20 to 34, so EM cluster j has cluster index 20 + j. The EM base of 20 does not change with the HADRONIC parameter.

Range checks and region-local conversion
----------------------------------------

An object word is out of range when a reserved bit is set, when eta or phi equals -512 (10'h200), or, for a track, when z0 equals -512. A vertex word is out of range when a reserved bit is set. Out-of-range words are discarded and flag RANGE.

Coordinates are converted with the offsets of the sending link in the configuration bank of the event (section 7). The sums use signed arithmetic wide enough not to overflow.

* local_eta = eta + eta_offset
* p = phi + phi_offset, then local_phi = p - 1440 if p >= 720, p + 1440 if p < -720, and p otherwise

The region span and core are defined per coordinate from the core half-width and margin registers. With S = min(core + margin, 512), a coordinate x is inside the span when -S <= x < S, and inside the core when -core <= x < core. An object outside the span in eta or in phi is discarded and flags RANGE. An object inside the span and outside the core in eta or in phi is tagged overlap. Stored coordinates are the 10-bit two's complement local values. For dPhi to need no wrap, software keeps the phi span at or below 360 LSB.

Capacity
--------

The first TRACKS, HADRONIC, EM and MUONS object words of a frame that pass the range and span checks are kept. Further words pass the checks but are discarded, and flag CAPACITY. A second object word on the vertex link is discarded with CAPACITY. A vertex frame without an object word leaves both vertices invalid.

Linking
-------

Linking uses the region-local coordinates. For a track and an object the distance is

* dEta = sat(track.eta - object.eta), dPhi = sat(track.phi - object.phi), where sat clamps to [-127, +127]
* dR2 = dEta * dEta + dPhi * dPhi, at most 32,258

A track takes part in linking and in every later step only if its quality is at least the mode's QUALITY_MIN. Other tracks are dropped as if absent. They add no pT to any sum and are neither candidates nor references.

Each track takes the cluster with the smallest dR2 among the clusters the mode uses, provided dR2 <= CLUSTER_CUT. Equal dR2 goes to the lower cluster index. In barrel mode the clusters are the hadronic and EM clusters. In endcap mode they are the merged clusters of the hadronic link. In forward mode there are no tracks. The linked cluster is electromagnetic when it is an EM cluster (barrel) or a merged cluster with em_flag set (endcap).

Muons are linked in barrel mode only. Each muon takes the track with the smallest dR2, provided dR2 <= MUON_CUT, lower track index on equal dR2. When two or more muons take one track, the muon with the smallest dR2 keeps it, lower muon index on equal dR2, and the other muons stay unlinked. An unlinked muon is never emitted and does not fall back to another track.

Every remaining track becomes a charged candidate with the track's pT, eta and phi. Its type is muon when a muon is linked to it, electron when its linked cluster is electromagnetic, and charged hadron otherwise.

Cluster energy and neutrals
---------------------------

For each cluster the track sum is the sum of the pT of the remaining tracks linked to it that are not muon-linked, pile-up tracks included. The sum saturates at 262,143. Every cluster of the mode is then tested in cluster index order.

* type is EM for an EM cluster (barrel, forward) or a merged cluster with em_flag set (endcap), and hadronic otherwise
* bin = 0 when raw < 16, else min(7, msb(raw) - 3), where msb is the index of the highest set bit of the raw pT
* gain = GAIN table entry mode * 16 + type * 8 + bin, with type 0 hadronic and 1 EM, as unsigned 2.8 fixed point
* calibrated = (raw * gain) >> 8
* resolution = RES_EM for EM type, RES_HADRONIC otherwise

The cluster emits a neutral when calibrated > track_sum + resolution. The neutral's pT is min(calibrated - track_sum, raw), so no neutral exceeds its cluster's raw pT. EM-type clusters give photons and the others give neutral hadrons. The neutral keeps the cluster's eta, phi and overlap tag. A cluster whose track sum reaches its calibrated energy emits nothing. In forward mode the track sum is zero.

Neutral list and truncation
---------------------------

Neutrals are listed in cluster index order, so list position p runs from 0 to at most HADRONIC + EM - 1 (34 at the full size). The rank of a neutral orders owned neutrals above overlap neutrals, then higher pT above lower, then lower list position above higher. When the list holds more neutrals than the kept-neutral limit of 2 x PAIR_UNITS (section 2.1), the lowest-ranked neutrals beyond the limit are discarded and the event flags NEUTRAL_TRUNC. The kept neutrals are renumbered in list order as n = 0, 1, and so on. Neutral n has candidate index 32 + n.

Vertex association
------------------

The chosen vertex is the vertex that the mode's VERTEX_SELECT names when it is valid, else the other vertex when it is valid. With no valid vertex the event flags NO_VERTEX, in every mode, and every remaining track counts as primary.

The eta band of a track is 0 when eta < ETA_EDGE0, 1 when eta < ETA_EDGE1, and 2 otherwise, in signed comparison. A track is primary when abs(z0 - z_vertex) <= Z0_CUT of its band. Tracks that are not primary are pile-up. They are removed from the output and are not references, but they still add to their cluster's track sum.

PUPPI weight
------------

Every kept neutral gets a weight. Its references are the primary tracks in barrel and endcap mode, overlap tracks included. In forward mode the references are the kept neutrals, each with its neutral list pT, except the lowest-ranked max(0, count - 30) neutrals of the list, and a neutral never uses itself as a reference.

For each neutral and reference the block computes dR2 as in linking. A pair with dR2 > CONE adds nothing. Otherwise, in integer arithmetic,

* pt2 = min(reference.pt, 255) squared, at most 65,025
* d = max(dR2, 32)
* e = msb(d), which lies in 5 to 13, and m = (d >> (e - 5)) & 31
* lo = (32 + m) << (e - 5), w = 1 << (e - 5), c2 = 2 * lo + w - 1
* reciprocal = floor((2^22 + c2) / (2 * c2)), which is 2^20 divided by the centre of the bucket of d, rounded
* term = (pt2 * reciprocal) >> 11

The neutral's sum is the sum of its terms, saturated at 16,777,215. A neutral whose true sum exceeds 16,777,215 flags PUPPI_SATURATE. The sum is then turned into a table index.

* When sum = 0 the index is 0.
* Otherwise e = msb(sum), m6 = the 6 bits below the highest set bit (zeros shifted in when e < 6), and L = 64 * e + LOG2[m6], where LOG2[m] = floor(64 * log2(1 + m / 64) + 0.5).
* x = L - LOGISTIC_BASE. The index is 0 when x < 0, else min((x + h) >> LOGISTIC_SHIFT, 255), where h = 2^LOGISTIC_SHIFT / 2 rounded down, so the index rounds to nearest.

The LOG2 table is given below, for m from 0 to 63 in order.

0, 1, 3, 4, 6, 7, 8, 10, 11, 12, 13, 15, 16, 17, 18, 19, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 34, 35, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, 47, 48, 49, 50, 51, 52, 52, 53, 54, 55, 56, 56, 57, 58, 59, 60, 60, 61, 62, 63, 63

The weight is entry mode * 256 + index of the LOGISTIC table of the event's bank. The weighted pT is (pt * weight) >> 8.

Output candidates
-----------------

The candidates of an event are the primary, owned charged candidates, with weight 255 and their track pT as key, and the kept, owned neutrals whose weighted pT is at least WEIGHTED_PT_MIN, with their weighted pT as key. Overlap objects are never emitted. The candidates are sorted by key, descending, and equal keys go to the lower candidate index. The first CANDIDATES (32 at the full size) are emitted. When there are more, the event flags CANDIDATE_TRUNC.

Output link
===========

Header word
-----------

Each event is one header word followed by its candidates, and ``tlast`` is on the last word. A header-only event has ``tlast`` on the header.

====== =========== ==================================================
Bits   Field       Meaning
====== =========== ==================================================
63     header      Always 1
41:34  drops       Events dropped at the output since the previous header, saturating at 255
33:25  flags       Event error flags (section 9)
24:19  count       Candidate words that follow, 0 to CANDIDATES
18     bank        Configuration bank of the event
17:16  mode        Event mode
15:0   event_id    Event ID
====== =========== ==================================================

Candidate word
--------------

Bits 62:53 are zero. The pT field holds the emitted key, which is the track pT of a charged candidate and the weighted pT of a neutral.

====== =========== ==================================================
Bits   Field       Meaning
====== =========== ==================================================
63     header      Always 0
52:47  index       Candidate index, 0 to TRACKS - 1 for tracks, 32 + n for neutral n
46:44  type        0 charged hadron, 1 electron, 2 muon, 3 photon, 4 neutral hadron
43:36  weight      PUPPI weight, 255 for charged candidates
35:26  phi         Region-local phi
25:16  eta         Region-local eta
15:0   pt          Emitted pT
====== =========== ==================================================

Timing and drop rule
--------------------

An event with n candidates is scheduled to present its header in cycle S = C + L - n, so its last word leaves in cycle C + L when ``out_tready`` stays high. The words of one event are presented in consecutive cycles, and ``out_tvalid`` is never withdrawn before ``tlast`` is accepted, except by a reset of the block (section 10). Between events ``out_tvalid`` is low, except for the late presentation described below.

An event is committed once its header is presented, and a committed event is always completed unless the block is reset. When the previous event still holds the link at S, the event is presented in the first cycle after the previous event's last word is accepted, provided that cycle is at most S + SLACK. Otherwise it is dropped whole. The drop is taken at the clock edge that ends cycle S + SLACK - 1 when the previous event still holds the link after that edge, since the event can then no longer be presented by S + SLACK. Such a late event follows the previous one with no idle cycle, so ``out_tvalid`` then stays high across the boundary. A drop sets the sticky OUTPUT_DROP bit, adds one to DROP_COUNT, and adds one to the drops field of the next emitted header. SLACK comes from the event's configuration bank. The block holds up to four events waiting for the output, which covers every sink behaviour at SLACK of 63 or less.

Events reach the output in close order and are resolved in that order, so only the oldest waiting event can be presented or dropped. When the banks of neighbouring events have different SLACK, a later event whose deadline passes while an earlier one still waits is dropped once the earlier one is resolved, and its drop counts in the next header after it in event order. It is dropped at the edge that ends the cycle in which the earlier one is presented, or at the edge after the one that drops it. One event is dropped per edge, and an edge that accepts the last word of an event drops none, so such a drop moves to the next edge.

Whenever one event's words are held with ``out_tvalid`` high and ``out_tready`` low for more than SLACK cycles in total, the sticky OUTPUT_STALL bit is set, even if no later event is dropped.

Event close
===========

Each link keeps at most one complete frame that has not closed (pending). An event closes when all five links hold pending frames with the same event ID and the enable bit is set in cycle C. C is the cycle of the last word that completed the set. Any word from cycle C + 1 on belongs to the next frames. A header in cycle C on another link replaces that link's pending frame at once, so the set is not complete and no close happens. The close is accepted, or discarded, with the clock edge that ends cycle C + 3. The bank tag, a pending swap, the busy state and DISCARD_COUNT change at that edge. An APB access sampled in cycle C + 3 or earlier (section 8.1) sees the state before the close.

The enable bit is sampled in cycle C only. A write sampled in cycle C changes the bit at the edge that ends C, after the sample, so clearing the bit in cycle C or later never stops a close, and setting it in cycle C is too late for one.

An event whose C is less than 63 cycles after the C of the previous accepted event is discarded whole. DISCARD_COUNT advances and the next accepted event flags DISCARD. The first close after reset is never discarded this way. The spacing counts across a period with the enable bit clear.

A pending frame is discarded, and the next accepted event flags FRAMING, in two cases. A header arriving on a link replaces that link's pending frame. When pending frames hold different IDs, every pending frame with an ID older than another pending ID is discarded, where ID a is older than ID b when (b - a) mod 65,536 lies in 1 to 32,767. A header word arriving inside an open frame (a lost ``tlast``) discards the partial frame, flags FRAMING in the same way, and starts the new frame. Object words outside any frame are discarded without a flag. A FRAMING or DISCARD flag caused by a word in cycle W goes to the first event accepted with C later than W, so an error caused by the last word of a close is flagged in the next event.

Configuration banks
===================

Every value that the datapath reads for an event sits in one of two configuration banks. The active bank is the bank of the event now arriving. At each accepted close the event is tagged with the active bank, and a pending swap then makes the other bank active for the next event. A bank is busy while any event tagged with it has not yet left the output or been dropped. An event retires with the clock edge after the one at which its last word is accepted or at which it is dropped. The busy state, EMPTY, EVENT_COUNT and DROP_COUNT change at that edge.

The block is idle when the enable bit is clear, no event is in flight and no accepted close is under way. A close is under way from cycle C + 1 to cycle C + 3, before its effects at the edge that ends C + 3, so an APB access sampled in those cycles never finds the block idle.

A write to a bank register or table returns PSLVERR and changes nothing unless the bank is writable. A bank is writable when the block is idle, or when it is neither the active bank nor busy and no swap is pending. An APB read of a table returns PSLVERR when the bank is busy in the cycle in which the read is sampled. Register reads of either bank are always allowed.

While the block is idle, a swap request takes effect at once. Otherwise it stays pending until the next accepted close. A further request while a swap is pending has no effect, except in the cycle of an accepted close (below), and while the block is idle, where it swaps at once and the swap already pending stays pending. Setting the enable bit, which is a write that changes ENABLE from 0 to 1, discards every open and pending frame, including a frame whose header is sampled at the edge at which the enable write takes effect, and each link then waits for its next header. While the enable bit is clear, frames are tracked and no event closes. Framing errors found then still set the sticky bit and flag the first accepted event after enable.

When two requests meet in one cycle the outcome is as follows.

* An APB write sampled in cycle C + 3 of an accepted close: the write is checked against the state before the close. The outcome is the same as after it, because a close changes only the active bank, and only while a swap is pending, when every bank write is refused.
* A swap request and an accepted close in the same cycle: the swap is pending after that close and applies at the next one.
* Clearing the enable bit in cycle C of an accepted close or later: the event closes. The block is not idle until the edge that ends C + 3, so a write to the active bank is refused and a swap request becomes pending. A swap sampled in C + 1 or C + 2 applies at this close, and one sampled in C + 3 at the next accepted close. From one APB requester, a swap that follows a clear sampled in C is sampled in C + 3 or later, because transfers are sampled at least three cycles apart.
* A write sampled in the cycle whose edge retires the bank's last event: the write sees the bank busy and is refused.

Registers
=========

Access
------

Registers are 32 bits wide at word-aligned addresses. Every transfer is sampled in one cycle and completes in the next. ``apb_pready``, ``apb_pslverr`` and ``apb_prdata`` are driven from flops, so no path runs from an APB input to an APB output, and ``apb_pready`` is low in the first access cycle of every transfer. The timing of each kind of transfer is listed below, where A is the first access cycle.

============================================ ========== =========== ============
Transfer                                     Sampled in Wait states Completes in
============================================ ========== =========== ============
Write, accepted or refused                   A          1           A + 1
Register read, or any read that errs in A    A          1           A + 1
Table read whose bank is not busy in A       A + 1      2           A + 2
============================================ ========== =========== ============

A write is checked against the state of the cycle in which it is sampled and takes effect with the edge that ends that cycle, exactly once. A table read whose bank is not busy in A reads the table RAM in A, and it returns PSLVERR when the bank has become busy in A + 1. A read returns the state of the cycle in which it is sampled, which is the state before the clock edge that precedes its completion. Transfers from one requester are therefore sampled at least three cycles apart. ``apb_pstrb`` selects the bytes of a register write, and bytes with a clear strobe keep their value. A table write needs strobes for every byte of the entry (byte 0 for LOGISTIC, bytes 0 and 1 for GAIN) and returns PSLVERR with no change otherwise. Unmapped addresses and addresses with bits 1:0 set return PSLVERR, and read data is zero then. Reserved bits read as zero. Writes to read-only registers are ignored and return no error. ``apb_pprot`` is ignored.

Control and status
------------------

The control and status registers are single copies.

======= ============= ==== ========================================================
Address Name          Type Fields
======= ============= ==== ========================================================
0x0000  CONTROL       RW   0 ENABLE, 1 SWAP (write 1 requests a swap, reads as swap pending)
0x0004  STATUS        RO   0 ACTIVE_BANK, 1 SWAP_PENDING, 2 BANK0_BUSY, 3 BANK1_BUSY, 4 EMPTY
0x0008  STICKY        W1C  10:0 sticky error bits (section 9)
0x000C  IRQ_ENABLE    RW   10:0 interrupt enables, one per sticky bit
0x0010  EVENT_COUNT   RO   Events emitted, wrapping at 2^32
0x0014  DROP_COUNT    RO   Events dropped at the output, wrapping
0x0018  DISCARD_COUNT RO   Events discarded at close, wrapping
0x001C  CONFIG_ID     RO   7:0 TRACKS, 15:8 HADRONIC, 23:16 EM, 31:24 MUONS
======= ============= ==== ========================================================

``irq`` is high while any STICKY bit with its IRQ_ENABLE bit set is high. EMPTY is high when no event is in flight.

Bank registers
--------------

Bank 0 starts at 0x4000 and bank 1 at 0x8000. The offsets below are from the bank base. Signed fields are two's complement.

====== ================ =========================================================
Offset Name             Fields
====== ================ =========================================================
0x000  TRACK_OFFSET     10:0 eta offset (signed), 26:16 phi offset (signed)
0x004  HADRONIC_OFFSET  same
0x008  EM_OFFSET        same
0x00C  MUON_OFFSET      same
0x010  ETA_GEOMETRY     8:0 core half-width, 24:16 margin
0x014  PHI_GEOMETRY     8:0 core half-width, 24:16 margin
0x018  SLACK            5:0 output slack in cycles
====== ================ =========================================================

Each mode m from 0 to 2 has a block at 0x100 + 0x40 * m with the registers below.

====== ================ =========================================================
Offset Name             Fields
====== ================ =========================================================
0x00   LINK_CUT         13:0 CLUSTER_CUT, 29:16 MUON_CUT (dR2 units)
0x04   TRACK_SELECT     3:0 QUALITY_MIN, 8 VERTEX_SELECT
0x08   RESOLUTION       15:0 RES_HADRONIC, 31:16 RES_EM (pT LSB)
0x0C   ETA_BAND         9:0 ETA_EDGE0 (signed), 25:16 ETA_EDGE1 (signed)
0x10   Z0_CUT_LOW       9:0 band 0 cut, 25:16 band 1 cut (unsigned)
0x14   Z0_CUT_HIGH      9:0 band 2 cut (unsigned)
0x18   PUPPI_CONE       13:0 CONE (dR2 units)
0x1C   LOGISTIC_INDEX   10:0 LOGISTIC_BASE, 17:16 LOGISTIC_SHIFT
0x20   WEIGHTED_PT_MIN  15:0 minimum weighted pT of an emitted neutral
====== ================ =========================================================

Every bank register resets to zero.

Tables
------

The tables sit in RAM and are not reset. Each entry takes one 32-bit word.

====== ========= ======= ===== =============================================
Offset Table     Entries Width Entry
====== ========= ======= ===== =============================================
0x0400 GAIN      64      10    mode * 16 + type * 8 + bin, 2.8 fixed point
0x1000 LOGISTIC  1024    8     mode * 256 + index, weight
====== ========= ======= ===== =============================================

Entries of mode 3 exist and are never read by the datapath.

Errors
======

No error changes the schedule. Each error sets its sticky bit when it happens and, where its event survives, a flag in the event header. The flag and sticky bits share their numbers.

=== ================= ============================================================
Bit Name              Cause
=== ================= ============================================================
0   CAPACITY          More objects than a link's capacity, extra words discarded
1   RANGE             Field out of range or object outside the region span, object discarded
2   FRAMING           A frame was discarded (lost ``tlast``, replaced or older pending frame), flagged in the next accepted event
3   MODE              Mode 3 in the vertex header of an accepted event, header-only event
4   DISCARD           An event closed less than 63 cycles after the previous one and was discarded, flagged in the next accepted event
5   NO_VERTEX         No valid vertex, every remaining track kept as primary
6   NEUTRAL_TRUNC     More neutrals than the kept-neutral limit, lowest-ranked discarded
7   CANDIDATE_TRUNC   More than CANDIDATES candidates, lowest keys discarded
8   PUPPI_SATURATE    A PUPPI sum saturated
9   OUTPUT_DROP       Sticky only, an event was dropped at the output
10  OUTPUT_STALL      Sticky only, one event was held by the sink more than SLACK cycles
=== ================= ============================================================

Sticky bit and counter timing
-----------------------------

Every sticky bit rises, and every counter advances, at a clock edge fixed by the port traffic. A change at the edge that ends cycle E is seen by an APB read sampled in cycle E + 1 or later, and ``irq`` follows it from cycle E + 1. A W1C write to STICKY sampled in cycle E clears the bits set before the edge that ends E, so a bit that rises at that edge stays set.

The edges are given from the following cycles.

* W is the cycle in which the word that causes an input error is on its link.
* C is the close cycle of section 6, the cycle of the last word of the set.
* A is the cycle in which the last word of an event is accepted at the output.
* D is the drop cycle of section 5.3, at whose end an event is dropped.
* H is the cycle in which one event has been held with ``out_tvalid`` high and ``out_tready`` low for SLACK + 1 cycles in total.

The sticky bits rise at the edges listed below.

=== ================= =============== ==========================================================================
Bit Name              Edge that ends  Cause cycle
=== ================= =============== ==========================================================================
0   CAPACITY          W + 4           W of the object word beyond the capacity, or of a vertex object word after the kept one
1   RANGE             W + 4           W of the word out of range or outside the span
2   FRAMING           W + 3           W of the header that replaces a pending frame or arrives inside an open frame, or of the last word of the frame whose completion leaves an older pending frame
3   MODE              C + 3           C of the accepted event
4   DISCARD           C + 3           C of the discarded close
5   NO_VERTEX         C + 45          C of the accepted event
6   NEUTRAL_TRUNC     C + 120         C of the accepted event
7   CANDIDATE_TRUNC   C + 244         C of the accepted event
8   PUPPI_SATURATE    C + 205 + P     C of the accepted event, with P = PAIR_UNITS (C + 221 at the full size)
9   OUTPUT_DROP       D + 1           D of the dropped event
10  OUTPUT_STALL      H + 1           H of the held event
=== ================= =============== ==========================================================================

CAPACITY, RANGE and FRAMING rise for every word that causes them, whether or not its event is accepted, and also while the enable bit is clear. An object word outside any frame raises nothing. The span check of a word in cycle W uses the bank that is active in cycle W + 2. For a word of an accepted event that is the bank of that event, except for a word in the cycle after the previous event's close, which is checked against the previous event's bank when a swap takes effect at that close. The event errors rise at the cycle in which the unit that finds them handles the event, at the offsets above at every legal size. PUPPI_SATURATE rises with the last neutral weight, whose cycle follows PAIR_UNITS. They rise for every accepted event whose header carries the flag, including an event later dropped at the output. A reset clears every sticky bit and cancels every rise still to come.

The counters advance at the edges listed below. EVENT_COUNT and DROP_COUNT advance at the retire edge of section 7.

============= =============== =================================
Counter       Edge that ends  Cause cycle
============= =============== =================================
EVENT_COUNT   A + 1           A of the emitted event
DROP_COUNT    D + 1           D of the dropped event
DISCARD_COUNT C + 3           C of the discarded close
============= =============== =================================

Reset
=====

Both edges of ``rst_n`` pass a two-stage synchronizer, so the logic enters and leaves reset only at rising edges of ``clk``, and ``clk`` must run while ``rst_n`` is low. Edge k below is the rising edge that ends cycle k. A reset is certain when ``rst_n`` is low at two or more rising edges.

When ``rst_n`` is first sampled low at edge A, the logic works normally through edge A + 1 and enters reset with that edge, as if every register were loaded with its reset value there. The outputs behave normally through cycle A + 1 and show the reset state given below from cycle A + 2. Input words sampled at edges up to A + 1 are taken as usual, and those of events in flight are lost with them. An APB access that completes with edge A + 1 or earlier completes normally, and a register that it wrote returns to its reset value with edge A + 1. An access that has not completed by then sees ``apb_pready`` low from cycle A + 2. At power-on the outputs are unknown until edge A + 1 and show the reset state from cycle A + 2.

When ``rst_n`` is first sampled high at edge R, the logic works from edge R + 2. Input words sampled at edges from A + 2 to R + 1 are ignored. No APB access is sampled in cycles A + 2 to R + 1, and none completes after edge A + 1 and before edge R + 3. A reset empties the pipeline, loses every event in flight and returns every register to its reset value. Table contents are kept.

While the logic is in reset, from cycle A + 2 to cycle R + 1, ``out_tvalid`` is low, ``apb_pready`` is low and input words are ignored. An APB access that is under way when the reset is released completes normally afterwards. After release each link discards words until its next header word, and the enable bit is clear.

Every output port changes only just after a rising edge of ``clk``, also at a reset, and its timing is checked at that edge. The layout sign-off times the path from the synchronizer through the clear of an output flop to the port like any other output path. A neighbouring block on the same clock that keeps running while this block alone is reset therefore takes each word whole or not at all, and sees one value of each handshake signal at every edge. A jet engine fed by the output link keeps a frame that the reset cut open, and the next header after release ends that frame as a lost ``tlast`` and raises FRAMING in the jet engine.
