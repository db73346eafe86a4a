=================================================
Fusilier-PF vertex finder interface datasheet
=================================================

.. sectnum::

Overview
========

The vertex finder takes the tracks of the whole detector on 18 track links, fills a pT-weighted histogram of track z0, and reports the two strongest primary-vertex candidates of every event. Each event's result leaves on three output links as a two-word vertex frame that the correlator's vertex link accepts unchanged. Each output link carries its own mode field, so one vertex finder can feed correlators of barrel, endcap and forward regions.

A new event can start every 63 cycles. The last word of every event's vertex frame leaves exactly L = 84 cycles after the last input word of that event, whatever the occupancy, configuration or errors. The output links have no ``tready``.

The block runs on one clock (``clk``, 425 MHz) and one active-low reset (``rst_n``), which may change at any time and is synchronized inside (section 11). The APB port is synchronous to ``clk``. There is one clock domain and one reset domain. The top level is ``fu_vtx_top``. It builds and runs without the correlator.

This document specifies everything that can be seen at the ports of ``fu_vtx_top``. A bit-exact model can be written from it alone. Cycle numbers count clock cycles, and "the edge ending cycle X" is the rising edge of ``clk`` at the end of cycle X. A register changed by that edge shows its new value from cycle X + 1.

Ports
=====

The ports of ``fu_vtx_top`` are listed below. Link j of a packed bus occupies bits 64j + 63 to 64j of its data bus and bit j of its valid and last buses.

================== ========= ================= ==================================================
Port               Direction Width             Description
================== ========= ================= ==================================================
clk                in        1                 Clock, 425 MHz
rst_n              in        1                 Reset, active low, may change at any time, synchronized inside
track_tdata        in        64 x TRACK_LINKS  Track link words
track_tvalid       in        TRACK_LINKS       Track link word valid
track_tlast        in        TRACK_LINKS       Last word of a track frame
vertex_tdata       out       64 x OUTPUT_LINKS Vertex frame words
vertex_tvalid      out       OUTPUT_LINKS      Vertex frame word valid
vertex_tlast       out       OUTPUT_LINKS      Last word of a vertex frame
apb_paddr          in        16                APB byte address
apb_psel           in        1                 APB select
apb_penable        in        1                 APB enable
apb_pwrite         in        1                 APB write
apb_pwdata         in        32                APB write data
apb_pstrb          in        4                 APB write byte strobes
apb_pprot          in        3                 APB protection, ignored
apb_prdata         out       32                APB read data
apb_pready         out       1                 APB ready
apb_pslverr        out       1                 APB error
irq                out       1                 Interrupt, level, active high
================== ========= ================= ==================================================

The sizes are parameters of ``fu_vtx_top``. The defaults below are the product.

============= ======= =============================================================
Parameter     Default Meaning
============= ======= =============================================================
TRACK_LINKS   18      Track links, 2 to 32
LINK_TRACKS   48      Track capacity of one link per event, 1 to 63
OUTPUT_LINKS  3       Output links, 1 to 16
============= ======= =============================================================

Track links
===========

Frames
------

Every track link sends exactly one frame per event, empty links included. A frame is one header word followed by zero or more object words, with ``tlast`` on the last word. An empty frame is a lone header word with ``tlast``. Bit 63 is one in every header word and zero in every object word. Words are taken only in cycles with ``tvalid`` high, and gaps of any length may appear between the words of a frame. The links are independent, and the words of one event may arrive on different links in different cycles.

The header word carries the event ID in bits 15:0. Bits 62:16 of a header word are ignored.

Track words
-----------

The track word fields are those of the correlator's track link. pT is unsigned with a 0.25 GeV LSB. z0 is 10-bit two's complement in the track finder's z units (z0 LSB). eta and phi are range-checked and otherwise unused.

====== ========== ===================================
Bits   Field      Notes
====== ========== ===================================
15:0   pt         Unsigned, 0.25 GeV LSB
25:16  eta        Two's complement, checked only
35:26  phi        Two's complement, checked only
45:36  z0         Two's complement
49:46  quality    Unsigned
62:50  reserved   Must be zero
63     header     Zero in a track word
====== ========== ===================================

Input contract
--------------

A source that keeps the rules below gets every event processed. The block checks each rule, and section 9 gives what it does when one is broken.

* Every link sends one frame per event, with the same event ID on all links.
* No link starts the frame of event k+1 before every link has ended its frame of event k.
* The cycle C_k in which the last word of event k is on the input ports, over all links, is at least 63 cycles after C_(k-1).
* No frame holds more than LINK_TRACKS track words, and no field is out of range.

Framing
=======

Frame tracking
--------------

Each link keeps at most one frame, which is either open (its header has arrived and its ``tlast`` has not) or pending (complete and not yet closed). A word on the ports in cycle t is handled in cycle t + 1. The link states change with the edge ending cycle t + 1, so a frame whose ``tlast`` is on the ports in cycle t is pending from cycle t + 2.

* A header word on a link with no frame opens a frame with its event ID.
* A header word on a link that holds a pending frame discards the pending frame and opens a new one. This is a replaced frame.
* A header word on a link that holds an open frame discards the open frame and opens a new one. This is a lost ``tlast``.
* An object word in an open frame belongs to it. A word with ``tlast`` makes the frame pending.
* An object word on a link with no frame, or with a pending frame, is discarded without a flag.

Replaced frames and lost ``tlast`` are framing errors (section 9). After reset, and after ENABLE is set, every link holds no frame and waits for its next header.

Older pending frames
--------------------

Event IDs are compared modulo 65,536. ID a is older than ID b when (b - a) mod 65,536 lies in 1 to 32,767. The newest pending ID N is found by a fixed tree of pairwise selections. At the first level the pending IDs of links 2i and 2i + 1 are paired. At every level a pair gives its right-hand ID when both are present and the left-hand one is older than it, its left-hand ID when it is present otherwise, and its right-hand ID when only that one is present. An entry without a partner passes to the next level unchanged. When the pending IDs lie within a span of 32,767, N is simply the newest of them.

In every cycle X in which the pending frames do not all hold one ID, every pending frame whose ID is older than N is discarded with the edge ending X. This is a framing error. Pending states are those of cycle X, so a frame that became pending with the edge ending t + 1 takes part from cycle t + 2, and an older frame is discarded with the edge ending t + 2.

Capacity and range checks
-------------------------

An object word is out of range when a reserved bit is set, or when eta, phi or z0 equals -512 (10'h200). Out-of-range words are discarded and flag RANGE. The first LINK_TRACKS object words of a frame that pass the range check are kept. Further words that pass it are discarded and flag CAPACITY.

Event close
-----------

An event closes when all links hold pending frames with one event ID and ENABLE is set in cycle C, where C is the cycle of the last word on the ports that completed the set. The close takes the pending frames with the edge ending C + 2, so every link then holds no frame, and any word on the ports from cycle C + 1 on belongs to the next frames. A header on another link in cycle C replaces that link's pending frame at once, so the set is not complete and no close happens.

The close is accepted, or discarded for spacing, with the edge ending C + 3, which is called the accept edge when the close is accepted. A close is discarded when C is less than 63 cycles after the C of the previous accepted close. The first close after reset is never discarded this way. The spacing counts across periods with ENABLE clear. A discarded close produces no output frame, and its histogram is never read.

While ENABLE is clear in cycle C the frames stay pending and no close happens. A later header replaces them as usual.

Histogram
=========

Track selection and weight
--------------------------

The histogram stage of a word on the ports in cycle t is cycle t + 3. Selection and weight use the active configuration (section 6) of cycle t + 3. A kept track word is selected when quality >= QUALITY_MIN and pt >= PT_MIN, in unsigned comparison. A selected track adds the weight

* w = min(pt, PT_CAP) >> 1, in 0.5 GeV units

to bin

* b = (z0 + 512) >> 2, with z0 signed, so b lies in 0 to 255 and each bin spans 4 z0 LSB.

Tracks that are kept but not selected add nothing and raise no flag.

Partial and global histograms
-----------------------------

Each link fills its own partial histogram of 256 bins of 12 bits. A bin saturates at 4,095. An update whose exact sum would exceed 4,095 leaves the bin at 4,095 and flags HIST_SATURATE for the event that the frame belongs to. The partial histograms of a frame that is replaced, discarded for an older ID, lost by a lost ``tlast``, tracked while ENABLE is clear or whose close is discarded for spacing leave nothing behind and raise no HIST_SATURATE.

The global histogram of an accepted event is h(b), the exact sum over all links of the partial bins b of the frames of that event, at most TRACK_LINKS x 4,095 (17 bits). Each link's bins saturate independently before the sum.

Vertex search
-------------

The window width W is the event's WINDOW (1 to 4). The window sum at position p is

* S(p) = h(p) + h(p + 1) + ... + h(p + W - 1), for p = 0 to 256 - W (at most 19 bits)

and S(q) is taken as zero for every q outside 0 to 256 - W. Window p is a peak when all of the following hold.

* S(p) > S(p - d) for every d from 1 to W
* S(p) >= S(p + d) for every d from 1 to W
* S(p) >= max(VERTEX_MIN_SUM, 1)

Two peaks are therefore at least W + 1 apart, and a vertex split over two neighbouring bins gives one peak even at W = 1. The highest window, at its lowest position on a tie, is a peak whenever it reaches the minimum sum.

Vertex 0 is the peak with the highest S(p), and vertex 1 the peak with the next highest. Equal sums go to the lower position. A vertex that does not exist is invalid. An event without vertex 0 flags NO_VERTEX.

Centroid
--------

The z0 of a valid vertex is the weighted centre of the bins of its window. In real numbers it is sum(h(b) x c(b)) / S(p) over the window's bins, with c(b) = 4b - 510.5 the centre of bin b in z0 LSB. The block computes it in integers as follows, and the result is exact to this rule.

* S = S(p), and M = 0 x h(p) + 1 x h(p + 1) + ... + (W - 1) x h(p + W - 1).
* e = msb(S), the index of the highest set bit of S.
* n = S << (8 - e) when e <= 8, else S >> (e - 8), so 256 <= n <= 511. The table index is i = n - 256.
* R = RECIPROCAL[i] = floor(2^24 / (2i + 513) + 0.5), the table of section 5.5.
* F = (M x R) >> (e + 10), close to 4M/S in units of 1/8 z0 LSB.
* z8 = 32p - 4084 + F, the centre in units of 1/8 z0 LSB.
* z = (z8 + 4) >> 3 in arithmetic (floor) shift, then clamped to -511 to 511.

The result is the 10-bit two's complement z0 of the vertex. R is the reciprocal of the centre of the bucket of n, so F can be one below floor(32M / S), and a centre that lies exactly on a half can round down. The result always lies in -510 to 510, so the clamp never acts. The NumPy float model bounds the difference from the real centre.

Reciprocal table
----------------

RECIPROCAL has 256 entries of 15 bits. Entry i is floor(2^24 / (2i + 513) + 0.5). Entry 0 is 32,704 and entry 255 is 16,400. The table is a constant in the RTL, written by ``rtl/gen/fu_vtx_reciprocal.py``.

Configuration
=============

Staging and active copies
-------------------------

The configuration fields (QUALITY_MIN, PT_MIN, PT_CAP, WINDOW, VERTEX_MIN_SUM and OUTPUT_MODE of every output link) have a staging copy, written by APB, and an active copy, which the datapath reads. Writing CONTROL.COMMIT with one requests a commit. The commit copies the whole staging copy into the active copy with one edge, and COMMIT_PENDING then clears.

A commit requested by a write that takes effect with the edge ending cycle W (section 8.1) is pending from cycle W + 1. It applies with the first edge ending a cycle X > W in which either a close is accepted (X = C + 3) or the block is idle. The block is idle in cycle X when ENABLE is clear in cycles X - 3 to X and no event is in flight. An event is in flight from its accept edge to the edge ending C + L.

While a commit is pending, a write to a staging register returns PSLVERR and changes nothing, whatever its strobes. A second COMMIT write while one is pending is accepted and has no further effect, and so is a COMMIT write that takes effect with the edge at which the pending commit applies, which leaves nothing pending.

Which copy an event uses
------------------------

An event uses one active copy from its first track to its output, the copy in force while its frames filled the histogram. That is the copy made active at the previous accepted close, or by an idle commit before ENABLE was set.

* Selection and weight (QUALITY_MIN, PT_MIN, PT_CAP) are applied at the histogram stage, cycle t + 3 for a word in cycle t, with the active copy of that cycle. Every track of event k reaches the histogram stage at or before C + 3, and every word of the next frames at or after C + 4.
* WINDOW, VERTEX_MIN_SUM and OUTPUT_MODE are captured for the event at its accept edge from the active copy of cycle C + 3, before a commit that applies at that edge.

A commit that applies at event k's accept edge therefore takes effect from event k + 1 on.

Output links
============

Vertex frame
------------

Every accepted event produces exactly two words on every output link, in cycles C + L - 1 and C + L. The first is the header word and the second the vertex word, which carries ``tlast``. ``vertex_tvalid`` is high in exactly these cycles. The links carry the same words in the same cycles except for the mode field of the header. When two events overlap in no output cycle, which the 63-cycle spacing ensures, ``vertex_tvalid`` is low between their frames.

The header word is listed below. Bits 62 and 23:18 are zero except as listed, and the sums are zero for an invalid vertex.

====== =========== ==================================================
Bits   Field       Meaning
====== =========== ==================================================
63     header      Always 1
62     reserved    Zero
61:43  sum1        Window sum S of vertex 1
42:24  sum0        Window sum S of vertex 0
23:18  flags       Event error flags (section 9)
17:16  mode        OUTPUT_MODE of this output link
15:0   event_id    Event ID
====== =========== ==================================================

The vertex word has the layout of the correlator's vertex word, and every other bit is zero. The z0 of an invalid vertex is zero.

====== =========== ==================================================
Bits   Field       Meaning
====== =========== ==================================================
9:0    z0_0        z0 of vertex 0, two's complement
10     valid0      Vertex 0 exists
25:16  z0_1        z0 of vertex 1, two's complement
26     valid1      Vertex 1 exists
====== =========== ==================================================

The mode values are those of the correlator's event modes: 0 barrel, 1 endcap, 2 forward and 3 reserved. The correlator reads bits 17:16 of its vertex header as the event mode and ignores bits 62:18, so an output link set to a mode feeds correlators of that mode without change.

Registers
=========

Access
------

Registers are 32 bits wide at word-aligned addresses. Every transfer is sampled in its first access cycle out of reset and completes in the next, with one wait state. ``apb_pready``, ``apb_pslverr`` and ``apb_prdata`` are driven from flops, so no path runs from an APB input to an APB output, and ``apb_pready`` is low in the first access cycle of every transfer. The timing of a transfer is listed below, where A is the first access cycle.

=========== ========== =========== ============
Transfer    Sampled in Wait states Completes in
=========== ========== =========== ============
Write       A          1           A + 1
Read        A          1           A + 1
=========== ========== =========== ============

A read returns the register values of the cycle in which it is sampled, the cycle before the one in which ``apb_pready`` is high. A write is checked against the state of the cycle in which it is sampled and takes effect, exactly once, with the edge ending that cycle. Transfers from one requester are therefore sampled at least three cycles apart. ``apb_pstrb`` selects the bytes of a write, and bytes with a clear strobe keep their value, so a write to CONTROL sets ENABLE or requests a commit only with byte 0 strobed. Unmapped addresses and addresses with bits 1:0 set return PSLVERR, and read data is zero then. Reserved bits read as zero, and writes to them are ignored. Writes to read-only registers are ignored and return no error. ``apb_pprot`` is ignored.

Register map
------------

The registers are listed below. The staging registers read back the staging copy, and the ACTIVE registers at offset 0x40 above them read the active copy.

======= ================== ==== ======= ========================================================
Address Name               Type Reset   Fields
======= ================== ==== ======= ========================================================
0x000   CONTROL            RW   0       0 ENABLE, 1 COMMIT (write 1 requests a commit, reads as COMMIT_PENDING)
0x004   STATUS             RO   0x6     0 COMMIT_PENDING, 1 EMPTY, 2 IDLE, 3 FILL_BANK
0x008   STICKY             W1C  0       5:0 sticky error bits (section 9)
0x00C   IRQ_ENABLE         RW   0       5:0 interrupt enables, one per sticky bit
0x010   EVENT_COUNT        RO   0       Events emitted, wrapping at 2^32
0x014   DISCARD_COUNT      RO   0       Closes discarded for spacing, wrapping at 2^32
0x018   CONFIG_ID          RO   param   7:0 TRACK_LINKS, 15:8 LINK_TRACKS, 23:16 OUTPUT_LINKS
0x020   LAST_EVENT         RO   0       15:0 event ID, 21:16 flags of the last emitted event
0x024   LAST_VERTEX        RO   0       26:0 vertex word of the last emitted event
0x028   LAST_SUM0          RO   0       18:0 sum0 of the last emitted event
0x02C   LAST_SUM1          RO   0       18:0 sum1 of the last emitted event
0x040   TRACK_SELECT       RW   0       3:0 QUALITY_MIN, 31:16 PT_MIN
0x044   PT_CAP             RW   0xFFFF  15:0 PT_CAP
0x048   WINDOW             RW   3       2:0 WINDOW, 1 to 4
0x04C   VERTEX_MIN_SUM     RW   1       18:0 VERTEX_MIN_SUM
0x050   OUTPUT_MODE        RW   0       2j + 1:2j OUTPUT_MODE of output link j
0x080   ACTIVE_SELECT      RO   0       Active copy of TRACK_SELECT
0x084   ACTIVE_PT_CAP      RO   0xFFFF  Active copy of PT_CAP
0x088   ACTIVE_WINDOW      RO   3       Active copy of WINDOW
0x08C   ACTIVE_MIN_SUM     RO   1       Active copy of VERTEX_MIN_SUM
0x090   ACTIVE_OUTPUT_MODE RO   0       Active copy of OUTPUT_MODE
======= ================== ==== ======= ========================================================

A write to WINDOW whose value in bits 2:0 is 0 or above 4, with byte 0 strobed, returns PSLVERR and changes nothing. STATUS.FILL_BANK shows the histogram bank that the arriving frames fill. It flips at every accept edge and is given for debug. EMPTY is high when no event is in flight, and IDLE as defined in section 6.1. ``irq`` is high while any STICKY bit with its IRQ_ENABLE bit set is high.

Control
-------

Setting ENABLE, which is a write that changes it from 0 to 1 with the edge ending cycle E, discards every open and pending frame, including a frame whose header is on the ports in cycle E or earlier, and each link then waits for a header on the ports in cycle E + 1 or later. The discard raises no flag. A word on the ports in cycle E raises no CAPACITY, RANGE or FRAMING flag, and pending frames that would be discarded as older with the edge ending E + 1 are discarded by the enable rule instead, without a flag. Framing errors found while ENABLE is clear set their sticky bit and flag the first accepted event, as below.

Errors and counters
===================

Error bits
----------

No error changes the schedule. The flag bits of the header and the STICKY bits share their numbers.

=== ================= ============================================================
Bit Name              Cause
=== ================= ============================================================
0   CAPACITY          A frame held more than LINK_TRACKS kept words, extra words discarded
1   RANGE             An object word was out of range and discarded
2   FRAMING           A frame was discarded (replaced, lost ``tlast`` or older pending ID)
3   DISCARD           A close was discarded for spacing
4   HIST_SATURATE     A partial bin of the event saturated
5   NO_VERTEX         The event has no vertex 0
=== ================= ============================================================

Event flags
-----------

The flags of an accepted event are formed as follows.

* CAPACITY and RANGE are set when any frame of the event had such a word.
* FRAMING is set when a frame was discarded as a framing error with an edge after the previous accept edge and at or before this event's accept edge. The first accepted event after reset counts from reset.
* DISCARD is set when a close was discarded for spacing after the previous accepted close and before this one.
* HIST_SATURATE and NO_VERTEX are set as in section 5.

Sticky bits and counters
------------------------

Every sticky bit and counter changes with one exact edge, listed below. Here t is the cycle in which the word that causes the change is on the ports, C the last-word cycle of the event, and L = 84. A sticky bit set with an edge stays one until a STICKY write with a one in that bit clears it. A clear and a set with the same edge leave the bit set.

================================ ================================================================
Change                           Edge
================================ ================================================================
CAPACITY, RANGE                  Edge ending t + 2, for every frame, closed or not
FRAMING, replaced or lost tlast  Edge ending t + 2, t the cycle of the new header
FRAMING, older pending ID        One edge after the discard, so the edge ending t + 3 when t is the ``tlast`` cycle of the newer frame
DISCARD and DISCARD_COUNT        Edge ending C + 4 of the discarded close
HIST_SATURATE, NO_VERTEX         Edge ending C + L of an emitted event that carries the flag
EVENT_COUNT and LAST registers   Edge ending C + L of every emitted event
================================ ================================================================

Meeting requests
================

When two requests meet on one resource or in one cycle, the outcome is as follows.

* Two tracks of one link in consecutive cycles hit one histogram word, or one bin. Both are added. The histogram performs one read-modify-write per cycle and per link with forwarding, so the order of arrival never matters.
* A header reaches the histogram stage while tracks of the same link's previous frame are still being added. Those additions are cancelled when they are in the same bank, which is the case for a frame that did not close, and land when the close flipped the bank in between.
* A COMMIT is pending and a close is accepted with the same edge. The commit applies with that edge and takes effect from the next event.
* A COMMIT write takes effect with the accept edge of a close. The commit is pending after that edge and applies at the next accept edge or when the block is idle.
* A staging write is sampled in the cycle whose edge applies a pending commit. The write is checked against the state of that cycle, so it returns PSLVERR and changes nothing.
* ENABLE is cleared by a write that takes effect with the edge ending cycle C. ENABLE is still set in cycle C, so the event closes. A write that takes effect with the edge ending C - 1 stops the close.
* A STICKY clear and a set of the same bit with one edge. The bit stays set.
* A register read while a counter or LAST register changes. The read returns the value of the cycle in which it is sampled.

Reset
=====

Both edges of ``rst_n`` pass a two-stage synchronizer, so the logic enters and leaves reset only at rising edges of ``clk``, and ``clk`` must run while ``rst_n`` is low. Edge k is the edge ending cycle k. A reset is certain when ``rst_n`` is low at two or more rising edges.

When ``rst_n`` is first sampled low at edge A, the logic works normally through edge A + 1 and enters reset with that edge, as if every register were loaded with its reset value there. The outputs behave normally through cycle A + 1 and show the reset state given below from cycle A + 2. Input words sampled at edges up to A + 1 are taken as usual, and those of events in flight are lost with them. An APB access that completes with the edge ending A + 1 or earlier completes normally, and a register that it wrote returns to its reset value with the edge ending A + 1. An access that has not completed by then sees ``apb_pready`` low from cycle A + 2. At power-on the outputs are unknown until edge A + 1 and show the reset state from cycle A + 2.

When ``rst_n`` is first sampled high at edge R, the logic works from edge R + 2. Input words sampled at edges from A + 2 to R + 1 are ignored, and no APB access completes after the edge ending A + 1 and before the edge ending R + 3. A reset empties the pipeline, loses every event in flight and returns every register to its reset value. The histogram RAMs are not cleared, and nothing of their contents can reach the output after reset.

While the logic is in reset, from cycle A + 2 to cycle R + 1, ``vertex_tvalid`` is low, ``apb_pready`` is low and input words are ignored. An APB access that is under way when the reset is released completes normally afterwards. Its read data are those of cycle R + 2, the first cycle out of reset, and ``apb_pready`` is high in cycle R + 3, so the access completes with the edge ending R + 3. After release each link discards words until its next header word, and ENABLE is clear.

Every output port changes only just after a rising edge of ``clk``, also at a reset, and its timing is checked at that edge. The layout sign-off times the path from the synchronizer through the clear of an output flop to the port like any other output path. A neighbouring block on the same clock that keeps running while this block alone is reset therefore takes each word whole or not at all, and sees one value of each handshake signal at every edge. A vertex frame whose header leaves in cycle A + 1 is cut by the reset. Every correlator on the output links then keeps that frame open on its vertex link, and the next header after release ends it as a lost ``tlast`` and raises FRAMING in that correlator.
