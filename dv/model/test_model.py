#!/usr/bin/env python3
# =============================================================================
# test_model.py
# Hand-worked self-tests of the reference model
# =============================================================================

import contextlib
import io
import math
import os
import sys
import tempfile
import types
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fu_check  # noqa: E402
import fu_model as fm  # noqa: E402


# -----------------------------------------------------------------------------
# Word builders
# -----------------------------------------------------------------------------

def header(event_id, mode=0):
    return (1 << 63) | (mode << 16) | event_id


def track_word(pt, eta, phi, z0=0, quality=0):
    return pt | ((eta & 0x3FF) << 16) | ((phi & 0x3FF) << 26) | ((z0 & 0x3FF) << 36) | (quality << 46)


def cluster_word(pt, eta, phi, em_flag=0):
    return pt | ((eta & 0x3FF) << 16) | ((phi & 0x3FF) << 26) | (em_flag << 36)


def vertex_word(z0_0=0, valid_0=0, z0_1=0, valid_1=0):
    return (z0_0 & 0x3FF) | (valid_0 << 10) | ((z0_1 & 0x3FF) << 16) | (valid_1 << 26)


def open_config(core=200, margin=50):
    config = fm.EventConfig()
    config.eta_core = core
    config.eta_margin = margin
    config.phi_core = core
    config.phi_margin = margin
    return config


class Bench:
    """Steps FuModel edge by edge and records its output."""

    def __init__(self):
        self.model = fm.FuModel()
        self.cycle = 0
        self.handshakes = []
        self.presents = []
        self.model.set_rst_n(0, 0)
        self.model.set_rst_n(1, 1)
        self.step_to(5)

    def step(self, words=None, apb=None, tready=None):
        if tready is not None:
            self.model.tready = tready
        handshake, _, present, expect = self.model.edge(self.cycle, words or {}, apb)
        if handshake is not None:
            self.handshakes.append((self.cycle, handshake[0], handshake[1]))
        if present is not None:
            self.presents.append((self.cycle, present))
        self.cycle += 1
        return expect

    def step_to(self, cycle, tready=None):
        while self.cycle < cycle:
            self.step(tready=tready)

    def write(self, address, data, strobes=0xF):
        return self.step(apb=(True, address, data, strobes))

    def read(self, address):
        return self.step(apb=(False, address, 0, 0))

    def empty_event(self, event_id, mode):
        words = {link: (header(event_id), 1) for link in fm.LINKS}
        words["vertex"] = (header(event_id, mode), 1)
        self.step(words)
        return self.cycle - 1


# -----------------------------------------------------------------------------
# Coordinates
# -----------------------------------------------------------------------------

class CoordinateTest(unittest.TestCase):

    def test_phi_wrap(self):
        self.assertEqual(fm.wrap_phi(719), 719)
        self.assertEqual(fm.wrap_phi(720), -720)
        self.assertEqual(fm.wrap_phi(-720), -720)
        self.assertEqual(fm.wrap_phi(-721), 719)
        config = open_config(core=200, margin=50)
        config.offsets["track"] = (0, 1023)
        status, track = fm.check_object("track", track_word(100, 0, 511), config)
        self.assertEqual(status, "ok")
        self.assertEqual(track.phi, 94)
        config.offsets["track"] = (0, -1024)
        status, track = fm.check_object("track", track_word(100, 0, -511), config)
        self.assertEqual(track.phi, -95)

    def test_half_open_core(self):
        config = open_config(core=100, margin=20)
        cases = {-121: "range", -120: True, -101: True, -100: False, 99: False, 100: True, 119: True, 120: "range"}
        for eta, expected in cases.items():
            status, obj = fm.check_object("hadronic", cluster_word(50, eta, 0), config)
            if expected == "range":
                self.assertEqual(status, "range", eta)
            else:
                self.assertEqual(status, "ok", eta)
                self.assertEqual(obj.overlap, expected, eta)

    def test_span_limit_and_reserved(self):
        config = open_config(core=400, margin=400)
        status, obj = fm.check_object("em", cluster_word(5, 511, 0), config)
        self.assertEqual((status, obj.overlap), ("ok", True))
        self.assertEqual(fm.check_object("em", cluster_word(5, -512, 0), config)[0], "range")
        self.assertEqual(fm.check_object("em", cluster_word(5, 0, 0) | (1 << 36), config)[0], "range")
        self.assertEqual(fm.check_object("hadronic", cluster_word(5, 0, 0, 1), config)[0], "ok")
        self.assertEqual(fm.check_object("track", track_word(5, 0, 0, z0=-512), config)[0], "range")
        self.assertEqual(fm.check_object("vertex", 1 << 27, config)[0], "range")


# -----------------------------------------------------------------------------
# PUPPI arithmetic
# -----------------------------------------------------------------------------

class PuppiArithmeticTest(unittest.TestCase):

    def test_reciprocal(self):
        self.assertEqual(fm.reciprocal(32), 32768)
        self.assertEqual(fm.reciprocal(0), 32768)
        self.assertEqual(fm.reciprocal(33), 31775)
        self.assertEqual(fm.reciprocal(64), 16257)
        self.assertEqual(fm.reciprocal(100), 10434)
        self.assertEqual(fm.reciprocal(16383), 65)

    def test_log2_table(self):
        for mantissa in range(64):
            expected = math.floor(64 * math.log2(1 + mantissa / 64) + 0.5)
            self.assertEqual(fm.LOG2_TABLE[mantissa], expected, mantissa)
        self.assertIsNone(fm.log2_fixed(0))
        self.assertEqual(fm.log2_fixed(1), 0)
        self.assertEqual(fm.log2_fixed(3), 64 + 37)
        self.assertEqual(fm.log2_fixed(1 << 23), 64 * 23)
        self.assertEqual(fm.log2_fixed(165642), 64 * 17 + 21)
        self.assertEqual(fm.logistic_index(165642, 1000, 0), 109)
        self.assertEqual(fm.logistic_index(165642, 1000, 3), 14)
        self.assertEqual(fm.logistic_index(165642, 1200, 0), 0)
        self.assertEqual(fm.logistic_index(1 << 23, 0, 0), 255)

    def test_pair_term_and_self(self):
        logistic = list(range(256))
        results = fm.puppi_weights([(0, 10, 0), (1, 0, 0)],
                                   [(None, 400, 0, 0), (1, 400, 0, 0)],
                                   1000, 1000, 0, logistic)
        self.assertEqual(results[0].total, 2 * 331284)
        self.assertEqual(results[1].total, 32768 * 65025 >> 11)
        self.assertFalse(results[0].saturated)


# -----------------------------------------------------------------------------
# Linking and sums
# -----------------------------------------------------------------------------

class LinkTest(unittest.TestCase):

    def test_muon_arbitration_tie(self):
        tracks = [(0, 0, 0), (1, 50, 0)]
        muons = [(0, 3, 4), (1, -3, -4)]
        links = fm.link_event(tracks, [], muons, 0, 5000)
        self.assertEqual(links[0].muon, 0)
        self.assertIsNone(links[1].muon)

    def test_muon_arbitration_distance(self):
        links = fm.link_event([(0, 0, 0)], [], [(0, 4, 4), (1, 3, 4)], 0, 5000)
        self.assertEqual(links[0].muon, 1)

    def test_muon_track_tie(self):
        links = fm.link_event([(3, 0, 0), (7, 10, 0)], [], [(0, 5, 0)], 0, 5000)
        self.assertEqual(links[3].muon, 0)
        self.assertIsNone(links[7].muon)

    def test_cluster_tie_and_cut(self):
        clusters = [(21, 0, 5, True), (4, 0, -5, False), (5, 100, 100, False)]
        links = fm.link_event([(0, 0, 0)], clusters, [], 25, 0)
        self.assertEqual((links[0].cluster, links[0].cluster_em), (4, False))
        links = fm.link_event([(0, 0, 0)], clusters, [], 24, 0)
        self.assertIsNone(links[0].cluster)

    def test_delta_saturation(self):
        self.assertEqual(fm.delta_r2(300, 0, -300, 0), 127 * 127)
        self.assertEqual(fm.delta_r2(300, -300, -300, 300), 32258)

    def test_cluster_sum_saturation(self):
        links = {index: fm.TrackLink(cluster=2) for index in range(5)}
        sums = fm.cluster_track_sums([(index, 65535) for index in range(5)], links)
        self.assertEqual(sums[2], 262143)
        sums = fm.cluster_track_sums([(index, 65535) for index in range(4)], links)
        self.assertEqual(sums[2], 262140)
        links[4].muon = 0
        sums = fm.cluster_track_sums([(index, 65535) for index in range(5)], links)
        self.assertEqual(sums[2], 262140)


# -----------------------------------------------------------------------------
# Sort
# -----------------------------------------------------------------------------

class SortTest(unittest.TestCase):

    def test_equal_key_tie(self):
        ordered, truncated = fm.sort_keys([(100, 5), (100, 33), (200, 40), (100, 2)])
        self.assertEqual(ordered, [(200, 40), (100, 2), (100, 5), (100, 33)])
        self.assertFalse(truncated)

    def test_truncation(self):
        candidates = [(7, index) for index in range(40)]
        ordered, truncated = fm.sort_keys(candidates, 32)
        self.assertTrue(truncated)
        self.assertEqual([index for _, index in ordered], list(range(32)))


# -----------------------------------------------------------------------------
# Whole event
# -----------------------------------------------------------------------------

def barrel_config():
    config = open_config(core=200, margin=50)
    config.gain = [256] * fm.GAIN_ENTRIES
    config.logistic = [index & 0xFF for index in range(fm.LOGISTIC_ENTRIES)]
    mode = config.modes[fm.BARREL]
    mode.cluster_cut = 1000
    mode.z0_cut = (10, 10, 10)
    mode.cone = 1000
    mode.logistic_base = 1000
    return config


class EventTest(unittest.TestCase):

    def test_barrel_event(self):
        frames = {"track": [track_word(400, 0, 0)],
                  "hadronic": [cluster_word(1000, 10, 0)],
                  "vertex": [vertex_word(0, 1)]}
        result = fm.compute_event(0x1234, fm.BARREL, frames, barrel_config(), fm.Sizes())
        words = result.output_words(0)
        self.assertEqual(words[0], (1 << 63) | (2 << 19) | 0x1234)
        self.assertEqual(words[1], (32 << 47) | (4 << 44) | (173 << 36) | (10 << 16) | 405)
        self.assertEqual(words[2], (255 << 36) | 400)

    def test_neutral_clamped_to_raw(self):
        config = barrel_config()
        config.gain = [1023] * fm.GAIN_ENTRIES
        frames = {"em": [cluster_word(100, 0, 0)]}
        result = fm.compute_event(1, fm.BARREL, frames, config, fm.Sizes())
        self.assertEqual(result.neutrals[0].pt, 100)
        self.assertTrue(result.flags & (1 << fm.FLAG_NO_VERTEX))

    def test_mode_three(self):
        result = fm.compute_event(7, fm.RESERVED, {"track": [track_word(1, 0, 0)]}, barrel_config(), fm.Sizes())
        self.assertEqual(result.output_words(3), [(1 << 63) | (3 << 34) | (1 << 30) | (1 << 28) | (3 << 16) | 7])


# -----------------------------------------------------------------------------
# Reduced size
# -----------------------------------------------------------------------------

def reduced_sizes():
    return fm.Sizes(tracks=8, hadronic=6, em=4, muons=2, pair_units=2, link_lanes=3, candidates=8)


class ReducedSizeTest(unittest.TestCase):

    def test_neutral_limit_follows_pair_units(self):
        self.assertEqual(fm.Sizes().neutral_limit, 32)
        self.assertEqual(reduced_sizes().neutral_limit, 4)

    def test_puppi_saturate_rise_follows_pair_units(self):
        self.assertEqual(fm.Sizes().event_sticky_delays()[fm.FLAG_PUPPI_SATURATE], 221)
        self.assertEqual(fm.Sizes(pair_units=9).event_sticky_delays()[fm.FLAG_PUPPI_SATURATE], 214)
        self.assertEqual(reduced_sizes().event_sticky_delays()[fm.FLAG_NEUTRAL_TRUNC], 120)

    def test_neutral_truncation(self):
        hadronic = [cluster_word(50, 0, 0), cluster_word(90, 0, 0), cluster_word(90, 0, 0),
                    cluster_word(70, 0, 0), cluster_word(300, 210, 0), cluster_word(20, 0, 0)]
        em = [cluster_word(90, 0, 0), cluster_word(60, 0, 0), cluster_word(500, 210, 0), cluster_word(80, 0, 0)]
        frames = {"hadronic": hadronic, "em": em, "vertex": [vertex_word(0, 1)]}
        result = fm.compute_event(2, fm.BARREL, frames, barrel_config(), reduced_sizes())
        self.assertTrue(result.flags & (1 << fm.FLAG_NEUTRAL_TRUNC))
        self.assertEqual([n.position for n in result.neutrals], [1, 2, 6, 9])
        self.assertEqual([n.number for n in result.neutrals], [0, 1, 2, 3])
        self.assertEqual([n.pt for n in result.neutrals], [90, 90, 90, 80])
        self.assertEqual([n.is_em for n in result.neutrals], [False, False, True, True])
        full = fm.compute_event(2, fm.BARREL, frames, barrel_config(), fm.Sizes())
        self.assertFalse(full.flags & (1 << fm.FLAG_NEUTRAL_TRUNC))
        self.assertEqual(len(full.neutrals), 10)

    def test_neutral_limit_boundary(self):
        clusters = [cluster_word(40 + index, 0, 0) for index in range(5)]
        at_limit = fm.compute_event(3, fm.BARREL, {"hadronic": clusters[:4], "vertex": [vertex_word(0, 1)]},
                                    barrel_config(), reduced_sizes())
        self.assertFalse(at_limit.flags & (1 << fm.FLAG_NEUTRAL_TRUNC))
        self.assertEqual(len(at_limit.neutrals), 4)
        over = fm.compute_event(3, fm.BARREL, {"hadronic": clusters, "vertex": [vertex_word(0, 1)]},
                                barrel_config(), reduced_sizes())
        self.assertTrue(over.flags & (1 << fm.FLAG_NEUTRAL_TRUNC))
        self.assertEqual([n.position for n in over.neutrals], [1, 2, 3, 4])

    def test_candidate_truncation(self):
        config = barrel_config()
        config.logistic = [255] * fm.LOGISTIC_ENTRIES
        tracks = [track_word(100 * (index + 1), -150, -150) for index in range(8)]
        clusters = [cluster_word(1000 + 4 * index, 150, 150) for index in range(5)]
        frames = {"track": tracks, "hadronic": clusters, "vertex": [vertex_word(0, 1)]}
        result = fm.compute_event(4, fm.BARREL, frames, config, reduced_sizes())
        expected_flags = (1 << fm.FLAG_NEUTRAL_TRUNC) | (1 << fm.FLAG_CANDIDATE_TRUNC)
        self.assertEqual(result.flags, expected_flags)
        self.assertEqual(result.count, 8)
        self.assertEqual([(c.key, c.index) for c in result.candidates],
                         [(1012, 35), (1008, 34), (1004, 33), (1000, 32), (800, 7), (700, 6), (600, 5), (500, 4)])
        words = result.output_words(0)
        self.assertEqual(words[0], (1 << 63) | (expected_flags << 25) | (8 << 19) | 4)
        full = fm.compute_event(4, fm.BARREL, frames, config, fm.Sizes())
        self.assertEqual(full.flags, 0)
        self.assertEqual(full.count, 13)

    def test_reaches_needs_an_emitted_event_with_the_flag(self):
        bench = Bench()
        bench.write(fm.CONTROL, 1)
        bench.step_to(bench.cycle + 3)
        bench.empty_event(9, fm.RESERVED)
        holder = types.SimpleNamespace(model=bench.model)
        self.assertFalse(fu_check.reached(holder, fm.FLAG_MODE))
        bench.step_to(bench.cycle + fm.LATENCY + 10, tready=1)
        self.assertEqual(bench.model.events[0].fate, "emitted")
        self.assertTrue(fu_check.reached(holder, fm.FLAG_MODE))
        self.assertFalse(fu_check.reached(holder, fm.FLAG_NEUTRAL_TRUNC))

    def test_checker_reads_reduced_sizes(self):
        config = {"TRACKS": "8", "HADRONIC": "6", "EM": "4", "MUONS": "2", "PAIR_UNITS": "2",
                  "LINK_LANES": "3", "CANDIDATES": "8"}
        checker = fu_check.Checker([], config, 0)
        self.assertEqual(checker.model.sizes, reduced_sizes())
        self.assertEqual(checker.model.sizes.neutral_limit, 4)


# -----------------------------------------------------------------------------
# Cycle model
# -----------------------------------------------------------------------------

class StickyTest(unittest.TestCase):

    def rise_cycle(self, bench, bit, until):
        """First cycle at which a STICKY read sees the bit, stepping one read per cycle."""
        while bench.cycle < until:
            if (bench.read(fm.STICKY).data >> bit) & 1:
                return bench.cycle - 1
        return None

    def test_framing_rises_three_edges_after_the_word(self):
        bench = Bench()
        bench.write(fm.CONTROL, 1)
        bench.step({"track": (header(4), 1)})
        replacing = bench.cycle
        bench.step({"track": (header(5), 1)})
        self.assertEqual(self.rise_cycle(bench, fm.FLAG_FRAMING, replacing + 10),
                         replacing + fm.STICKY_DELAY_FRAMING + 1)

    def test_range_rises_four_edges_after_the_word(self):
        bench = Bench()
        bench.write(fm.CONTROL, 1)
        bench.step({"em": (header(4), 0)})
        word = bench.cycle
        bench.step({"em": (cluster_word(10, -512, 0), 1)})
        self.assertEqual(self.rise_cycle(bench, fm.FLAG_RANGE, word + 10), word + fm.STICKY_DELAY_OBJECT + 1)

    def test_set_wins_over_clear(self):
        bench = Bench()
        bench.write(fm.CONTROL, 1)
        bench.step({"track": (header(4), 1)})
        replacing = bench.cycle
        bench.step({"track": (header(5), 1)})
        bench.step_to(replacing + fm.STICKY_DELAY_FRAMING)
        bench.write(fm.STICKY, 1 << fm.FLAG_FRAMING)
        self.assertEqual(bench.read(fm.STICKY).data, 1 << fm.FLAG_FRAMING)
        bench.write(fm.STICKY, 1 << fm.FLAG_FRAMING)
        self.assertEqual(bench.read(fm.STICKY).data, 0)


class EnableTest(unittest.TestCase):

    def test_enable_sampled_in_the_last_word_cycle(self):
        words = {link: (header(7), 1) for link in fm.LINKS}
        for offset, closes in ((-2, False), (-1, False), (0, True), (1, True)):
            bench = Bench()
            bench.write(fm.CONTROL, 1)
            close = bench.cycle + 4
            while bench.cycle < close + 10:
                apb = (True, fm.CONTROL, 0, 0xF) if bench.cycle == close + offset else None
                bench.step(words if bench.cycle == close else None, apb)
            self.assertEqual(len(bench.model.events), int(closes), offset)

    def test_close_under_way_is_not_idle(self):
        bench = Bench()
        bench.write(fm.CONTROL, 1)
        close = bench.cycle + 2
        bench.step_to(close)
        words = {link: (header(7), 1) for link in fm.LINKS}
        words["vertex"] = (header(7, fm.RESERVED), 1)
        bench.step(words, apb=(True, fm.CONTROL, 0, 0xF))
        bench.step()
        self.assertEqual(bench.write(0x4018, 5).error, 1)
        swap = bench.write(fm.CONTROL, 2)
        self.assertEqual(swap.error, 0)
        self.assertEqual(bench.read(fm.STATUS).data, 0x02 | 0x04)
        self.assertEqual(bench.model.events[0].bank, 0)


class ResetTest(unittest.TestCase):
    """rst_n sampled low at edge A: normal through edge A + 1, reset from cycle A + 2."""

    def reset(self, bench, length):
        """Samples rst_n low at the bench's next edge A and high at A + length."""
        first = bench.cycle
        bench.model.set_rst_n(first, 0)
        return first, first + length

    def step_with_rst_n(self, bench, release, **arguments):
        if bench.cycle == release:
            bench.model.set_rst_n(release, 1)
        return bench.step(**arguments)

    def test_apb_through_assertion_and_release(self):
        bench = Bench()
        bench.write(fm.IRQ_ENABLE, 0x7FF)
        first, release = self.reset(bench, 3)
        self.assertIsNotNone(bench.write(fm.CONTROL, 1))
        self.assertIsNone(bench.read(fm.CONTROL))
        self.assertEqual(bench.cycle, first + 2)
        for cycle in range(first + 2, release + 2):
            self.assertIsNone(self.step_with_rst_n(bench, release, apb=(False, fm.CONTROL, 0, 0)))
        self.assertEqual(bench.cycle, release + 2)
        self.assertEqual(bench.read(fm.IRQ_ENABLE).data, 0)
        self.assertEqual(bench.read(fm.CONTROL).data, 0)

    def test_table_write_before_reset_is_kept(self):
        bench = Bench()
        self.assertEqual(bench.write(0x4400, 0x155).error, 0)
        self.reset(bench, 2)
        self.assertEqual(bench.write(0x4404, 0x0AA).error, 0)
        bench.step()
        release = bench.cycle - 1
        bench.model.set_rst_n(release, 1)
        bench.step_to(release + 2)
        self.assertEqual(bench.read(0x4400).data, 0x155)
        self.assertEqual(bench.read(0x4404).data, 0x0AA)

    def test_single_edge_pulse(self):
        bench = Bench()
        first, release = self.reset(bench, 1)
        self.assertIsNotNone(self.step_with_rst_n(bench, release, apb=(False, fm.CONTROL, 0, 0)))
        self.assertIsNone(self.step_with_rst_n(bench, release, apb=(False, fm.CONTROL, 0, 0)))
        self.assertIsNone(bench.read(fm.CONTROL))
        self.assertEqual(bench.cycle, release + 2)
        self.assertIsNotNone(bench.read(fm.CONTROL))

    def test_handshake_in_cycle_a_plus_1(self):
        for offset, fate in ((1, "emitted"), (2, "reset")):
            bench = Bench()
            bench.write(fm.CONTROL, 1)
            close = bench.empty_event(1, fm.RESERVED)
            bench.step_to(close + fm.LATENCY - offset, tready=1)
            self.reset(bench, 4)
            bench.step_to(close + fm.LATENCY + 4, tready=1)
            self.assertEqual([cycle for cycle, _, _ in bench.handshakes],
                             [close + fm.LATENCY] if fate == "emitted" else [], offset)
            self.assertEqual(bench.model.events[0].fate, fate, offset)

    def test_close_at_a_plus_1_is_lost(self):
        bench = Bench()
        bench.write(fm.CONTROL, 1)
        first, _ = self.reset(bench, 6)
        bench.step()
        bench.empty_event(1, fm.RESERVED)
        bench.empty_event(2, fm.RESERVED)
        self.assertEqual([(record.event_id, record.fate, record.end) for record in bench.model.events],
                         [(1, "reset", first + 1)])


class CheckerTimingTest(unittest.TestCase):
    """The log checker takes a sticky rise only in its own cycle."""

    def check(self, irq_cycle):
        lines = ["0 RESET 0", "0 READY 1", "5 RESET 1",
                 "10 APB W 000c 000007ff f 0",
                 "13 APB W 0000 00000001 f 0",
                 "20 IN track 8000000000000004 1",
                 "21 IN track 8000000000000005 1",
                 "%d IRQ 1" % irq_cycle,
                 "40 END"]
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "sim.log")
            with open(path, "w") as handle:
                handle.write("\n".join(lines) + "\n")
            with contextlib.redirect_stdout(io.StringIO()):
                return fu_check.main([path, "--expect-events", "0"])

    def test_framing_rise_cycle_exact(self):
        rise = 21 + fm.STICKY_DELAY_FRAMING + 1
        self.assertEqual(self.check(rise), 0)
        self.assertEqual(self.check(rise - 1), 1)
        self.assertEqual(self.check(rise + 1), 1)


class ScheduleTest(unittest.TestCase):

    def test_latency_and_drop_with_slack_zero(self):
        bench = Bench()
        bench.write(fm.CONTROL, 1)
        first = bench.empty_event(1, fm.RESERVED)
        bench.step_to(first + 63)
        second = bench.empty_event(2, fm.RESERVED)
        bench.step_to(second + 63)
        third = bench.empty_event(3, fm.RESERVED)
        bench.step_to(first + fm.LATENCY, tready=1)
        bench.step_to(second + fm.LATENCY + 1, tready=0)
        bench.step_to(third + fm.LATENCY + 5, tready=1)
        self.assertEqual(bench.presents[0][0], first + fm.LATENCY)
        self.assertEqual([cycle for cycle, _, _ in bench.handshakes],
                         [second + fm.LATENCY + 1, third + fm.LATENCY])
        self.assertEqual(bench.handshakes[1][1] >> 34 & 0xFF, 1)
        self.assertEqual(bench.model.events[1].fate, "dropped")
        self.assertEqual(bench.model.events[1].end, second + fm.LATENCY - 1)
        self.assertEqual(bench.read(fm.DROP_COUNT).data, 1)
        self.assertEqual(bench.read(fm.EVENT_COUNT).data, 2)
        sticky = bench.read(fm.STICKY)
        self.assertEqual(sticky.data & ~sticky.dont_care,
                         (1 << fm.FLAG_MODE) | (1 << fm.FLAG_NO_VERTEX) | (1 << fm.FLAG_OUTPUT_DROP)
                         | (1 << fm.FLAG_OUTPUT_STALL))

    def test_single_stall_sets_output_stall(self):
        bench = Bench()
        bench.write(fm.CONTROL, 1)
        first = bench.empty_event(9, fm.RESERVED)
        bench.step_to(first + fm.LATENCY + 1, tready=0)
        bench.step_to(first + fm.LATENCY + 10, tready=1)
        self.assertEqual(bench.handshakes[0][0], first + fm.LATENCY + 1)
        sticky = bench.read(fm.STICKY)
        self.assertEqual(sticky.data & (1 << fm.FLAG_OUTPUT_STALL), 1 << fm.FLAG_OUTPUT_STALL)
        self.assertEqual(bench.read(fm.DROP_COUNT).data, 0)

    def test_discard_inside_spacing(self):
        bench = Bench()
        bench.write(fm.CONTROL, 1)
        first = bench.empty_event(1, fm.RESERVED)
        bench.step_to(first + 62)
        bench.empty_event(2, fm.RESERVED)
        bench.step_to(first + 63 + 62)
        bench.empty_event(3, fm.RESERVED)
        bench.step_to(first + 500, tready=1)
        fates = [record.fate for record in bench.model.events]
        self.assertEqual(fates, ["emitted", "discarded", "emitted"])
        self.assertEqual((bench.handshakes[1][1] >> 25) & 0x1FF, (1 << fm.FLAG_DISCARD) | (1 << fm.FLAG_MODE) | (1 << fm.FLAG_NO_VERTEX))
        self.assertEqual(bench.read(fm.DISCARD_COUNT).data, 1)

    def test_replaced_frame_flags_framing(self):
        bench = Bench()
        bench.write(fm.CONTROL, 1)
        bench.step({"track": (header(4), 1)})
        bench.step({"track": (header(5), 1)})
        close = bench.empty_event(5, fm.RESERVED)
        bench.step_to(close + fm.LATENCY + 1, tready=1)
        self.assertEqual((bench.handshakes[0][1] >> 25) & 0x1FF, (1 << fm.FLAG_FRAMING) | (1 << fm.FLAG_MODE) | (1 << fm.FLAG_NO_VERTEX))

    def test_bank_write_rules(self):
        bench = Bench()
        self.assertEqual(bench.write(0x4018, 5).error, 0)
        bench.write(fm.CONTROL, 1)
        self.assertEqual(bench.write(0x4018, 7).error, 1)
        self.assertEqual(bench.write(0x8018, 7).error, 0)
        self.assertEqual(bench.read(0x8018).data, 7)
        self.assertEqual(bench.write(0x8400, 0x3FF, 0x1).error, 1)
        self.assertEqual(bench.write(0x8400, 0x3FF, 0x3).error, 0)
        self.assertEqual(bench.read(0x8400).data, 0x3FF)
        bench.write(fm.CONTROL, 3)
        self.assertEqual(bench.read(fm.STATUS).data, 0x12)
        self.assertEqual(bench.write(0x8018, 1).error, 1)
        self.assertEqual(bench.read(0x0020).error, 1)
        self.assertEqual(bench.read(0x0002).error, 1)


if __name__ == "__main__":
    unittest.main()
