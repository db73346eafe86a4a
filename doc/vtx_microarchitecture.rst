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
fu_vtx_merge    Lockstep readout of the event's bank on every link and five pipelined adder trees, 5 global bins per cycle
fu_vtx_peak     Window sums, the peak test and the running top two, 5 positions per cycle
fu_vtx_centroid Reciprocal table and multiply for both vertices in turn
fu_vtx_out      Header and vertex word on every output link at C + L - 1 and C + L
fu_vtx_csr      APB registers, staging and active configuration, commit, status, counters and interrupt
=============== ============================================================================

Schedule
========

The table below gives the cycle of each step for an event whose last input word is on the ports in cycle C. A word on the ports in cycle t reaches the histogram stage in cycle t + 3.

==================== ============ ======================================================
Step                 Cycle        Signal
==================== ============ ======================================================
Pending set complete C + 2        Close taken from the frame trackers
Accept decision      C + 3        ``in_accept``, fill bank flips with the edge ending it
Close strobe         C + 4        ``in_close`` with the event descriptor
Last write lands     C + 5        Edge ending C + 5 at the latest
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
hist_saturate                       One flag per bank, set by a saturating update, cleared by a header in that bank
merge_group_*                       Group g of 5 global bins in cycle C + 11 + g, with the event descriptor and HIST_SATURATE
peak_*                              Strobe ``peak_done`` in C + 70, results held until the next strobe
centroid_*                          Strobe ``centroid_done`` in C + 78, results held until the next strobe
out_event_*                         High in C + 84 with the emitted event's ID, flags, vertex word and sums
csr_enable, csr_enable_set          ENABLE, and a strobe in cycle E + 1 when a write set ENABLE with the edge ending E
csr_* configuration                 The active copy
=================================== ==========================================================================
