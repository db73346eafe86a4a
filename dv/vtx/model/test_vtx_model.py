#!/usr/bin/env python3
# =============================================================================
# test_vtx_model.py
# Hand-worked self-tests of the vertex finder model
# =============================================================================

import os
import sys
import unittest
from fractions import Fraction

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fu_vtx_model as vm  # noqa: E402

LINKS = 18


# -----------------------------------------------------------------------------
# Word builders
# -----------------------------------------------------------------------------
def header(event_id):
    return (1 << 63) | event_id


def track(pt, z0, quality=15, eta=0, phi=0):
    return pt | ((eta & 0x3FF) << 16) | ((phi & 0x3FF) << 26) | ((z0 & 0x3FF) << 36) | (quality << 46)


def z0_of_bin(bin_index):
    return 4 * bin_index - 511


def histogram(entries):
    bins = [0] * 256
    for bin_index, value in entries.items():
        bins[bin_index] = value
    return bins


class Bench:
    """Steps VtxModel cycle by cycle with planned words and transfers."""

    def __init__(self, reset_cycles=4):
        self.model = vm.VtxModel()
        self.cycle = 0
        self.words = {}
        self.apb = {}
        self.outputs = {}
        self.expects = {}
        self.irq = {}
        self.reset_cycles = reset_cycles
        self.release = reset_cycles
        self.low = set()
        self.run_to(reset_cycles + 3)

    def word(self, cycle, link, data, last=0):
        self.words.setdefault(cycle, {})[link] = (data, last)

    def frame(self, first, link, event_id, tracks=(), last_cycle=None):
        """Header in first, tracks in the following cycles, tlast on the last word."""
        words = [header(event_id)] + list(tracks)
        for index, data in enumerate(words):
            self.word(first + index, link, data, int(index == len(words) - 1))
        return first + len(words) - 1

    def event(self, close, event_id, tracks_per_link=None, closing_link=0):
        """Frames on every link ending by close, link closing_link ending on it."""
        tracks_per_link = tracks_per_link or {}
        for link in range(LINKS):
            tracks = tracks_per_link.get(link, [])
            count = len(tracks) + 1
            first = close - count + 1 if link == closing_link else close - count - 1 - link % 3
            self.frame(first, link, event_id, tracks)

    def write(self, cycle, address, data, strobes=0xF):
        self.apb[cycle] = (True, address, data, strobes)

    def read(self, cycle, address):
        self.apb[cycle] = (False, address, 0, 0)

    def run_to(self, last):
        while self.cycle <= last:
            cycle = self.cycle
            rst_n = 0 if cycle < self.reset_cycles or cycle in self.low else 1
            outputs, irq, expect = self.model.step(cycle, rst_n, self.words.get(cycle, {}), self.apb.get(cycle))
            self.outputs[cycle] = outputs
            self.irq[cycle] = irq
            if cycle in self.apb:
                self.expects[cycle] = expect
            self.cycle += 1

    def output(self, cycle, link=0):
        entry = self.outputs.get(cycle, {}).get(link)
        return None if entry is None else entry[:2]

    def setup(self, fields):
        cycle = self.cycle + 1
        for address, value in fields.items():
            self.write(cycle, address, value)
            cycle += 3
        self.write(cycle, vm.CONTROL, vm.CONTROL_COMMIT)
        self.write(cycle + 4, vm.CONTROL, vm.CONTROL_ENABLE)
        self.run_to(cycle + 8)


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------
class ReciprocalTable(unittest.TestCase):
    def test_formula(self):
        for index in range(256):
            exact = Fraction(1 << 24, 2 * index + 513) + Fraction(1, 2)
            self.assertEqual(vm.RECIPROCAL[index], exact.numerator // exact.denominator)

    def test_datasheet_end_entries(self):
        self.assertEqual(vm.RECIPROCAL[0], 32704)
        self.assertEqual(vm.RECIPROCAL[255], 16400)
        self.assertTrue(all(value < 1 << 15 for value in vm.RECIPROCAL))


class EventIds(unittest.TestCase):
    def test_older(self):
        self.assertTrue(vm.id_older(5, 6))
        self.assertTrue(vm.id_older(0xFFFF, 0))
        self.assertFalse(vm.id_older(6, 5))
        self.assertTrue(vm.id_older(0, 32767))
        self.assertFalse(vm.id_older(0, 32768))
        self.assertFalse(vm.id_older(32768, 0))

    def test_newest_in_span(self):
        ids = [None] * LINKS
        ids[3], ids[11], ids[17] = 0xFFFE, 0x0002, 0x0001
        self.assertEqual(vm.newest_pending_id(ids), 0x0002)

    def test_tree_order(self):
        # 0x0000, 0x6000 and 0xC000: each is older than the next around the
        # circle, so only the tree's pairing decides. Links 0 and 1 pair
        # first and give 0x6000, which then meets 0xC000 from link 2 at the
        # top level and gives 0xC000.
        ids = [None] * LINKS
        ids[0], ids[1], ids[2] = 0x0000, 0x6000, 0xC000
        self.assertEqual(vm.newest_pending_id(ids), 0xC000)
        # With links 1 and 2 paired first, 0x6000 and 0xC000 give 0xC000,
        # and 0xC000 against 0x0000 at link 0... through the levels:
        ids = [None] * LINKS
        ids[1], ids[2], ids[3] = 0x0000, 0x6000, 0xC000
        # level 1: (0,1) -> 0x0000, (2,3) -> 0xC000; level 2: 0x0000 vs
        # 0xC000, 0xC000 is older than 0x0000, so the left one, 0x0000.
        self.assertEqual(vm.newest_pending_id(ids), 0x0000)

    def test_unpaired_passes(self):
        ids = [None] * LINKS
        ids[16], ids[17] = 7, 9
        self.assertEqual(vm.newest_pending_id(ids), 9)
        ids = [None] * LINKS
        ids[0] = 4
        self.assertEqual(vm.newest_pending_id(ids), 4)


class PeakSearch(unittest.TestCase):
    def test_review_window1_split(self):
        # Plan review V1: W = 1, bins 152 (120), 153 (200) and 60 (80)
        result = vm.find_vertices(histogram({152: 120, 153: 200, 60: 80}), 1, 1)
        self.assertEqual(result.valid, (1, 1))
        self.assertEqual(result.position, (153, 60))
        self.assertEqual(result.sums, (200, 80))
        # c(153) = 101.5 and c(60) = -270.5, halves round up
        self.assertEqual(result.z0, (102, -270))

    def test_review_case_window2(self):
        # S(152) = 320 is the peak, and S(59) = S(60) = 80 gives p = 59
        result = vm.find_vertices(histogram({152: 120, 153: 200, 60: 80}), 2, 1)
        self.assertEqual(result.position, (152, 59))
        self.assertEqual(result.sums, (320, 80))
        # p = 152: S = 320, M = 200, e = 8, n = 320, R[64] = 26174,
        # F = (200 * 26174) >> 18 = 19, z8 = 4864 - 4084 + 19 = 799, z = 100
        self.assertEqual(result.z0[0], 100)
        # p = 59: S = 80, M = 80, e = 6, n = 320, F = (80 * 26174) >> 16 = 31,
        # z8 = 1888 - 4084 + 31 = -2165, z = -2161 >> 3 = -271. The real
        # centre is -270.5; the table rule lands one eighth below it.
        self.assertEqual(result.z0[1], -271)

    def test_edges(self):
        result = vm.find_vertices(histogram({0: 10, 255: 10}), 1, 1)
        self.assertEqual(result.position, (0, 255))
        # c(0) = -510.5 and c(255) = 509.5, halves round up
        self.assertEqual(result.z0, (-510, 510))
        result = vm.find_vertices(histogram({255: 50}), 4, 1)
        # S(252) = 50 is the lowest window holding it. M = 150, e = 5,
        # n = 400, R[144] = 20945, F = (150 * 20945) >> 15 = 95,
        # z8 = 8064 - 4084 + 95 = 4075, z = 4079 >> 3 = 509
        self.assertEqual(result.position, (252, None))
        self.assertEqual(result.z0[0], 509)

    def test_ties_and_plateau(self):
        result = vm.find_vertices(histogram({40: 100, 200: 100}), 1, 1)
        self.assertEqual(result.position, (40, 200))
        result = vm.find_vertices(histogram({40: 100, 41: 100, 42: 100}), 1, 1)
        self.assertEqual(result.position, (40, None))
        result = vm.find_vertices(histogram({10: 5, 100: 9, 200: 5}), 1, 1)
        self.assertEqual(result.position, (100, 10))

    def test_peak_spacing(self):
        # W = 3: bin 100 gives the peak p = 98. Bin 106 gives p = 104, whose
        # left neighbours 101 to 103 are empty. Bin 105 would need p = 103,
        # and S(100) = 50 lies within W of it.
        result = vm.find_vertices(histogram({100: 50, 106: 40}), 3, 1)
        self.assertEqual(result.position, (98, 104))
        result = vm.find_vertices(histogram({100: 50, 105: 40}), 3, 1)
        self.assertEqual(result.valid, (1, 0))

    def test_minimum_sum(self):
        result = vm.find_vertices(histogram({30: 99, 90: 100}), 1, 100)
        self.assertEqual(result.position, (90, None))
        result = vm.find_vertices(histogram({}), 1, 0)
        self.assertEqual(result.valid, (0, 0))

    def test_centroid_window3(self):
        # bins 100..102 = 1, 2, 1: S = 4, M = 4, e = 2, n = 256, R = 32704,
        # F = (4 * 32704) >> 12 = 31, z8 = 3200 - 4084 + 31 = -853, z = -107
        self.assertEqual(vm.centroid(histogram({100: 1, 101: 2, 102: 1}), 100, 3), -107)
        # bins 100..103 = 0, 0, 0, 9: M = 27, S = 9, e = 3, n = 288, R[32] = 29069,
        # F = (27 * 29069) >> 13 = 95, z8 = 3200 - 4084 + 95 = -789, z = -99
        self.assertEqual(vm.centroid(histogram({103: 9}), 100, 4), -99)

    def test_centroid_large_sum(self):
        # S = 73710 x 4, every bin at its maximum
        bins = histogram({b: 73710 for b in range(120, 124)})
        exponent = (4 * 73710).bit_length() - 1
        normalised = (4 * 73710) >> (exponent - 8)
        reciprocal = vm.RECIPROCAL[normalised - 256]
        fraction = (6 * 73710 * reciprocal) >> (exponent + 10)
        expected = (32 * 120 - 4084 + fraction + 4) >> 3
        self.assertEqual(vm.centroid(bins, 120, 4), expected)
        # c(121.5) = -24.5 in real numbers
        self.assertEqual(expected, -24)

    def test_words(self):
        result = vm.VertexResult(valid=(1, 1), position=(1, 2), sums=(3, 4), z0=(-1, 5))
        self.assertEqual(vm.vertex_word(result), 0x3FF | 1 << 10 | 5 << 16 | 1 << 26)
        self.assertEqual(vm.header_word(0x1234, 2, 0x21, 0x7FFFF, 1),
                         1 << 63 | 1 << 43 | 0x7FFFF << 24 | 0x21 << 18 | 2 << 16 | 0x1234)


class Tracks(unittest.TestCase):
    def test_bin_and_weight(self):
        config = vm.Config()
        self.assertEqual(vm.track_bin(track(10, -511)), 0)
        self.assertEqual(vm.track_bin(track(10, 511)), 255)
        self.assertEqual(vm.track_bin(track(10, 0)), 128)
        self.assertEqual(vm.track_weight(track(65535, 0), config), 32767)
        config.registers[vm.PT_CAP] = 100
        self.assertEqual(vm.track_weight(track(201, 0), config), 50)
        config.registers[vm.TRACK_SELECT] = 5 | 200 << 16
        self.assertIsNone(vm.track_weight(track(201, 0, quality=4), config))
        self.assertIsNone(vm.track_weight(track(199, 0, quality=5), config))
        self.assertEqual(vm.track_weight(track(200, 0, quality=5), config), 50)

    def test_range(self):
        self.assertTrue(vm.out_of_range(track(1, -512)))
        self.assertTrue(vm.out_of_range(track(1, 0, eta=-512)))
        self.assertTrue(vm.out_of_range(track(1, 0, phi=-512)))
        self.assertTrue(vm.out_of_range(track(1, 0) | 1 << 62))
        self.assertFalse(vm.out_of_range(track(1, -511, eta=511, phi=-511)))

    def test_saturation(self):
        frame = vm.Frame(0, 0, 0)
        for _ in range(3):
            frame.add(7, 1365)
        self.assertFalse(frame.saturated)
        self.assertEqual(frame.histogram[7], 4095)
        frame.add(7, 1)
        self.assertTrue(frame.saturated)
        self.assertEqual(frame.histogram[7], 4095)


# -----------------------------------------------------------------------------
# Cycle behaviour
# -----------------------------------------------------------------------------
class Timing(unittest.TestCase):
    def test_output_cycles_and_modes(self):
        bench = Bench()
        bench.setup({vm.OUTPUT_MODE: 0b100100, vm.WINDOW: 1})
        close = bench.cycle + 70
        bench.event(close, 0x55, {4: [track(200, z0_of_bin(10))]})
        bench.run_to(close + 90)
        for link, mode in enumerate((0, 1, 2)):
            head = bench.output(close + 83, link)
            self.assertEqual(head, (vm.header_word(0x55, mode, 0, 100, 0), 0))
            self.assertEqual(bench.output(close + 84, link), (vm.header_word(0, 0, 0, 0, 0) & 0 | (
                (-470 & 0x3FF) | 1 << 10), 1))
        self.assertIsNone(bench.output(close + 82))
        self.assertIsNone(bench.output(close + 85))

    def test_header_on_close_cycle_blocks_close(self):
        bench = Bench()
        bench.setup({})
        close = bench.cycle + 70
        bench.event(close, 0x10)
        bench.word(close, 5, header(0x11), 0)
        bench.run_to(close + 90)
        self.assertEqual(bench.model.events, [])

    def test_header_after_close_opens_next(self):
        bench = Bench()
        bench.setup({vm.IRQ_ENABLE: 0})
        close = bench.cycle + 70
        bench.event(close, 0x10)
        bench.frame(close + 1, 5, 0x11)
        bench.run_to(close + 90)
        self.assertEqual(len(bench.model.events), 1)
        self.assertEqual(bench.model.sticky, 1 << vm.FLAG_NO_VERTEX)
        self.assertEqual((bench.output(close + 83)[0] >> 18) & 0x3F, 1 << vm.FLAG_NO_VERTEX)

    def test_spacing_discard(self):
        bench = Bench()
        bench.setup({})
        first = bench.cycle + 70
        bench.event(first, 1)
        bench.event(first + 62, 2)
        bench.event(first + 125, 3)
        bench.read(first + 62 + 4, vm.DISCARD_COUNT)
        bench.read(first + 62 + 6, vm.DISCARD_COUNT)
        bench.run_to(first + 220)
        fates = [(record.event_id, record.fate) for record in bench.model.events]
        self.assertEqual(fates, [(1, "emitted"), (2, "discarded"), (3, "emitted")])
        self.assertEqual(bench.expects[first + 66].data, 0)
        self.assertEqual(bench.expects[first + 68].data, 1)
        flags = (bench.output(first + 125 + 83)[0] >> 18) & 0x3F
        self.assertEqual(flags, 1 << vm.FLAG_DISCARD | 1 << vm.FLAG_NO_VERTEX)

    def test_enable_clear_edges(self):
        for offset, closes in ((-1, False), (0, True)):
            bench = Bench()
            bench.setup({})
            close = bench.cycle + 70
            bench.event(close, 9)
            bench.write(close + offset, vm.CONTROL, 0)
            bench.run_to(close + 90)
            self.assertEqual(len(bench.model.events), int(closes))

    def test_commit_at_accept(self):
        # A COMMIT sampled in C + 2 applies at C + 3, one sampled in C + 3 waits
        for offset, applied in ((2, True), (3, False)):
            bench = Bench()
            bench.setup({})
            close = bench.cycle + 70
            bench.event(close, 9)
            bench.write(close - 20, vm.PT_CAP, 100)
            bench.write(close + offset, vm.CONTROL, vm.CONTROL_ENABLE | vm.CONTROL_COMMIT)
            bench.read(close + 6, vm.ACTIVE_PT_CAP)
            bench.read(close + 8, vm.STATUS)
            bench.run_to(close + 10)
            self.assertEqual(bench.expects[close + 6].data, 100 if applied else 0xFFFF)
            self.assertEqual(bench.expects[close + 8].data & 1, 0 if applied else 1)

    def test_idle_commit_and_pending_write(self):
        bench = Bench()
        start = bench.cycle + 2
        bench.write(start, vm.WINDOW, 2)
        bench.write(start + 3, vm.CONTROL, vm.CONTROL_COMMIT)
        bench.read(start + 4, vm.STATUS)
        bench.read(start + 6, vm.STATUS)
        bench.read(start + 9, vm.ACTIVE_WINDOW)
        bench.write(start + 12, vm.CONTROL, vm.CONTROL_ENABLE)
        bench.write(start + 15, vm.CONTROL, vm.CONTROL_ENABLE | vm.CONTROL_COMMIT)
        bench.write(start + 18, vm.WINDOW, 4)
        bench.read(start + 21, vm.WINDOW)
        bench.write(start + 24, vm.WINDOW, 0, 0xE)
        bench.run_to(start + 28)
        # Pending in start + 4 only. The model is read there, although a read
        # of the same requester cannot be sampled one cycle after a write.
        self.assertEqual(bench.expects[start + 4].data, 0x7)
        self.assertEqual(bench.expects[start + 6].data, 0x6)
        self.assertEqual(bench.expects[start + 9].data, 2)
        self.assertEqual(bench.expects[start + 18].error, 1)
        self.assertEqual(bench.expects[start + 21].data, 2)
        self.assertEqual(bench.expects[start + 24].error, 1)

    def test_window_write_checks(self):
        bench = Bench()
        start = bench.cycle + 2
        for index, (value, strobes) in enumerate(((0, 0xF), (5, 1), (0, 0xE), (4, 1))):
            bench.write(start + 2 * index, vm.WINDOW, value, strobes)
        bench.read(start + 10, vm.WINDOW)
        bench.read(start + 12, 0x1C)
        bench.read(start + 14, 0x41)
        bench.run_to(start + 16)
        self.assertEqual([bench.expects[start + 2 * index].error for index in range(4)], [1, 1, 0, 0])
        self.assertEqual(bench.expects[start + 10].data, 4)
        self.assertEqual(bench.expects[start + 12].error, 1)
        self.assertEqual(bench.expects[start + 14].error, 1)

    def test_counter_read_edge(self):
        bench = Bench()
        bench.setup({})
        close = bench.cycle + 70
        bench.event(close, 3)
        bench.read(close + 84, vm.EVENT_COUNT)
        bench.read(close + 86, vm.EVENT_COUNT)
        bench.read(close + 88, vm.LAST_EVENT)
        bench.read(close + 90, vm.STATUS)
        bench.run_to(close + 92)
        # the edge ending C + 84 counts; a read set up in C + 84 sees the old value
        self.assertEqual(bench.expects[close + 84].data, 0)
        self.assertEqual(bench.expects[close + 86].data, 1)
        self.assertEqual(bench.expects[close + 88].data, 3 | (1 << vm.FLAG_NO_VERTEX) << 16)
        self.assertEqual(bench.expects[close + 90].data & 2, 2)

    def test_sticky_set_and_clear_same_edge(self):
        bench = Bench()
        bench.setup({vm.IRQ_ENABLE: 0})
        bench.write(bench.cycle + 1, vm.IRQ_ENABLE, 1 << vm.FLAG_RANGE)
        start = bench.cycle + 10
        bench.frame(start, 2, 7, [track(1, 0) | 1 << 55, track(1, 0)])
        # RANGE sets with the edge ending t + 2, t = start + 1
        bench.write(start + 3, vm.STICKY, 0x3F)
        bench.read(start + 5, vm.STICKY)
        bench.write(start + 7, vm.STICKY, 0x2)
        bench.read(start + 9, vm.STICKY)
        bench.run_to(start + 12)
        self.assertEqual(bench.expects[start + 5].data, 1 << vm.FLAG_RANGE)
        self.assertEqual(bench.expects[start + 9].data, 0)
        self.assertEqual(bench.irq[start + 4], 1)
        self.assertEqual(bench.irq[start + 3], 0)
        self.assertEqual(bench.irq[start + 8], 0)

    def test_framing_edges(self):
        bench = Bench()
        bench.setup({vm.IRQ_ENABLE: 0})
        start = bench.cycle + 10
        bench.frame(start, 1, 7)
        bench.word(start + 5, 1, header(8), 1)
        bench.run_to(start + 8)
        # replaced frame: the header in t = start + 5 sets FRAMING with edge t + 2
        self.assertEqual(bench.irq[start + 7], 0)
        self.assertEqual(bench.model.sticky, 1 << vm.FLAG_FRAMING)

    def test_older_pending_discard(self):
        bench = Bench()
        bench.setup({})
        start = bench.cycle + 10
        bench.word(start, 0, header(5), 1)
        bench.word(start + 4, 1, header(6), 1)
        bench.run_to(start + 5)
        self.assertIsNotNone(bench.model.links[0])
        bench.run_to(start + 6)
        # pending from t + 2, discarded with the edge ending t + 2
        self.assertIsNone(bench.model.links[0])
        self.assertEqual(bench.model.sticky & 1 << vm.FLAG_FRAMING, 0)
        bench.run_to(start + 7)
        self.assertEqual(bench.model.sticky, 1 << vm.FLAG_FRAMING)

    def test_capacity(self):
        bench = Bench()
        bench.setup({vm.WINDOW: 1})
        close = bench.cycle + 70
        tracks = [track(2, z0_of_bin(9)) for _ in range(50)]
        bench.event(close, 4, {0: tracks})
        bench.run_to(close + 90)
        head = bench.output(close + 83)[0]
        self.assertEqual((head >> 18) & 0x3F, 1 << vm.FLAG_CAPACITY)
        self.assertEqual((head >> 24) & 0x7FFFF, 48)

    def test_histogram_stage_uses_active_copy(self):
        # Event k's tracks use the old cap. The next event's tracks, from
        # C + 1 on, use the copy committed at C + 3.
        bench = Bench()
        bench.setup({vm.WINDOW: 1})
        close = bench.cycle + 70
        bench.event(close, 4, {link: [track(1000, z0_of_bin(20))] for link in range(LINKS)})
        bench.write(close - 30, vm.PT_CAP, 100)
        bench.write(close - 20, vm.CONTROL, vm.CONTROL_ENABLE | vm.CONTROL_COMMIT)
        for link in range(LINKS):
            bench.word(close + 1, link, header(5))
            bench.word(close + 2, link, track(1000, z0_of_bin(20)), int(link != 0))
        bench.word(close + 63, 0, track(0, z0_of_bin(20)), 1)
        bench.run_to(close + 63 + 90)
        self.assertEqual((bench.output(close + 83)[0] >> 24) & 0x7FFFF, 18 * 500)
        self.assertEqual((bench.output(close + 63 + 83)[0] >> 24) & 0x7FFFF, 18 * 50)

    def test_apb_in_reset(self):
        # rst_n low at edge A = 100 alone: normal through A + 1, reset in
        # A + 2, and R = 101 gives the logic back from edge R + 2
        bench = Bench(reset_cycles=4)
        self.assertIsNotNone(bench.model.step(100, 0, {}, (False, vm.STATUS, 0, 0))[2])
        self.assertIsNotNone(bench.model.step(101, 1, {}, (False, vm.STATUS, 0, 0))[2])
        self.assertIsNone(bench.model.step(102, 1, {}, (False, vm.STATUS, 0, 0))[2])
        expect = bench.model.step(103, 1, {}, (False, vm.STATUS, 0, 0))[2]
        self.assertEqual(expect.data, 0x6)

    def test_reset_assert_edges(self):
        # A reset first sampled at edge A shows from cycle A + 2, so a frame
        # keeps the words that leave by cycle A + 1.
        for offset, words in ((-3, 0), (-2, 1), (-1, 2), (0, 2)):
            bench = Bench()
            bench.setup({vm.IRQ_ENABLE: vm.FLAG_MASK})
            close = bench.cycle + 70
            bench.event(close, 4, {0: [track(3, z0_of_bin(9), eta=-512)]})
            first = close + vm.LATENCY + offset
            bench.low = {first, first + 1, first + 2}
            bench.read(first + 1, vm.EVENT_COUNT)
            bench.read(first + 4, vm.STATUS)
            bench.run_to(first + 8)
            seen = [bench.output(cycle) for cycle in (close + 83, close + 84)]
            self.assertEqual(sum(word is not None for word in seen), words)
            self.assertEqual(bench.irq[first + 1], 1)
            self.assertEqual(bench.irq[first + 2], 0)
            self.assertEqual(bench.expects[first + 1].data, int(offset == 0))
            self.assertIsNone(bench.expects[first + 4])
            self.assertFalse(bench.model.active_logic(first + 4))
            self.assertTrue(bench.model.active_logic(first + 5))
            self.assertEqual(bench.model.events[0].fate, "emitted" if offset >= -1 else "reset")


if __name__ == "__main__":
    unittest.main()
