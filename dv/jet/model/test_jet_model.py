#!/usr/bin/env python3
# =============================================================================
# test_jet_model.py
# Hand-worked self-tests of the jet engine model
# =============================================================================

import contextlib
import io
import os
import sys
import tempfile
import unittest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(1, os.path.join(HERE, "..", "accuracy"))

import fu_jet_check  # noqa: E402
import fu_jet_model as jm  # noqa: E402
import jet_accuracy  # noqa: E402
import jet_float_model  # noqa: E402
import jet_generator  # noqa: E402

L = jm.LATENCY


# -----------------------------------------------------------------------------
# Word builders
# -----------------------------------------------------------------------------
def header(event_id, count=0, flags=0):
    return (1 << 63) | ((flags & 0x1FF) << 25) | ((count & 0x3F) << 19) | (event_id & 0xFFFF)


def candidate(pt, eta=0, phi=0, kind=0, reserved=0):
    return (pt | ((eta & 0x3FF) << 16) | ((phi & 0x3FF) << 26) | ((kind & 0x7) << 44)
            | ((reserved & 0x3FF) << 53))


def offset(eta, phi):
    return (eta & 0xFFF) | (phi << 16)


def jet(pt, eta, phi, constituents, seed):
    return (pt | ((eta & 0xFFF) << 16) | (phi << 28) | (constituents << 39) | (seed << 47))


def sums(magnitude, angle, scalar):
    return magnitude | (angle << 16) | (scalar << 32)


def head(event_id, flags, jets, kept):
    return (1 << 63) | (kept << 28) | (flags << 20) | (jets << 16) | event_id


def bit(name):
    return 1 << getattr(jm, "FLAG_" + name)


class Bench:
    """Steps JetModel cycle by cycle with planned words and transfers."""

    def __init__(self, regions=18, kept=8, reset_cycles=4):
        self.regions = regions
        self.model = jm.JetModel(jm.Sizes(regions, kept))
        self.cycle = 0
        self.words = {}
        self.apb = {}
        self.outputs = {}
        self.expects = {}
        self.irq = {}
        self.reset_cycles = reset_cycles
        self.run_to(reset_cycles + 3)

    def word(self, cycle, link, data, last=0):
        self.words.setdefault(cycle, {})[link] = (data, last)

    def frame(self, first, link, event_id, candidates=(), flags=0, count=None):
        """Header in first, candidates in the following cycles, tlast on the last word."""
        count = len(candidates) if count is None else count
        words = [header(event_id, count, flags)] + list(candidates)
        for index, data in enumerate(words):
            self.word(first + index, link, data, int(index == len(words) - 1))
        return first + len(words) - 1

    def event(self, close, event_id, candidates=None, closing_link=0, links=None, flags=None):
        """Frames on links (every region by default) ending by close, closing_link on it."""
        candidates = candidates or {}
        flags = flags or {}
        links = range(self.regions) if links is None else links
        for link in links:
            words = candidates.get(link, [])
            length = len(words) + 1
            first = close - length + 1 if link == closing_link else close - length - 1 - link % 3
            self.frame(first, link, event_id, words, flags.get(link, 0))

    def write(self, cycle, address, data, strobes=0xF):
        self.apb[cycle] = (True, address, data, strobes)

    def read(self, cycle, address):
        self.apb[cycle] = (False, address, 0, 0)

    def run_to(self, last):
        while self.cycle <= last:
            cycle = self.cycle
            rst_n = 0 if cycle < self.reset_cycles else 1
            output, irq, expect = self.model.step(cycle, rst_n, self.words.get(cycle, {}), self.apb.get(cycle))
            self.outputs[cycle] = output
            self.irq[cycle] = irq
            if cycle in self.apb:
                self.expects[cycle] = expect
            self.cycle += 1

    def output(self, cycle):
        entry = self.outputs.get(cycle)
        return None if entry is None else entry[:2]

    def frame_out(self, close):
        """Result words of the event closed at close, checking that the last one is at C + L."""
        words = []
        for cycle in range(close + L - 12, close + L + 1):
            entry = self.output(cycle)
            if entry is not None:
                words.append(entry)
        assert self.output(close + L + 1) is None
        assert words and words[-1][1] == 1 and all(last == 0 for _, last in words[:-1])
        return [data for data, _ in words]

    def setup(self, fields=None, irq_enable=0xFF):
        fields = fields or {}
        cycle = self.cycle + 1
        for address, value in fields.items():
            self.write(cycle, address, value)
            cycle += 3
        if fields:
            self.write(cycle, jm.CONTROL, jm.CONTROL_COMMIT)
            cycle += 4
        self.write(cycle, jm.IRQ_ENABLE, irq_enable)
        self.write(cycle + 3, jm.CONTROL, jm.CONTROL_ENABLE)
        self.run_to(cycle + 8)


def find(bench, close):
    return [record for record in bench.model.events if record.close == close][0]


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------
class Trigonometry(unittest.TestCase):
    def test_datasheet_entries(self):
        self.assertEqual(len(jm.TRIG), 361)
        self.assertEqual(jm.TRIG[0], 32768)
        self.assertEqual(jm.TRIG[180], 23170)
        self.assertEqual(jm.TRIG[360], 0)
        # 32768 cos 60 deg = 16384 exactly, cos 30 deg gives 28377.9,
        # cos 22.5 deg gives 30273.7 and cos 89.75 deg gives 142.99
        self.assertEqual(jm.TRIG[240], 16384)
        self.assertEqual(jm.TRIG[120], 28378)
        self.assertEqual(jm.TRIG[90], 30274)
        self.assertEqual(jm.TRIG[359], 143)
        # cos(0.25 deg) rounds back to 32768
        self.assertEqual(jm.TRIG[1], 32768)
        self.assertTrue(all(jm.TRIG[k] >= jm.TRIG[k + 1] for k in range(360)))

    def test_quadrants(self):
        self.assertEqual(jm.cos_sin(0), (32768, 0))
        self.assertEqual(jm.cos_sin(360), (0, 32768))
        self.assertEqual(jm.cos_sin(720), (-32768, 0))
        self.assertEqual(jm.cos_sin(1080), (0, -32768))
        self.assertEqual(jm.cos_sin(180), (23170, 23170))
        self.assertEqual(jm.cos_sin(540), (-23170, 23170))
        self.assertEqual(jm.cos_sin(900), (-23170, -23170))
        self.assertEqual(jm.cos_sin(1260), (23170, -23170))
        # q = 3, k = 359: cos = TRIG[1], sin = -TRIG[359]
        self.assertEqual(jm.cos_sin(1439), (jm.TRIG[1], -143))
        self.assertEqual(jm.cos_sin(1), (jm.TRIG[1], 143))

    def test_cordic_angles(self):
        self.assertEqual(jm.CORDIC_ANGLES, (11520, 6801, 3593, 1824, 916, 458, 229, 115, 57, 29, 14, 7))


class Cordic(unittest.TestCase):
    def test_zero_vector(self):
        self.assertEqual(jm.cordic(0, 0), (0, 0, False))

    def test_positive_x_axis(self):
        # (1024, 0): i = 0 takes y = 0 as >= 0: x 1024, y -1024, z 11520.
        # i = 1..11 give x 1536 1664 1680 1685 1686 1686 1686 1687 1688 1689
        # 1690 and z 4719 1126 -698 218 -240 -11 104 47 18 4 -3.
        # m = (1690 x 39797 + 2^19) >> 20 = 64, t = (-3 + 32) >> 6 = 0.
        self.assertEqual(jm.cordic(1024, 0), (64, 0, False))

    def test_other_axes(self):
        # (0, 1024): z ends at 23043, (23043 + 32) >> 6 = 360, x ends at 1687
        self.assertEqual(jm.cordic(0, 1024), (64, 360, False))
        # X < 0, Y >= 0 gives 720 - t, and X >= 0, Y < 0 gives 1440 - t
        self.assertEqual(jm.cordic(-1024, 0), (64, 720, False))
        self.assertEqual(jm.cordic(0, -1024), (64, 1080, False))
        # (1000, -1): t = 0, so 1440 - 0 = 1440, which becomes 0
        self.assertEqual(jm.cordic(1000, -1), (63, 0, False))

    def test_45_degrees(self):
        # (1024, 1024): x ends at 2386, z at 11523; m = 91, t = 180
        self.assertEqual(jm.cordic(1024, 1024), (91, 180, False))
        self.assertEqual(jm.cordic(-1024, -1024), (91, 900, False))

    def test_third_quadrant(self):
        # (-1600, -1200) is 216.87 deg; z ends at 9441, t = 148, 720 + 148
        self.assertEqual(jm.cordic(-1600, -1200), (125, 868, False))

    def test_small_and_clamped_angle(self):
        # (3, 4): z ends at 14729, t = 230, m = (9 x 39797 + 2^19) >> 20 = 0
        self.assertEqual(jm.cordic(3, 4), (0, 230, False))
        # x = 0, y = 2^21 - 1 drives z to 25563 in the first steps... the
        # first-quadrant angle is clamped at 360 whatever z reaches
        magnitude, angle, saturated = jm.cordic(0, (1 << 21) - 1)
        self.assertEqual(angle, 360)
        self.assertTrue(saturated)
        self.assertEqual(magnitude, 65535)

    def test_magnitude_saturation(self):
        # Two candidates of 65535 at phi 0: X = -2 x 65535 x 16 = -2097120,
        # inside the clamp, but m is about 131070
        x, y, clamped = jm.missing_vector([(65535, 0), (65535, 0)])
        self.assertEqual((x, y, clamped), (-2097120, 0, False))
        self.assertEqual(jm.cordic(x, y)[0::2], (65535, True))
        # One candidate of 65535: m stays below 65536
        x, y, clamped = jm.missing_vector([(65535, 0)])
        self.assertEqual(x, -1048560)
        self.assertFalse(jm.cordic(x, y)[2])


class Vectors(unittest.TestCase):
    def test_floor_and_sign(self):
        # pT 64 at phi 0: SX = 64 x 32768, X = floor(-2^21 / 2^11) = -1024
        self.assertEqual(jm.missing_vector([(64, 0)]), (-1024, 0, False))
        # pT 1 at phi 1: SX = 32768 cos(0.25 deg) = TRIG[1], SY = 143;
        # X = floor(-TRIG[1] / 2048) = -16, Y = floor(-143 / 2048) = -1
        self.assertEqual(jm.missing_vector([(1, 1)]), (-16, -1, False))
        # pT 64 at phi 180: X = Y = floor(-64 x 23170 / 2048) = floor(-724.06) = -725
        self.assertEqual(jm.missing_vector([(64, 180)]), (-725, -725, False))

    def test_clamp(self):
        # 3 x 65535 at phi 0: X = -3145680 < -2^21, clamped
        self.assertEqual(jm.missing_vector([(65535, 0)] * 3), (-(1 << 21), 0, True))
        # at phi 720 the sign turns: X = +3145680 > 2^21 - 1
        self.assertEqual(jm.missing_vector([(65535, 720)] * 3), ((1 << 21) - 1, 0, True))


class Cone(unittest.TestCase):
    def test_edge(self):
        # 11^2 + 91^2 = 8402 = CONE_R2 - 1 at the reset value 8403
        self.assertTrue(jm.in_cone(11, 91, 0, 0, 8403))
        self.assertTrue(jm.in_cone(0, 0, -11, -91, 8403))
        # the same distance with CONE_R2 = 8402 is on the edge, outside
        self.assertFalse(jm.in_cone(11, 91, 0, 0, 8402))
        self.assertFalse(jm.in_cone(0, 92, 0, 0, 8403))
        self.assertTrue(jm.in_cone(0, 91, 0, 0, 8403))

    def test_delta_limit(self):
        self.assertFalse(jm.in_cone(0, 127, 0, 0, 16129))
        self.assertTrue(jm.in_cone(0, 126, 0, 0, 16129))
        self.assertFalse(jm.in_cone(128, 0, 0, 0, 16129))
        self.assertFalse(jm.in_cone(-128, 0, 0, 0, 16129))
        self.assertTrue(jm.in_cone(0, 0, 0, 0, 1))
        self.assertFalse(jm.in_cone(1, 0, 0, 0, 1))

    def test_phi_wrap(self):
        self.assertTrue(jm.in_cone(0, 0, 0, 1439, 2))
        self.assertTrue(jm.in_cone(0, 1439, 0, 0, 2))
        self.assertTrue(jm.in_cone(0, 1400, 0, 40, 8403))
        self.assertFalse(jm.in_cone(0, 1400, 0, 100, 8403))
        # 720 apart stays -720 after the wrap
        self.assertFalse(jm.in_cone(0, 720, 0, 0, 16129))
        # eta differences do not wrap: 2047 and -2048 are 4095 apart
        self.assertFalse(jm.in_cone(2047, 0, -2048, 0, 16129))


class Seeds(unittest.TestCase):
    def regions(self, lists):
        return [[jm.Candidate(pt, eta, phi, 0, region, position) for position, (pt, eta, phi) in enumerate(items)]
                for region, items in enumerate(lists)]

    def test_head_merge(self):
        # Region 0 sends 30, 50, 40 (not sorted) and region 1 45, 20. Heads
        # 30 and 45 give 45; 30 and 20 give 30; then 50, 40 and last 20.
        kept = self.regions([[(30, -400, 0), (50, -200, 0), (40, 0, 0)], [(45, 200, 0), (20, 400, 0)]])
        order = jm.examination_order(kept)
        self.assertEqual([(c.pt, c.region) for c in order], [(45, 1), (30, 0), (50, 0), (40, 0), (20, 1)])

    def test_tie_goes_to_lower_region(self):
        kept = self.regions([[], [(30, 0, 0)], [(30, 300, 0)]])
        order = jm.examination_order(kept)
        self.assertEqual([c.region for c in order], [1, 2])

    def test_seed_limit(self):
        parameters = jm.EventParameters(seed_pt_min=20)
        # 49 candidates at one point: one seed, 48 examined, the 49th qualifies
        kept = self.regions([[(100, 0, 0)] * 8] * 6 + [[(100, 0, 0)]])
        seeds, examined, limit = jm.choose_seeds(jm.examination_order(kept), parameters)
        self.assertEqual((seeds, examined, limit), ([0], 48, True))
        # 48 of them: no 49th
        kept = self.regions([[(100, 0, 0)] * 8] * 6)
        self.assertEqual(jm.choose_seeds(jm.examination_order(kept), parameters), ([0], 48, False))
        # the 49th at exactly SEED_PT_MIN qualifies, below it does not
        kept = self.regions([[(100, 0, 0)] * 8] * 6 + [[(20, 0, 0)]])
        self.assertEqual(jm.choose_seeds(jm.examination_order(kept), parameters), ([0], 48, True))
        kept = self.regions([[(100, 0, 0)] * 8] * 6 + [[(19, 0, 0)]])
        self.assertEqual(jm.choose_seeds(jm.examination_order(kept), parameters), ([0], 48, False))
        # the 48th below SEED_PT_MIN stops the examination at 47
        kept = self.regions([[(100, 0, 0)] * 8] * 5 + [[(100, 0, 0)] * 7 + [(19, 0, 0)]] + [[(19, 0, 0)]])
        self.assertEqual(jm.choose_seeds(jm.examination_order(kept), parameters), ([0], 47, False))

    def test_ten_seeds_no_limit(self):
        # 10 far-apart seeds among the first 48 and more qualifying
        # candidates: ten seeds exist, so no SEED_LIMIT
        parameters = jm.EventParameters(seed_pt_min=20)
        lists = [[(200, -400 + 200 * (region % 5), 300 * (region // 5))] + [(100, 0, 0)] * 7
                 for region in range(10)]
        seeds, examined, limit = jm.choose_seeds(jm.examination_order(self.regions(lists)), parameters)
        self.assertEqual(len(seeds), 10)
        self.assertEqual((examined, limit), (48, False))


# -----------------------------------------------------------------------------
# Cycle behaviour
# -----------------------------------------------------------------------------
class Frames(unittest.TestCase):
    def test_single_candidate_event(self):
        bench = Bench()
        bench.setup()
        close = bench.cycle + 70
        bench.event(close, 0x1234, {3: [candidate(64)]}, closing_link=5)
        bench.run_to(close + L + 4)
        # MET: X = -1024, Y = 0, so 720 - t with t = 0 and m = 64. No jet
        # reaches HT_JET_PT_MIN (120), so MHT and HT are zero.
        words = [head(0x1234, 0, 1, 1), sums(64, 720, 64), sums(0, 0, 0), jet(64, 0, 0, 1, 0)]
        self.assertEqual(bench.frame_out(close), words)
        self.assertEqual(bench.output(close + L - 3), (words[0], 0))
        self.assertIsNone(bench.output(close + L - 4))

    def test_empty_event(self):
        bench = Bench()
        bench.setup()
        close = bench.cycle + 70
        bench.event(close, 7)
        bench.run_to(close + L + 4)
        self.assertEqual(bench.frame_out(close), [head(7, 0, 0, 0), 0, 0])
        self.assertEqual(bench.output(close + L - 2), (head(7, 0, 0, 0), 0))

    def test_ht_and_mht(self):
        bench = Bench()
        bench.setup()
        close = bench.cycle + 70
        bench.event(close, 9, {0: [candidate(200)], 1: [candidate(100)]})
        # written to the staging copy only, so region 1 stays at the origin
        bench.write(close - 40, jm.REGION_OFFSET + 4, offset(0, 720))
        bench.run_to(close + L + 4)
        # One jet of 300 holds both. MET and MHT are both X = -300 x 16 =
        # -4800, Y = 0. The CORDIC of (4800, 0) ends at x = 7908, z = -3, so
        # m = (7908 x 39797 + 2^19) >> 20 = 300 and the angle is 720 - 0.
        self.assertEqual(bench.frame_out(close), [head(9, 0, 1, 2), sums(300, 720, 300), sums(300, 720, 300),
                                                  jet(300, 0, 0, 2, 0)])

    def test_global_coordinates(self):
        bench = Bench()
        bench.setup({jm.REGION_OFFSET + 4 * 2: offset(2047, 2), jm.REGION_OFFSET + 4 * 3: offset(-2048, 1439)})
        close = bench.cycle + 70
        bench.event(close, 1, {2: [candidate(50, eta=511, phi=-5)], 3: [candidate(40, eta=-1, phi=1)]})
        bench.run_to(close + L + 4)
        record = find(bench, close)
        # 511 + 2047 = 2558 wraps to -1538; -5 + 2 = -3 gives 1437.
        # -1 - 2048 = -2049 wraps to 2047; 1 + 1439 = 1440 gives 0.
        self.assertEqual([(c.eta, c.phi) for c in record.result.order], [(-1538, 1437), (2047, 0)])

    def test_keeping_rule(self):
        bench = Bench(regions=6, kept=4)
        bench.setup({jm.TYPE_MASK: 0b10111, jm.CANDIDATE_PT_MIN: 10})
        close = bench.cycle + 70
        words = [candidate(90, kind=3), candidate(80, kind=4), candidate(70, kind=0), candidate(9),
                 candidate(60, kind=1), candidate(50, kind=2), candidate(40), candidate(30)]
        bench.event(close, 2, {4: words})
        bench.run_to(close + L + 4)
        record = find(bench, close)
        # type 3 is masked and pT 9 is below the minimum; KEPT = 4 keeps
        # 80, 70, 60 and 50 at positions 0 to 3
        kept = record.kept_by_region[4]
        self.assertEqual([(c.pt, c.position) for c in kept], [(80, 0), (70, 1), (60, 2), (50, 3)])
        self.assertEqual((bench.frame_out(close)[0] >> 28) & 0xFF, 4)

    def test_range_and_capacity(self):
        bench = Bench()
        bench.setup()
        close = bench.cycle + 90
        words = [candidate(100, eta=-512), candidate(100, phi=-512), candidate(100, kind=5),
                 candidate(100, reserved=1 << 9)] + [candidate(100 - index) for index in range(33)]
        bench.event(close, 3, {0: words})
        bench.run_to(close + L + 4)
        record = find(bench, close)
        self.assertEqual(record.flags & 0x3F, bit("RANGE") | bit("CAPACITY"))
        self.assertEqual(len(record.kept_by_region[0]), 8)
        # count field 37 equals the words received, so no FRAMING
        self.assertEqual(record.flags & bit("FRAMING"), 0)

    def test_count_mismatch_and_order(self):
        bench = Bench()
        bench.setup()
        close = bench.cycle + 70
        bench.event(close, 4, {2: [candidate(10), candidate(20)]})
        # link 2 re-sent with a count of 3: FRAMING
        bench.words = {cycle: {link: word for link, word in links.items() if link != 2}
                       for cycle, links in bench.words.items()}
        bench.frame(close - 10, 2, 4, [candidate(10), candidate(20)], count=3)
        bench.run_to(close + L + 4)
        self.assertEqual(find(bench, close).flags, bit("FRAMING") | bit("ORDER"))

    def test_header_only_frame_with_count(self):
        bench = Bench()
        bench.setup()
        close = bench.cycle + 70
        bench.event(close, 4)
        bench.words[close][0] = (header(4, count=1), 1)
        bench.run_to(close + L + 4)
        self.assertEqual(find(bench, close).flags, bit("FRAMING"))

    def test_order_head_merge_in_event(self):
        bench = Bench()
        bench.setup()
        close = bench.cycle + 70
        bench.event(close, 5, {0: [candidate(30, eta=-400), candidate(50, eta=-200), candidate(40, eta=0)],
                               1: [candidate(45, eta=200), candidate(20, eta=400)]})
        bench.run_to(close + L + 4)
        # Examination order 45 (r1), 30, 50, 40 (r0), 20 (r1), all seeds
        # numbered in that order. Jet words by pT: 50 (seed 2), 45 (seed 0),
        # 40 (seed 3), 30 (seed 1), 20 (seed 4). ORDER flags the event.
        words = bench.frame_out(close)
        self.assertEqual(words[0] & ((1 << 36) - (1 << 16)), (5 << 28) | (bit("ORDER") << 20) | (5 << 16))
        self.assertEqual(words[3:], [jet(50, -200, 0, 1, 2), jet(45, 200, 0, 1, 0), jet(40, 0, 0, 1, 3),
                                     jet(30, -400, 0, 1, 1), jet(20, 400, 0, 1, 4)])

    def test_equal_jet_pt_in_seed_order(self):
        bench = Bench()
        bench.setup()
        close = bench.cycle + 70
        bench.event(close, 5, {2: [candidate(40, eta=300)], 1: [candidate(40, eta=-300)]})
        bench.run_to(close + L + 4)
        self.assertEqual(bench.frame_out(close)[3:], [jet(40, -300, 0, 1, 0), jet(40, 300, 0, 1, 1)])

    def test_seed_limit_event(self):
        bench = Bench()
        bench.setup()
        close = bench.cycle + 70
        far = [candidate(50, eta=500)] * 8
        bench.event(close, 6, dict([(region, [candidate(100)] * 8) for region in range(6)] + [(6, far)]))
        bench.run_to(close + L + 4)
        words = bench.frame_out(close)
        # 48 candidates of 100 at the origin: one seed; the 49th (50, far
        # away) qualifies, so SEED_LIMIT. The far ones join no jet.
        self.assertEqual(words[0], head(6, bit("SEED_LIMIT"), 1, 56))
        self.assertEqual(words[3], jet(4800, 0, 0, 48, 0))
        self.assertEqual(bench.model.sticky & bit("SEED_LIMIT"), bit("SEED_LIMIT"))

    def test_saturation(self):
        bench = Bench()
        bench.setup()
        close = bench.cycle + 70
        bench.event(close, 8, {0: [candidate(40000), candidate(40000)], 1: [candidate(1000, eta=300)]})
        bench.run_to(close + L + 4)
        words = bench.frame_out(close)
        # jet 0 sums 80000 and saturates, so do the scalar sum (81000) and HT
        self.assertEqual(words[0], head(8, bit("SATURATE"), 2, 3))
        self.assertEqual(words[3], jet(65535, 0, 0, 2, 0))
        self.assertEqual((words[1] >> 32) & 0xFFFF, 65535)
        self.assertEqual((words[2] >> 32) & 0xFFFF, 65535)
        # MET X = floor(-81000 x 32768 / 2048) = -1296000, no clamp;
        # MHT uses the saturated 65535 and 1000
        self.assertEqual(find(bench, close).result.met[:2], (-1296000, 0))
        self.assertEqual(find(bench, close).result.mht[:2], (-1064560, 0))


class Configuration(unittest.TestCase):
    def test_reset_values_and_config_id(self):
        bench = Bench(regions=6, kept=4)
        start = bench.cycle + 2
        addresses = [jm.STATUS, jm.CONFIG_ID, jm.TYPE_MASK, jm.SEED_PT_MIN, jm.CONE_R2, jm.HT_JET_PT_MIN,
                     jm.HT_ETA_MAX, jm.REGION_ENABLE, jm.REGION_FLAG_MASK, jm.REGION_ENABLE + jm.ACTIVE_OFFSET,
                     jm.CONE_R2 + jm.ACTIVE_OFFSET]
        for index, address in enumerate(addresses):
            bench.read(start + 3 * index, address)
        bench.run_to(start + 3 * len(addresses) + 2)
        values = [bench.expects[start + 3 * index].data for index in range(len(addresses))]
        self.assertEqual(values, [0x6, 6 | 4 << 8 | 10 << 16 | 48 << 24, 0x1F, 0x14, 8403, 0x78, 0x800, 0x3F,
                                  0x017, 0x3F, 8403])

    def test_write_checks(self):
        bench = Bench(regions=6, kept=4)
        start = bench.cycle + 2
        plan = [(jm.CONE_R2, 0, 0xF, 1), (jm.CONE_R2, 16130, 0xF, 1), (jm.CONE_R2, 256, 0x3, 0),
                (jm.CONE_R2, 0, 0x2, 1), (jm.CONE_R2, 16129, 0x3, 0),
                (jm.CONE_R2, 0, 0xC, 0), (jm.CONE_R2, 2, 0x1, 1), (jm.CONE_R2, 1, 0x1, 0),
                (jm.REGION_OFFSET + 4, 1440 << 16, 0xF, 1), (jm.REGION_OFFSET + 4, 1439 << 16 | 0xFFF, 0xF, 0),
                (jm.REGION_OFFSET + 4, 0x07FF0000, 0x3, 0), (jm.REGION_OFFSET + 4 * 6, 0, 0xF, 1),
                (jm.REGION_OFFSET + 4 * 31, 0, 0xF, 1), (jm.REGION_OFFSET + 2, 0, 0xF, 1), (0x01C, 0, 0xF, 1),
                (jm.STATUS, 0, 0xF, 0), (jm.CONE_R2 + jm.ACTIVE_OFFSET, 5, 0xF, 0)]
        for index, (address, data, strobes, _) in enumerate(plan):
            bench.write(start + 3 * index, address, data, strobes)
        end = start + 3 * len(plan)
        bench.read(end, jm.CONE_R2)
        bench.read(end + 3, jm.REGION_OFFSET + 4)
        bench.read(end + 6, jm.REGION_OFFSET + jm.ACTIVE_OFFSET + 4 * 6)
        bench.read(end + 9, jm.REGION_OFFSET + jm.ACTIVE_OFFSET + 4 * 5)
        bench.run_to(end + 12)
        self.assertEqual([bench.expects[start + 3 * index].error for index in range(len(plan))],
                         [entry[3] for entry in plan])
        # 256 (0x100), then byte 1 alone would give 0 and is refused.
        # 16129 (0x3F01) with bytes 0 and 1, bytes 2 and 3 only (no check,
        # no change), byte 0 = 2 (0x3F02 = 16130, refused), byte 0 = 1
        self.assertEqual(bench.expects[end].data, 16129)
        # the write with bytes 0 and 1 only clears ETA_OFFSET unchecked
        self.assertEqual(bench.expects[end + 3].data, 1439 << 16)
        self.assertEqual(bench.expects[end + 6].error, 1)
        self.assertEqual(bench.expects[end + 9].error, 0)

    def test_commit_pending_rules(self):
        bench = Bench()
        start = bench.cycle + 2
        bench.write(start, jm.CONE_R2, 100)
        bench.write(start + 3, jm.CONTROL, jm.CONTROL_COMMIT)
        bench.read(start + 4, jm.STATUS)
        bench.read(start + 6, jm.ACTIVE_OFFSET + jm.CONE_R2)
        bench.write(start + 12, jm.CONTROL, jm.CONTROL_ENABLE)
        bench.write(start + 15, jm.CONTROL, jm.CONTROL_ENABLE | jm.CONTROL_COMMIT)
        bench.write(start + 18, jm.SEED_PT_MIN, 4, 0x0)
        bench.write(start + 21, jm.REGION_OFFSET, 4)
        bench.read(start + 24, jm.CONTROL)
        bench.run_to(start + 28)
        # idle commit: pending only in start + 4 (the model is read there)
        self.assertEqual(bench.expects[start + 4].data, 0x7)
        self.assertEqual(bench.expects[start + 6].data, 100)
        # ENABLE set, so the second COMMIT stays pending and staging writes fail
        self.assertEqual(bench.expects[start + 18].error, 1)
        self.assertEqual(bench.expects[start + 21].error, 1)
        self.assertEqual(bench.expects[start + 24].data, 0x3)

    def test_copy_at_store_stage(self):
        # Event k's words use the old TYPE_MASK. The next frames, from C + 1
        # on, reach the store stage from C + 4, after the commit at C + 3.
        bench = Bench(regions=6, kept=4)
        bench.setup()
        close = bench.cycle + 70
        bench.event(close, 4, {link: [candidate(100, kind=4)] for link in range(6)})
        bench.write(close - 30, jm.TYPE_MASK, 0x0F)
        bench.write(close + 2, jm.CONTROL, jm.CONTROL_ENABLE | jm.CONTROL_COMMIT)
        for link in range(6):
            bench.word(close + 1, link, header(5, 1))
            bench.word(close + 2, link, candidate(100, kind=4), int(link != 0))
        bench.word(close + 63, 0, candidate(5), 0)
        bench.word(close + 64, 0, candidate(5), 1)
        bench.words[close + 1][0] = (header(5, 3), 0)
        bench.run_to(close + 64 + L + 4)
        self.assertEqual(find(bench, close).result.kept, 6)
        self.assertEqual(find(bench, close + 64).result.kept, 2)


class Review(unittest.TestCase):
    def test_j1_region_disabled_after_full_frames(self):
        # Region 17 keeps 8 candidates in every bank during events 0 to 3. A
        # COMMIT sampled in C3 + 2 applies at event 3's accept edge and
        # disables it. Region 17 then sends nothing, and events 4 and 5 keep
        # only region 0's candidate.
        bench = Bench()
        bench.setup()
        closes = [bench.cycle + 70 + 63 * index for index in range(6)]
        full = [candidate(300 - 10 * index, eta=-300) for index in range(8)]
        for index, close in enumerate(closes):
            links = range(18) if index < 4 else range(17)
            bench.event(close, 0x100 + index, {0: [candidate(80)], 17: full}, links=links)
        bench.write(closes[2] + 10, jm.REGION_ENABLE, (1 << 17) - 1)
        bench.write(closes[3] + 2, jm.CONTROL, jm.CONTROL_ENABLE | jm.CONTROL_COMMIT)
        bench.run_to(closes[-1] + L + 4)
        for index, close in enumerate(closes):
            words = bench.frame_out(close)
            if index < 4:
                self.assertEqual(words[0], head(0x100 + index, 0, 2, 9))
            else:
                # X = -1280: the CORDIC ends at x = 2110, z = 11, so m = 80, t = 0
                self.assertEqual(words, [head(0x100 + index, 0, 1, 1), sums(80, 720, 80), 0, jet(80, 0, 0, 1, 0)])

    def test_j2_ten_jets(self):
        bench = Bench()
        bench.setup()
        close = bench.cycle + 70
        lists = {region: [candidate(200 - 10 * region, eta=-400 + 200 * (region % 5), phi=250 * (region // 5) - 250)]
                 for region in range(12)}
        bench.event(close, 0x22, lists)
        bench.run_to(close + L + 4)
        words = bench.frame_out(close)
        # ten jets from the ten highest; the last two candidates join none
        self.assertEqual(words[0], head(0x22, 0, 10, 12))
        self.assertEqual([(word >> 47) & 0xF for word in words[3:]], list(range(10)))
        self.assertEqual((words[1] >> 32) & 0xFFFF, sum(200 - 10 * region for region in range(12)))

    def test_j3_enable_change_with_frames_in_flight(self):
        # Region 5 is disabled for event 0. Its header for event 1 comes in
        # C0 + 1, and the COMMIT enabling it applies at C0 + 3. Event 1 takes
        # region 5's frame with no FRAMING. At event 1's accept region 5 is
        # disabled again while its frame of event 2 is still open.
        bench = Bench()
        bench.setup({jm.REGION_ENABLE: ((1 << 18) - 1) & ~(1 << 5)})
        close = bench.cycle + 70
        links = [link for link in range(18) if link != 5]
        bench.event(close, 0x30, {0: [candidate(60)]}, links=links)
        bench.write(close - 20, jm.REGION_ENABLE, (1 << 18) - 1)
        bench.write(close + 2, jm.CONTROL, jm.CONTROL_ENABLE | jm.CONTROL_COMMIT)
        bench.frame(close + 1, 5, 0x31, [candidate(70, eta=300)])
        second = close + 63
        bench.event(second, 0x31, {0: [candidate(60)]}, links=links)
        bench.write(second - 20, jm.REGION_ENABLE, ((1 << 18) - 1) & ~(1 << 5))
        bench.write(second + 2, jm.CONTROL, jm.CONTROL_ENABLE | jm.CONTROL_COMMIT)
        bench.frame(second + 1, 5, 0x32, [candidate(70, eta=300)] * 4)
        third = second + 63
        bench.event(third, 0x32, {0: [candidate(60)]}, links=links)
        bench.write(third - 20, jm.REGION_ENABLE, (1 << 18) - 1)
        bench.write(third + 2, jm.CONTROL, jm.CONTROL_ENABLE | jm.CONTROL_COMMIT)
        fourth = third + 63
        bench.event(fourth, 0x33, {0: [candidate(60)], 5: [candidate(70, eta=300)]})
        bench.read(fourth + L + 2, jm.STICKY)
        bench.run_to(fourth + L + 4)
        kept = [(bench.frame_out(c)[0] >> 28) & 0xFF for c in (close, second, third, fourth)]
        self.assertEqual(kept, [1, 2, 1, 2])
        self.assertEqual([find(bench, c).flags for c in (close, second, third, fourth)], [0, 0, 0, 0])
        self.assertEqual(bench.expects[fourth + L + 2].data, 0)

    def test_j4_region_flag_mask(self):
        bench = Bench(regions=6, kept=4)
        bench.setup()
        routine = 0x1E8
        closes = [bench.cycle + 70 + 63 * index for index in range(5)]
        bench.event(closes[0], 0x40, flags={link: routine for link in range(6)})
        for index, flag in enumerate((0x001, 0x002, 0x004, 0x010)):
            bench.event(closes[index + 1], 0x41 + index, flags={3: flag | routine})
        bench.read(closes[0] + 30, jm.STICKY)
        bench.run_to(closes[-1] + L + 4)
        self.assertEqual(bench.expects[closes[0] + 30].data, 0)
        self.assertEqual([find(bench, close).flags for close in closes], [0] + [bit("REGION_FLAG")] * 4)

    def test_j5_zero_mask(self):
        # REGION_ENABLE committed to zero at event 0's accept: frames pend but
        # nothing closes and nothing counts. The pending COMMIT of the full
        # mask then applies only once ENABLE has been clear for four cycles
        # and nothing is in flight. ENABLE set again discards the frames, and
        # the next event closes.
        bench = Bench(regions=6, kept=4)
        bench.setup()
        close = bench.cycle + 70
        bench.event(close, 0x50)
        bench.write(close - 20, jm.REGION_ENABLE, 0)
        bench.write(close + 2, jm.CONTROL, jm.CONTROL_ENABLE | jm.CONTROL_COMMIT)
        bench.event(close + 63, 0x51)
        bench.event(close + 126, 0x52)
        bench.read(close + 150, jm.ACTIVE_OFFSET + jm.REGION_ENABLE)
        bench.write(close + 153, jm.REGION_ENABLE, 0x3F)
        bench.write(close + 156, jm.CONTROL, jm.CONTROL_ENABLE | jm.CONTROL_COMMIT)
        bench.read(close + 260, jm.STATUS)
        bench.write(close + 263, jm.CONTROL, 0)
        bench.read(close + 270, jm.ACTIVE_OFFSET + jm.REGION_ENABLE)
        bench.write(close + 273, jm.CONTROL, jm.CONTROL_ENABLE)
        bench.event(close + 340, 0x53)
        bench.read(close + 340 + L + 2, jm.EVENT_COUNT)
        bench.run_to(close + 340 + L + 4)
        self.assertEqual([record.event_id for record in bench.model.events], [0x50, 0x53])
        self.assertEqual(bench.expects[close + 150].data, 0)
        self.assertEqual(bench.expects[close + 260].data & 1, 1)
        self.assertEqual(bench.expects[close + 270].data, 0x3F)
        self.assertEqual(bench.expects[close + 340 + L + 2].data, 2)
        # The headers of 0x52 replaced the pending frames of 0x51 after the
        # accept edge of 0x50, so the next accepted event carries FRAMING
        self.assertEqual(find(bench, close + 340).flags, bit("FRAMING"))


class StickyEdges(unittest.TestCase):
    def irq_rise(self, bench, first, last):
        rises = [cycle for cycle in range(first, last) if bench.irq[cycle] and not bench.irq[cycle - 1]]
        return rises[0] if rises else None

    def test_in_frame_findings(self):
        # A finding of the word in cycle t sets its bit with the edge ending
        # t + 2, so irq is high from t + 3.
        cases = (("RANGE", [candidate(5, eta=-512)], None, 0),
                 ("CAPACITY", [candidate(5)] * 33, None, 0),
                 ("ORDER", [candidate(5), candidate(6)], None, 0),
                 ("FRAMING", [candidate(5)], 2, 0),
                 ("REGION_FLAG", [], None, 0x004))
        for name, words, count, flags in cases:
            bench = Bench()
            bench.setup(irq_enable=bit(name))
            start = bench.cycle + 10
            last = bench.frame(start, 4, 9, words, flags=flags, count=count)
            bench.run_to(last + 6)
            t = start if name == "REGION_FLAG" else last
            self.assertEqual(self.irq_rise(bench, start, last + 6), t + 3, name)
            self.assertEqual(bench.model.sticky, bit(name), name)

    def test_replaced_and_older(self):
        bench = Bench()
        bench.setup(irq_enable=bit("FRAMING"))
        start = bench.cycle + 10
        bench.frame(start, 1, 7)
        bench.word(start + 5, 1, header(8), 1)
        bench.run_to(start + 10)
        self.assertEqual(self.irq_rise(bench, start, start + 10), start + 5 + 3)

        bench = Bench()
        bench.setup(irq_enable=bit("FRAMING"))
        start = bench.cycle + 10
        bench.word(start, 0, header(5), 1)
        bench.word(start + 4, 1, header(6), 1)
        bench.run_to(start + 5)
        self.assertIsNotNone(bench.model.links[0])
        bench.run_to(start + 6)
        # pending from t + 2, discarded with the edge ending t + 2, the bit
        # one edge later
        self.assertIsNone(bench.model.links[0])
        bench.run_to(start + 12)
        self.assertEqual(self.irq_rise(bench, start, start + 12), start + 4 + 4)

    def test_older_rule_ignores_disabled_links(self):
        bench = Bench(regions=6, kept=4)
        bench.setup({jm.REGION_ENABLE: 0x3E})
        start = bench.cycle + 10
        bench.word(start, 0, header(5), 1)
        bench.word(start + 4, 1, header(6), 1)
        bench.run_to(start + 12)
        self.assertIsNotNone(bench.model.links[0])
        self.assertEqual(bench.model.sticky, 0)

    def test_discard_and_counters(self):
        bench = Bench()
        bench.setup(irq_enable=bit("DISCARD"))
        first = bench.cycle + 70
        bench.event(first, 1)
        bench.event(first + 62, 2)
        bench.event(first + 125, 3)
        second = first + 62
        bench.read(second + 4, jm.DISCARD_COUNT)
        bench.read(second + 6, jm.DISCARD_COUNT)
        bench.read(first + L, jm.EVENT_COUNT)
        bench.read(first + L + 2, jm.EVENT_COUNT)
        bench.read(first + L + 4, jm.LAST_EVENT)
        bench.run_to(first + 125 + L + 4)
        fates = [(record.event_id, record.fate) for record in bench.model.events]
        self.assertEqual(fates, [(1, "emitted"), (2, "discarded"), (3, "emitted")])
        self.assertEqual(self.irq_rise(bench, first, second + 10), second + 5)
        self.assertEqual(bench.expects[second + 4].data, 0)
        self.assertEqual(bench.expects[second + 6].data, 1)
        self.assertEqual(bench.expects[first + L].data, 0)
        self.assertEqual(bench.expects[first + L + 2].data, 1)
        self.assertEqual(bench.expects[first + L + 4].data, 1)
        self.assertEqual(bench.frame_out(first + 125)[0], head(3, bit("DISCARD"), 0, 0))

    def test_emit_edge_bits_and_last_registers(self):
        bench = Bench()
        bench.setup(irq_enable=bit("SATURATE"))
        close = bench.cycle + 70
        bench.event(close, 0x77, {0: [candidate(40000), candidate(40000)]})
        bench.read(close + L + 1, jm.LAST_MET)
        bench.read(close + L + 3, jm.LAST_HT)
        bench.run_to(close + L + 6)
        self.assertEqual(self.irq_rise(bench, close, close + L + 6), close + L + 1)
        met = find(bench, close).result.met
        self.assertEqual(bench.expects[close + L + 1].data, met[2] | met[3] << 16)
        self.assertEqual(bench.expects[close + L + 3].data, 65535)

    def test_clear_and_set_same_edge(self):
        bench = Bench()
        bench.setup(irq_enable=bit("RANGE"))
        start = bench.cycle + 10
        bench.frame(start, 2, 7, [candidate(1, eta=-512), candidate(1)])
        # RANGE sets with the edge ending t + 2, t = start + 1
        bench.write(start + 3, jm.STICKY, 0xFF)
        bench.read(start + 5, jm.STICKY)
        bench.write(start + 7, jm.STICKY, bit("RANGE"))
        bench.read(start + 9, jm.STICKY)
        bench.run_to(start + 12)
        self.assertEqual(bench.expects[start + 5].data, bit("RANGE"))
        self.assertEqual(bench.expects[start + 9].data, 0)

    def test_enable_set_edge(self):
        # A header in cycle E, the cycle whose edge sets ENABLE, is dropped
        # with its frame and raises nothing; a frame from E + 1 on closes.
        bench = Bench(regions=2, kept=1)
        start = bench.cycle + 5
        bench.write(start, jm.CONTROL, jm.CONTROL_ENABLE)
        bench.word(start, 0, header(1, flags=0x1), 1)
        bench.word(start, 1, header(1), 1)
        bench.run_to(start + 20)
        self.assertEqual(bench.model.events, [])
        self.assertEqual(bench.model.sticky, 0)
        bench.word(start + 21, 0, header(2), 1)
        bench.word(start + 21, 1, header(2), 1)
        bench.run_to(start + 30)
        self.assertEqual([record.event_id for record in bench.model.events], [2])


class LogCheck(unittest.TestCase):
    """The checker on a log that the model writes as the device, and on corrupted copies of it."""

    SCENARIO = """RESET_CYCLES 8
END 360
A 12 W 000c 000000ff f
A 15 W 0000 00000001 f
A 40 R 0018
W 30 0 8000000000087001 0
W 31 0 0000000000000040 1
W 60 1 8000000000007001 1
W 130 0 8000000000087002 0
W 131 0 0000000020000040 1
W 134 1 8000000000007002 1
A 340 R 0010
"""

    def log_lines(self):
        handle = io.StringIO()
        jet_accuracy.replay_scenario(self.SCENARIO, jm.Sizes(2, 1), handle, "test=log_check seed=1")
        return handle.getvalue().splitlines(keepends=True)

    def check(self, lines, *options):
        with tempfile.NamedTemporaryFile("w", suffix=".log", delete=False) as handle:
            handle.writelines(lines)
        try:
            with contextlib.redirect_stdout(io.StringIO()) as output:
                status = fu_jet_check.main([handle.name] + list(options))
        finally:
            os.unlink(handle.name)
        return status, output.getvalue()

    def replaced(self, lines, kind, change):
        """lines with the first line of kind changed by change(tokens)."""
        result = list(lines)
        for index, line in enumerate(result):
            tokens = line.split()
            if tokens[1] == kind:
                result[index] = " ".join(change(tokens)) + "\n"
                return result
        self.fail("no %s line" % kind)

    def test_model_log_passes(self):
        lines = self.log_lines()
        status, output = self.check(lines, "--expect-emitted", "2", "--expect-discarded", "0")
        self.assertEqual(status, 0, output)
        self.assertIn("check: 2 passed, 0 failed", output)
        self.assertEqual(sum(1 for line in lines if " OUT 0 " in line), 8)

    def test_expected_counts(self):
        status, output = self.check(self.log_lines(), "--expect-emitted", "3")
        self.assertEqual(status, 1)
        self.assertIn("scenario intends 3 emitted events", output)

    def test_corruptions_fail(self):
        lines = self.log_lines()

        def flip_out(tokens):
            tokens[3] = "%016x" % (int(tokens[3], 16) ^ 1 << 40)
            return tokens

        def read_data(tokens):
            tokens[4] = "%08x" % (int(tokens[4], 16) ^ 1) if tokens[2] == "R" else tokens[4]
            return tokens

        cases = {
            "output word": self.replaced(lines, "OUT", flip_out),
            "unparsed line": lines[:5] + ["40 BOGUS 1\n"] + lines[5:],
            "no END": [line for line in lines if not line.split()[1] == "END"],
            "no CONFIG": [line for line in lines if not line.split()[1] == "CONFIG"],
            "irq": self.replaced(lines, "IRQ", lambda tokens: tokens[:2] + ["1"]),
            "word in reset": lines[:2] + ["3 IN 0 8000000000000001 1\n"] + lines[2:],
        }
        for index, line in enumerate(lines):
            if " APB R 0018 " in line:
                cases["read data"] = lines[:index] + [" ".join(read_data(line.split())) + "\n"] + lines[index + 1:]
        self.assertEqual(len(cases), 7)
        for name, corrupted in cases.items():
            status, output = self.check(corrupted)
            self.assertEqual(status, 1, "%s: %s" % (name, output))
            self.assertIn("FAIL", output, name)


class GeneratedEvents(unittest.TestCase):
    """The accuracy generator keeps the input contract, and the float cone agrees on its events."""

    def events(self, regions):
        events = []
        for index, process in enumerate(("qcd", "top", "none", "dense")):
            settings = jet_generator.Settings("self_test", 77 + index, 6, 300.0, process)
            events += jet_generator.generate_sample(settings, regions)
        return events

    def test_frames_keep_the_contract(self):
        for regions in (18, 6, 3, 2):
            tiles = jet_generator.tiling(regions)
            for event in self.events(regions):
                self.assertEqual(len(event.frames), regions)
                for head, words in event.frames:
                    self.assertEqual(head >> 63, 1)
                    self.assertEqual((head >> 19) & 0x3F, len(words))
                    self.assertLessEqual(len(words), 32)
                    pts = [word & 0xFFFF for word in words]
                    self.assertEqual(pts, sorted(pts, reverse=True))
                    self.assertFalse(any(jm.out_of_range(word) or word >> 63 for word in words))
                # every candidate lies in its own region's tile
                for region, (_, words) in enumerate(event.frames):
                    sector, band = divmod(region, tiles.bands)
                    eta, phi = tiles.offsets()[region]
                    for word in words:
                        eta_g = jm.signed(word >> 16, 10) + eta
                        phi_g = (jm.signed(word >> 26, 10) + phi) % 1440
                        self.assertTrue(tiles.eta_edges[band] <= eta_g < tiles.eta_edges[band + 1])
                        self.assertTrue(tiles.phi_edges[sector] <= phi_g < tiles.phi_edges[sector + 1])

    def test_float_cone_agrees_without_seed_limit(self):
        tiles = jet_generator.tiling(18)
        config = jm.Config(18)
        for region, value in enumerate(tiles.register(region) for region in range(18)):
            config.registers[jm.REGION_OFFSET + 4 * region] = value
        compared = 0
        for event in self.events(18):
            kept = []
            for region, (_, words) in enumerate(event.frames):
                region_kept = []
                for word in words:
                    candidate = jm.keep_candidate(word, region, len(region_kept), config)
                    if candidate is not None and len(region_kept) < 8:
                        region_kept.append(candidate)
                kept.append(region_kept)
            result = jm.event_result(kept, jm.EventParameters())
            floats = jet_float_model.event_sums(event.frames, tiles.offsets(), jet_float_model.FloatConfig())
            self.assertEqual(result.kept, floats.kept)
            if result.seed_limit:
                continue
            compared += 1
            bit_exact = sorted((jet.seed, jet.exact_pt, jet.eta, jet.phi, jet.constituents) for jet in result.jets)
            self.assertEqual(bit_exact, sorted((jet["seed"], round(jet["pt"] * 4), jet["eta_step"], jet["phi_step"],
                                                jet["constituents"]) for jet in floats.jets))
            self.assertTrue(jet_float_model.within(result.met[2] / 4.0, floats.met))
        self.assertGreater(compared, 15)


class Reset(unittest.TestCase):
    def test_apb_in_reset(self):
        # rst_n sampled low with the edges ending 100 and 101: the logic
        # answers through 101, is in reset in 102 and 103, and works from 104
        bench = Bench(reset_cycles=4)
        read = (False, jm.STATUS, 0, 0)
        self.assertEqual(bench.model.step(100, 0, {}, read)[2].data, 0x6)
        self.assertEqual(bench.model.step(101, 0, {}, read)[2].data, 0x6)
        self.assertIsNone(bench.model.step(102, 1, {}, read)[2])
        self.assertIsNone(bench.model.step(103, 1, {}, read)[2])
        self.assertEqual(bench.model.step(104, 1, {}, read)[2].data, 0x6)

    def test_one_edge_pulse(self):
        # rst_n sampled low with the edge ending 100 alone: reset in 102 only
        bench = Bench(reset_cycles=4)
        read = (False, jm.STATUS, 0, 0)
        self.assertIsNotNone(bench.model.step(100, 0, {}, read)[2])
        self.assertIsNotNone(bench.model.step(101, 1, {}, read)[2])
        self.assertIsNone(bench.model.step(102, 1, {}, read)[2])
        self.assertEqual(bench.model.step(103, 1, {}, read)[2].data, 0x6)
        self.assertEqual(bench.model.release, 103)

    def test_reset_loses_event(self):
        bench = Bench()
        bench.setup()
        close = bench.cycle + 70
        bench.event(close, 0x10, {0: [candidate(64)]})
        bench.run_to(close + 100)
        bench.reset_cycles = 0
        # The logic runs through the edge ending A + 1 and is reset from A + 2
        self.assertIsNone(bench.model.step(bench.cycle, 0, {}, None)[0])
        self.assertIsNone(bench.model.step(bench.cycle + 1, 0, {}, None)[0])
        self.assertEqual(bench.model.events[0].fate, "in flight")
        self.assertIsNone(bench.model.step(bench.cycle + 2, 0, {}, None)[0])
        self.assertEqual(bench.model.events[0].fate, "reset")

    def test_reset_cuts_frame(self):
        # A reset whose A + 1 falls inside the result frame: the words up to
        # A + 1 leave, the rest never do
        bench = Bench()
        bench.setup()
        close = bench.cycle + 70
        bench.event(close, 0x11, {0: [candidate(64)]})
        bench.run_to(close + L - 3)
        first = bench.cycle
        outputs = [bench.model.step(first, 0, {}, None)[0], bench.model.step(first + 1, 0, {}, None)[0],
                   bench.model.step(first + 2, 0, {}, None)[0], bench.model.step(first + 3, 0, {}, None)[0]]
        self.assertIsNotNone(outputs[0])
        self.assertIsNotNone(outputs[1])
        self.assertEqual(outputs[2:], [None, None])
        self.assertEqual(bench.model.events[0].fate, "reset")


if __name__ == "__main__":
    unittest.main()
