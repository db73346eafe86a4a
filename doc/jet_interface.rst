=============================================================
Fusilier-PF jet and missing-energy engine interface datasheet
=============================================================

.. sectnum::

Overview
========

The jet and missing-energy engine takes the output frames of REGIONS correlators, one a detector region, on REGIONS region links. Of every region it keeps up to KEPT candidates, converts their coordinates to global ones, builds up to 10 seeded-cone jets over the whole detector, and computes the missing transverse momentum of the kept candidates (MET), their scalar pT sum, the scalar sum of jet pT (HT) and the missing transverse momentum of the jets (MHT). Each event's result leaves on one output link as a frame of 3 to 13 words.

A new event can start every 63 cycles. The last word of every event's result frame leaves exactly L = 196 cycles after the last input word of that event, whatever the occupancy, configuration or errors. The output link has no ``tready``. The region links have a ``tready``, which is high whenever the block is out of reset, so the correlator's output drop rule can act on this sink only through a reset of this block (section 13).

The block runs on one clock (``clk``, 425 MHz) and one active-low reset (``rst_n``), which may change at any time and is synchronized inside (section 13). The APB port is synchronous to ``clk``. There is one clock domain and one reset domain. The top level is ``fu_jet_top``. It builds and runs without the correlator and the vertex finder.

This document specifies everything that can be seen at the ports of ``fu_jet_top``. A bit-exact model can be written from it alone. Cycle numbers count clock cycles, and "the edge ending cycle X" is the rising edge of ``clk`` at the end of cycle X. A register changed by that edge shows its new value from cycle X + 1. Division and shifts of signed values round toward minus infinity (floor) unless a rule says otherwise.

Ports
=====

The ports of ``fu_jet_top`` are listed below. Region r of a packed bus occupies bits 64r + 63 to 64r of its data bus and bit r of its valid, last and ready buses.

================== ========= ================= ==================================================
Port               Direction Width             Description
================== ========= ================= ==================================================
clk                in        1                 Clock, 425 MHz
rst_n              in        1                 Reset, active low, may change at any time, synchronized inside
region_tdata       in        64 x REGIONS      Region link words
region_tvalid      in        REGIONS           Region link word valid
region_tlast       in        REGIONS           Last word of a region frame
region_tready      out       REGIONS           High whenever the logic is out of reset
jet_tdata          out       64                Result frame words
jet_tvalid         out       1                 Result frame word valid
jet_tlast          out       1                 Last word of a result frame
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

The sizes are parameters of ``fu_jet_top``. The defaults below are the product.

============= ======= =============================================================
Parameter     Default Meaning
============= ======= =============================================================
REGIONS       18      Region links, 2 to 24
KEPT          8       Candidates kept per region and event, 1 to 8
============= ======= =============================================================

The number of jets (10), the examination limit (SEED_EXAMINE, 48) and the frame capacity (32 candidate words) are fixed. A word is taken on a region link in every cycle in which ``region_tvalid`` and ``region_tready`` are both high. ``region_tready`` is the output of the reset synchronizer's second flop, so it is the same on every link and changes only just after a rising edge of ``clk``.

Region links
============

Frames
------

Every region link carries the output frames of one correlator unchanged. A frame is one header word followed by zero or more candidate words, with ``tlast`` on the last word. Bit 63 is one in every header word and zero in every candidate word. Gaps of any length may appear between the words of a frame. The links are independent, and the words of one event may arrive on different links in different cycles.

The header word fields that the block reads are listed below. Every other header bit is ignored.

====== =========== ==================================================
Bits   Field       Meaning
====== =========== ==================================================
63     header      Always 1
33:25  flags       The correlator's event error flags
24:19  count       Candidate words that follow
15:0   event_id    Event ID
====== =========== ==================================================

The candidate word fields are listed below. pT is unsigned with a 0.25 GeV LSB. eta and phi are 10-bit two's complement values in the region's own frame, with an LSB of pi/720. The weight and index fields are ignored.

====== =========== ==================================================
Bits   Field       Meaning
====== =========== ==================================================
63     header      Always 0
62:53  reserved    Must be zero
52:47  index       Ignored
46:44  type        0 charged hadron, 1 electron, 2 muon, 3 photon, 4 neutral hadron
43:36  weight      Ignored
35:26  phi         Region-local phi, two's complement
25:16  eta         Region-local eta, two's complement
15:0   pt          pT, unsigned
====== =========== ==================================================

Input contract
--------------

A source that keeps the rules below gets every event processed. The block checks each rule, and section 11 gives what it does when one is broken.

* Every enabled region's link sends one frame per event, with the same event ID on all links.
* No link starts the frame of event k+1 before every enabled link has ended its frame of event k.
* The cycle C_k in which the last word of event k is on the input ports, over all enabled links, is at least 63 cycles after C_(k-1).
* No frame holds more than 32 candidate words, the count field equals the number of candidate words, the candidates are in non-increasing pT, and no field is out of range.

Framing
=======

Frame tracking
--------------

Frames are tracked on every link, whether or not its region is enabled. Each link keeps at most one frame, which is either open (its header has arrived and its ``tlast`` has not) or pending (complete and not yet closed). A word on the ports in cycle t is handled in cycle t + 1. The link states change with the edge ending cycle t + 1, so a frame whose ``tlast`` is on the ports in cycle t is pending from cycle t + 2.

* A header word on a link with no frame opens a frame with its event ID.
* A header word on a link that holds a pending frame discards the pending frame and opens a new one. This is a replaced frame.
* A header word on a link that holds an open frame discards the open frame and opens a new one. This is a lost ``tlast``.
* A candidate word in an open frame belongs to it. A word with ``tlast`` makes the frame pending.
* A candidate word on a link with no frame, or with a pending frame, is discarded without a flag.

Replaced frames and lost ``tlast`` are framing errors (section 11). After reset, and after ENABLE is set, every link holds no frame and waits for its next header.

Checks within a frame
---------------------

The candidate words of a frame are numbered from 0 in the order received. The block checks them as follows.

* A candidate word is out of range when a reserved bit (62:53) is set, when its type is above 4, or when its eta or phi equals -512 (10'h200). It is discarded and flags RANGE.
* The first 32 candidate words that pass the range check are accepted. Further words that pass it are discarded and flag CAPACITY.
* A candidate word after the first of its frame whose pT is greater than the pT of the candidate word before it flags ORDER. Every candidate word of the frame takes part, whether accepted or not. The frame is still used.
* When the frame's ``tlast`` arrives, a count field that differs from the number of candidate words received (accepted, out of range and over capacity) flags FRAMING. The frame is still used.
* A header whose flags field ANDed with REGION_FLAG_MASK is not zero flags REGION_FLAG. The frame is still used.

The RANGE, CAPACITY, ORDER, count and REGION_FLAG findings are recorded for the frame and become event flags of the event that takes the frame, when its region is enabled for that event.

Older pending frames
--------------------

Event IDs are compared modulo 65,536. ID a is older than ID b when (b - a) mod 65,536 lies in 1 to 32,767. Only links of enabled regions take part in this rule, where enabled means set in REGION_ENABLE of the active copy (section 8) in the cycle of the comparison. The newest pending ID N is found by a fixed tree of pairwise selections over the enabled links. At the first level the pending IDs of links 2i and 2i + 1 are paired. At every level a pair gives its right-hand ID when both are present and the left-hand one is older than it, its left-hand ID when it is present otherwise, and its right-hand ID when only that one is present. An entry without a partner passes to the next level unchanged. A link whose region is disabled, or that holds no pending frame, is not present. When the pending IDs lie within a span of 32,767, N is simply the newest of them.

In every cycle X in which the pending frames of enabled links do not all hold one ID, every pending frame of an enabled link whose ID is older than N is discarded with the edge ending X. This is a framing error. Pending states are those of cycle X, so a frame that became pending with the edge ending t + 1 takes part from cycle t + 2, and an older frame is discarded with the edge ending t + 2. Pending frames of disabled links are never discarded by this rule.

Event close
-----------

An event closes when REGION_ENABLE of the active copy is not zero, every enabled link holds a pending frame, all these frames hold one event ID, and ENABLE is set, in cycle C, where ENABLE and REGION_ENABLE are those of cycle C. C is the cycle of the last word on the ports that completed the set, whose frame is pending from cycle C + 2. When a commit rather than a word completes the set, C is the first cycle after the commit edge, so REGION_ENABLE of cycle C is the new active copy. Such a commit applies at an accept edge, so that close is always discarded for spacing. No event closes while REGION_ENABLE is zero. The close takes, with the edge ending C + 2, the pending frame of every enabled link and the pending frame of every disabled link that holds the same event ID. Those links then hold no frame, and any word on the ports from cycle C + 1 on belongs to the next frames. The pending frame of a disabled link with another ID stays pending. A header on another enabled link in cycle C replaces that link's pending frame at once, so the set is not complete and no close happens.

The close is accepted, or discarded for spacing, with the edge ending C + 3, which is called the accept edge when the close is accepted. A close is discarded when C is less than 63 cycles after the C of the previous accepted close. The first close after reset is never discarded this way. The spacing counts across periods with ENABLE clear. A discarded close produces no output frame, and the candidates of its frames are never used.

While ENABLE is clear in cycle C the frames stay pending and no close happens. A later header replaces them as usual.

Kept candidates
===============

Keeping rule
------------

The store stage of a word on the ports in cycle t is cycle t + 3. There the block applies the keeping rule with the active copy of the configuration of cycle t + 3. An accepted candidate word is kept when its type bit is set in TYPE_MASK, its pT is at least CANDIDATE_PT_MIN in unsigned comparison, and fewer than KEPT candidates of its frame have been kept. The kept candidates of a region are numbered by position 0 to KEPT - 1 in the order received. Every word of event k on an enabled link reaches the store stage at or before C + 3, and every word of the next frames on enabled links at or after C + 4. Candidates kept from a frame that is later discarded, replaced or taken by a discarded close are never used.

Only a frame on a disabled link can be open or pending across an accept edge. Such a frame keeps its candidates across the edge, so when a commit at that edge enables its region and a later close takes the frame, the event uses every candidate the frame kept, before and after the edge.

The kept candidates of an accepted event are those of the frames it takes from enabled regions. A region that is disabled for the event contributes no candidate, even when its frame had the event's ID. The region enable mask of an event is REGION_ENABLE of the active copy of cycle C + 3, before a commit that applies at that edge. At most REGIONS x KEPT candidates (144 at the default size) are kept per event, and all that follows uses them only.

Global coordinates
------------------

A kept candidate of region r gets global coordinates at the store stage, from the active copy of cycle t + 3.

* eta_g = eta + ETA_OFFSET[r], with eta sign-extended and the sum taken modulo 4,096 as a 12-bit two's complement value. Offsets are meant to keep every sum within -2,048 to 2,047. A sum outside that range wraps and is not flagged.
* phi_g = (phi + PHI_OFFSET[r]) mod 1,440, with phi signed, so phi_g lies in 0 to 1,439. The phi LSB is pi/720, so 1,440 steps make a full turn.

Order of the kept candidates
----------------------------

The examination order of an event's kept candidates is formed by repeatedly taking, among the next untaken kept candidate of every enabled region (in position order within a region), the one with the highest pT, and at equal pT the one of the lowest region number. When every frame is sorted by non-increasing pT, as the input contract asks, this is the order by pT, descending, then region, then position. A frame that flags ORDER is still taken in position order, so the examination order is then not sorted.

Jets
====

Cone test
---------

A kept candidate c lies in the cone of a seed s when dR^2 = d_eta^2 + d_phi^2 < CONE_R2, with

* d_eta = eta_g(c) - eta_g(s), a signed difference of 13 bits,
* d_phi = phi_g(c) - phi_g(s), wrapped into -720 to 719 by adding or subtracting 1,440.

Because CONE_R2 is at most 16,129, only abs(d_eta) and abs(d_phi) below 128 can pass. A candidate with abs(d_eta) >= 128 or abs(d_phi) >= 128 lies in no cone, and otherwise the sum of squares is compared exactly. CONE_R2 is at least 1, so a candidate lies in its own cone.

Seeds
-----

Seeds are chosen from the first SEED_EXAMINE (48) candidates of the examination order. They are examined one by one, in that order. Examination stops at the first candidate whose pT is below SEED_PT_MIN, or after 48 candidates, or when no candidate is left. An examined candidate becomes the next seed when fewer than 10 seeds exist and it lies in the cone of no earlier seed. Seeds are numbered 0 to 9 in the order they are made.

The event flags SEED_LIMIT when 48 candidates were examined, all with pT of at least SEED_PT_MIN, fewer than 10 seeds exist after them, and the 49th candidate of the examination order exists and has pT of at least SEED_PT_MIN. Only then can the jets differ from those of the iterative seeded cone described below.

Jets
----

Every seed makes one jet. Every kept candidate, examined or not, joins the jet of the first seed, in seed order, whose cone holds it. A candidate that no cone holds joins no jet. A seed joins its own jet, because no earlier seed's cone holds it. The jet's eta_g and phi_g are its seed's. Its pT is the sum of its constituents' pT, saturating at 65,535, and the jet flags SATURATE when the exact sum exceeds 65,535. Its constituent count is the number of candidates that joined it, 1 to REGIONS x KEPT.

When SEED_LIMIT is not flagged and every frame is sorted, these are exactly the jets of the iterative seeded cone on the same kept candidates: take the highest remaining candidate (in the examination order) with pT of at least SEED_PT_MIN as a seed, remove every remaining candidate in its cone into its jet, and repeat until 10 jets exist or no such candidate remains.

Sums
====

Trigonometric table
-------------------

TRIG has 361 entries of 16 bits. Entry k is round(32,768 x cos(k x pi / 720)), with halves rounded away from zero, for k = 0 to 360. Entry 0 is 32,768, entry 180 is 23,170 and entry 360 is 0. The table is a constant in the RTL, written by ``rtl/gen/fu_jet_trig.py``.

The signed cosine and sine of a global phi p (0 to 1,439) come from the table by quadrant, with q = 0 for p < 360, 1 for p < 720, 2 for p < 1,080 and 3 otherwise, and k = p - 360q.

===== =============== ===============
q     cos(p)          sin(p)
===== =============== ===============
0     +TRIG[k]        +TRIG[360 - k]
1     -TRIG[360 - k]  +TRIG[k]
2     -TRIG[k]        -TRIG[360 - k]
3     +TRIG[360 - k]  -TRIG[k]
===== =============== ===============

Vector sums
-----------

For a set of objects with pT values pt_i and global phi p_i, the raw sums are the exact integers

* SX = sum(pt_i x cos(p_i)) and SY = sum(pt_i x sin(p_i)),

in units of 0.25 GeV / 32,768. The missing vector in units of 0.25 GeV / 16 is

* X = floor(-SX / 2^11) and Y = floor(-SY / 2^11),

each clamped to -2^21 to 2^21 - 1. A component that is clamped flags SATURATE.

MET uses every kept candidate of the event with its pT and phi_g. MHT uses every jet with pT of at least HT_JET_PT_MIN and abs(eta_g) of at most HT_ETA_MAX, with the jet's saturated pT and its phi_g.

Magnitude and angle
-------------------

Magnitude and angle of (X, Y) come from a CORDIC in vectoring mode with N = 12 iterations, exactly as follows. When X and Y are both zero the magnitude and the angle are zero. Otherwise

* x_0 = abs(X), y_0 = abs(Y), z_0 = 0.
* For i = 0 to 11: when y_i >= 0, x_(i+1) = x_i + (y_i >> i), y_(i+1) = y_i - (x_i >> i) and z_(i+1) = z_i + A_i. Otherwise x_(i+1) = x_i - (y_i >> i), y_(i+1) = y_i + (x_i >> i) and z_(i+1) = z_i - A_i. The shifts are arithmetic (floor).
* A_i = round(atan(2^-i) x 720 / pi x 64), the angle in units of 1/64 phi step: 11520, 6801, 3593, 1824, 916, 458, 229, 115, 57, 29, 14, 7.
* The magnitude is m = (x_12 x 39,797 + 2^19) >> 20 in the 0.25 GeV LSB, which removes the CORDIC gain (39,797 = round(2^16 / 1.6467602)) and the four fraction bits. It saturates at 65,535, and saturation flags SATURATE.
* The first-quadrant angle is t = (z_12 + 32) >> 6, clamped to 0 to 360.
* The angle is t when X >= 0 and Y >= 0, 720 - t when X < 0 and Y >= 0, 720 + t when X < 0 and Y < 0, and 1,440 - t when X >= 0 and Y < 0. An angle of 1,440 becomes 0.

Every intermediate value is exact: x fits 24 bits unsigned, y 24 bits signed and z 16 bits signed.

Scalar sums
-----------

* The scalar sum is the sum of the pT of every kept candidate, saturating at 65,535.
* HT is the sum of the saturated pT of every jet with pT of at least HT_JET_PT_MIN and abs(eta_g) of at most HT_ETA_MAX, saturating at 65,535.

A scalar sum or HT whose exact value exceeds 65,535 flags SATURATE. The absolute value abs(eta_g) of -2,048 is 2,048.

Configuration
=============

Staging and active copies
-------------------------

The configuration fields (TYPE_MASK, CANDIDATE_PT_MIN, SEED_PT_MIN, CONE_R2, HT_JET_PT_MIN, HT_ETA_MAX, REGION_ENABLE, REGION_FLAG_MASK, and ETA_OFFSET and PHI_OFFSET of every region) have a staging copy, written by APB, and an active copy, which the datapath reads. Writing CONTROL.COMMIT with one requests a commit. The commit copies the whole staging copy into the active copy with one edge, and COMMIT_PENDING then clears.

A commit requested by a write that takes effect with the edge ending cycle W (section 10.1) is pending from cycle W + 1. It applies with the first edge ending a cycle X > W in which either a close is accepted (X = C + 3) or the block is idle. The block is idle in cycle X when ENABLE is clear in cycles X - 3 to X and no event is in flight. A commit that sets REGION_ENABLE to zero while ENABLE is set stops every close, so no later commit can apply at an accept edge. Software then clears ENABLE, waits for IDLE, commits the new mask and sets ENABLE again, which discards every frame. An event is in flight from its accept edge to the edge ending C + L.

While a commit is pending, a write to a staging register returns PSLVERR and changes nothing, whatever its strobes. A second COMMIT write while one is pending is accepted and has no further effect, and so is a COMMIT write that takes effect with the edge at which the pending commit applies, which leaves nothing pending.

Which copy an event uses
------------------------

An event uses one active copy from its first candidate to its output, the copy in force while its frames reached the store stage. That is the copy made active at the previous accepted close, or by an idle commit before ENABLE was set.

* TYPE_MASK, CANDIDATE_PT_MIN, ETA_OFFSET and PHI_OFFSET are applied at the store stage, cycle t + 3 for a word in cycle t, with the active copy of that cycle.
* REGION_FLAG_MASK is applied to a header in cycle t + 1, the cycle in which the header is handled, with the active copy of that cycle.
* REGION_ENABLE gates the close condition and the older-ID rule in the cycle in which they are evaluated, and the event's enable mask is taken at its accept edge.
* SEED_PT_MIN, CONE_R2, HT_JET_PT_MIN, HT_ETA_MAX and the enable mask are captured for the event at its accept edge from the active copy of cycle C + 3, before a commit that applies at that edge.

A commit that applies at event k's accept edge therefore takes effect from event k + 1 on. Because a commit applies only at an accept edge or while the block is idle, and the block is never idle in cycles C + 1 to C + 3 of a close, REGION_ENABLE in cycle C, which decided the close, equals the event's enable mask.

Result link
===========

Result frame
------------

Every accepted event produces one result frame of 3 + J words, where J (0 to 10) is the number of jets: the header word, sums word 0, sums word 1, and one word per jet in descending jet pT, with equal jet pT in seed order. ``jet_tlast`` is on the last word. The words leave in consecutive cycles, and the last one in cycle C + L, so the header leaves in cycle C + L - 2 - J. ``jet_tvalid`` is high in exactly these cycles. Because accepted closes are at least 63 cycles apart, frames never overlap and ``jet_tvalid`` is low between them.

The header word is listed below. Every bit not listed is zero.

====== =========== ==================================================
Bits   Field       Meaning
====== =========== ==================================================
63     header      Always 1
35:28  kept        Kept candidates of the event, 0 to REGIONS x KEPT
27:20  flags       Event error flags (section 11)
19:16  jets        Jet count J, 0 to 10
15:0   event_id    Event ID of the frames
====== =========== ==================================================

The sums words are listed below. Bit 63 is zero and every bit not listed is zero. Angles are global phi steps, 0 to 1,439.

=========== ====== =========== ==================================================
Word        Bits   Field       Meaning
=========== ====== =========== ==================================================
Sums word 0 15:0   met         MET magnitude, 0.25 GeV LSB
Sums word 0 26:16  met_phi     MET angle
Sums word 0 47:32  scalar_sum  Scalar sum of the kept candidates' pT
Sums word 1 15:0   mht         MHT magnitude, 0.25 GeV LSB
Sums word 1 26:16  mht_phi     MHT angle
Sums word 1 47:32  ht          HT
=========== ====== =========== ==================================================

The jet word is listed below. Bit 63 is zero and every bit not listed is zero.

====== ============= ==================================================
Bits   Field         Meaning
====== ============= ==================================================
15:0   pt            Jet pT, saturated, 0.25 GeV LSB
27:16  eta           Seed eta_g, 12-bit two's complement
38:28  phi           Seed phi_g, 0 to 1,439
46:39  constituents  Candidates in the jet, 1 to REGIONS x KEPT
50:47  seed          Seed number, 0 to 9
====== ============= ==================================================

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

A read returns the register values of the cycle in which it is sampled, the cycle before the one in which ``apb_pready`` is high. A write is checked against the state of the cycle in which it is sampled and takes effect, exactly once, with the edge ending that cycle. Transfers from one requester are therefore sampled at least three cycles apart. ``apb_pstrb`` selects the bytes of a write, and bytes with a clear strobe keep their value, so a write to CONTROL sets ENABLE or requests a commit only with byte 0 strobed. Unmapped addresses, addresses with bits 1:0 set and region registers of regions at or above REGIONS return PSLVERR, and read data is zero then. Reserved bits read as zero, and writes to them are ignored. Writes to read-only registers are ignored and return no error. ``apb_pprot`` is ignored.

Register map
------------

The registers are listed below. The staging registers read back the staging copy, and the ACTIVE registers at offset 0x100 above them read the active copy. REGION_OFFSET[r] is at 0x080 + 4r and its active copy at 0x180 + 4r, for r = 0 to REGIONS - 1.

======= ==================== ==== ========= ========================================================
Address Name                 Type Reset     Fields
======= ==================== ==== ========= ========================================================
0x000   CONTROL              RW   0         0 ENABLE, 1 COMMIT (write 1 requests a commit, reads as COMMIT_PENDING)
0x004   STATUS               RO   0x6       0 COMMIT_PENDING, 1 EMPTY, 2 IDLE, 4:3 FILL_BANK
0x008   STICKY               W1C  0         7:0 sticky error bits (section 11)
0x00C   IRQ_ENABLE           RW   0         7:0 interrupt enables, one per sticky bit
0x010   EVENT_COUNT          RO   0         Events emitted, wrapping at 2^32
0x014   DISCARD_COUNT        RO   0         Closes discarded for spacing, wrapping at 2^32
0x018   CONFIG_ID            RO   param     7:0 REGIONS, 15:8 KEPT, 23:16 jets (10), 31:24 SEED_EXAMINE (48)
0x020   LAST_EVENT           RO   0         15:0 event ID, 19:16 jet count, 27:20 flags of the last emitted event
0x024   LAST_MET             RO   0         15:0 MET, 26:16 MET angle of the last emitted event
0x028   LAST_HT              RO   0         15:0 HT of the last emitted event
0x040   TYPE_MASK            RW   0x1F      4:0 TYPE_MASK, one bit per candidate type
0x044   CANDIDATE_PT_MIN     RW   0         15:0 CANDIDATE_PT_MIN
0x048   SEED_PT_MIN          RW   0x14      15:0 SEED_PT_MIN
0x04C   CONE_R2              RW   8403      13:0 CONE_R2, 1 to 16,129
0x050   HT_JET_PT_MIN        RW   0x78      15:0 HT_JET_PT_MIN
0x054   HT_ETA_MAX           RW   0x800     11:0 HT_ETA_MAX
0x058   REGION_ENABLE        RW   all ones  REGIONS - 1:0 REGION_ENABLE, one bit per region
0x05C   REGION_FLAG_MASK     RW   0x017     8:0 REGION_FLAG_MASK, one bit per correlator flag
0x080   REGION_OFFSET[r]     RW   0         11:0 ETA_OFFSET[r] (two's complement), 26:16 PHI_OFFSET[r], 0 to 1,439
0x140   ACTIVE_TYPE_MASK     RO   0x1F      Active copy of TYPE_MASK
0x144   ACTIVE_CAND_PT_MIN   RO   0         Active copy of CANDIDATE_PT_MIN
0x148   ACTIVE_SEED_PT_MIN   RO   0x14      Active copy of SEED_PT_MIN
0x14C   ACTIVE_CONE_R2       RO   8403      Active copy of CONE_R2
0x150   ACTIVE_HT_JET_PT_MIN RO   0x78      Active copy of HT_JET_PT_MIN
0x154   ACTIVE_HT_ETA_MAX    RO   0x800     Active copy of HT_ETA_MAX
0x158   ACTIVE_REGION_ENABLE RO   all ones  Active copy of REGION_ENABLE
0x15C   ACTIVE_FLAG_MASK     RO   0x017     Active copy of REGION_FLAG_MASK
0x180   ACTIVE_OFFSET[r]     RO   0         Active copy of REGION_OFFSET[r]
======= ==================== ==== ========= ========================================================

The reset value of REGION_FLAG_MASK selects the correlator's CAPACITY, RANGE, FRAMING and DISCARD flags (bits 0, 1, 2 and 4), which report faults, and leaves out MODE, NO_VERTEX, NEUTRAL_TRUNC, CANDIDATE_TRUNC and PUPPI_SATURATE, which full or routine events raise. A write to CONE_R2 with byte 0 or byte 1 strobed whose resulting value lies outside 1 to 16,129, or a write to REGION_OFFSET with byte 2 or byte 3 strobed whose resulting PHI_OFFSET is above 1,439, returns PSLVERR and changes nothing.

STATUS.FILL_BANK shows the store bank that arriving frames fill. It advances by one, modulo 4, at every accept edge and is given for debug. EMPTY is high when no event is in flight, and IDLE as defined in section 8.1. ``irq`` is high while any STICKY bit with its IRQ_ENABLE bit set is high.

Control
-------

Setting ENABLE, which is a write that changes it from 0 to 1 with the edge ending cycle E, discards every open and pending frame, including a frame whose header is on the ports in cycle E or earlier, and each link then waits for a header on the ports in cycle E + 1 or later. The discard raises no flag. A word on the ports in cycle E raises no CAPACITY, RANGE, ORDER, REGION_FLAG or FRAMING flag, and pending frames that would be discarded as older with the edge ending E + 1 are discarded by the enable rule instead, without a flag. Errors found while ENABLE is clear set their sticky bits, and a FRAMING discard then flags the first accepted event, as below.

Errors and counters
===================

Error bits
----------

No error changes the schedule or the latency. The flag bits of the header and the STICKY bits share their numbers.

=== ================= ============================================================
Bit Name              Cause
=== ================= ============================================================
0   CAPACITY          A frame held more than 32 accepted candidate words, extra words discarded
1   RANGE             A candidate word was out of range and discarded
2   FRAMING           A frame was discarded (replaced, lost ``tlast`` or older pending ID), or a frame's count field differed from its candidate words
3   DISCARD           A close was discarded for spacing
4   ORDER             A candidate's pT was above the one before it in its frame
5   REGION_FLAG       A header carried a correlator flag selected by REGION_FLAG_MASK
6   SEED_LIMIT        The examination limit was reached while seeds were free (section 6.2)
7   SATURATE          A jet pT, the scalar sum, HT, or a component or magnitude of MET or MHT saturated
=== ================= ============================================================

Event flags
-----------

The flags of an accepted event are formed as follows.

* CAPACITY, RANGE, ORDER and REGION_FLAG are set when any frame that the event takes from an enabled region had such a finding. FRAMING is set when such a frame had a count mismatch.
* FRAMING is also set when a frame on any link was discarded as a framing error with an edge after the previous accept edge and at or before this event's accept edge. The first accepted event after reset counts from reset.
* DISCARD is set when a close was discarded for spacing after the previous accepted close and before this one.
* SEED_LIMIT and SATURATE are set as in sections 6 and 7.

Sticky bits and counters
------------------------

Every sticky bit and counter changes with one exact edge, listed below. Here t is the cycle in which the word that causes the change is on the ports, C the last-word cycle of the event, and L = 196. A sticky bit set with an edge stays one until a STICKY write with a one in that bit clears it. A clear and a set with the same edge leave the bit set. Findings within a frame set their sticky bits on every link, for every frame, closed or not, and whether or not the region is enabled.

================================== ================================================================
Change                             Edge
================================== ================================================================
CAPACITY, RANGE, ORDER             Edge ending t + 2
REGION_FLAG                        Edge ending t + 2, t the cycle of the header
FRAMING, count mismatch            Edge ending t + 2, t the cycle of the ``tlast`` word
FRAMING, replaced or lost tlast    Edge ending t + 2, t the cycle of the new header
FRAMING, older pending ID          One edge after the discard, so the edge ending t + 3 when t is the ``tlast`` cycle of the newer frame
DISCARD and DISCARD_COUNT          Edge ending C + 4 of the discarded close
SEED_LIMIT, SATURATE               Edge ending C + L of an emitted event that carries the flag
EVENT_COUNT and LAST registers     Edge ending C + L of every emitted event
================================== ================================================================

Meeting requests
================

When two requests meet on one resource or in one cycle, the outcome is as follows.

* Candidates of several regions reach the store stage in one cycle. Each region has its own store, so all are written.
* A header reaches the store stage while the same link's previous frame is pending or was taken by a close. The header resets its region's kept count in the fill bank of its cycle. When the close was accepted in between, the fill bank has already advanced, so the previous frame's candidates stay with their event.
* A header reaches the store stage in the cycle of an accept edge, which happens for a header on a disabled link in cycle C. It clears its region's kept count in the old fill bank. Its frame's candidates reach the store stage from cycle C + 4 on and go to the new fill bank from position 0, whose kept counts the accept edge clears on every region.
* A COMMIT is pending and a close is accepted with the same edge. The commit applies with that edge and takes effect from the next event.
* A COMMIT write takes effect with the accept edge of a close. The commit is pending after that edge and applies at the next accept edge or when the block is idle.
* A staging write is sampled in the cycle whose edge applies a pending commit. The write is checked against the state of that cycle, so it returns PSLVERR and changes nothing.
* A commit changes REGION_ENABLE while a frame of an affected region is open or pending. Frames are tracked on every link, so nothing is lost or flagged. A newly enabled region that holds a pending frame takes part in the close condition and the older-ID rule from the cycle after the commit edge. A newly disabled region stops taking part from that cycle.
* ENABLE is cleared by a write that takes effect with the edge ending cycle C. ENABLE is still set in cycle C, so the event closes. A write that takes effect with the edge ending C - 1 stops the close.
* A STICKY clear and a set of the same bit with one edge. The bit stays set.
* A register read in the cycle whose edge changes a counter, a LAST register or STATUS. The read returns the value of the cycle in which it is sampled, before the change.

Reset
=====

Both edges of ``rst_n`` pass a two-stage synchronizer, so the logic enters and leaves reset only at rising edges of ``clk``, and ``clk`` must run while ``rst_n`` is low. Edge k is the edge ending cycle k. A reset is certain when ``rst_n`` is low at two or more rising edges.

When ``rst_n`` is first sampled low at edge A, the logic works normally through edge A + 1 and enters reset with that edge, as if every register were loaded with its reset value there. The outputs behave normally through cycle A + 1 and show the reset state given below from cycle A + 2. ``region_tready`` is high through cycle A + 1 and low from cycle A + 2, so a region word presented in cycle A + 1 is transferred with the edge ending A + 1. Region words taken up to that edge are handled as usual, and those of events in flight are lost with them. An APB access that completes with the edge ending A + 1 or earlier completes normally, and a register that it wrote returns to its reset value with the edge ending A + 1. An access that has not completed by then sees ``apb_pready`` low from cycle A + 2. At power-on the outputs are unknown until edge A + 1 and show the reset state from cycle A + 2.

When ``rst_n`` is first sampled high at edge R, the logic works from edge R + 2. ``region_tready`` is high again from cycle R + 2, the cycle that ends with edge R + 2, so no region word is taken while the logic behind the port is in reset. No APB access completes after the edge ending A + 1 and before the edge ending R + 3. A reset empties the pipeline, loses every event in flight and returns every register to its reset value. The store RAMs are not cleared, and nothing of their contents can reach the output after reset, because every accepted close clears the kept counts of its new fill bank and every header clears its region's count.

While the logic is in reset, from cycle A + 2 to cycle R + 1, ``jet_tvalid`` is low, ``apb_pready`` is low and ``region_tready`` is low. An APB access that is under way when the reset is released completes normally afterwards. Its read data are those of cycle R + 2, the first cycle out of reset, and ``apb_pready`` is high in cycle R + 3, so the access completes with the edge ending R + 3. After release each link discards words until its next header word, and ENABLE is clear.

Every output port changes only just after a rising edge of ``clk``, also at a reset, and its timing is checked at that edge. The layout sign-off times the path from the synchronizer through the clear of an output flop to the port like any other output path. A neighbouring block on the same clock that keeps running while this block alone is reset therefore takes each word whole or not at all, and sees one value of each handshake signal at every edge. A correlator that feeds a region link sees its ``out_tready`` fall just after the edge ending A + 1. The word transferred at that edge is retired once, and the correlator holds the words after it under its drop rule until ``region_tready`` rises in cycle R + 2.
