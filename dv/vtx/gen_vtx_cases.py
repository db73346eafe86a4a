#!/usr/bin/env python3
# =============================================================================
# gen_vtx_cases.py
# Scenario generator for the vertex finder top-level tests
# =============================================================================
#
# Usage: gen_vtx_cases.py [--track-links N] <test> <scenario file>, or
# gen_vtx_cases.py --list. The test definition is
# dv/tests/cases/vtx/<test>.ini. Its recipe names one of the builders of
# recipes_vtx.py, or of the module that its recipes key names, and its seed
# fixes every random choice. --track-links gives the TRACK_LINKS of the build
# (default 18). A test that cannot apply at that size prints "skip: <reason>"
# and exits with status 3.

import argparse
import configparser
import importlib
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
CASES = HERE.parent / "tests" / "cases" / "vtx"

# -----------------------------------------------------------------------------
# Sizes, timing and registers
# -----------------------------------------------------------------------------
TRACK_LINKS     = 18
TRACK_LINKS_MIN = 2
TRACK_LINKS_MAX = 32
LINK_TRACKS     = 48
OUTPUT_LINKS    = 3
EVENT_INTERVAL  = 63
LATENCY         = 84
RESET_CYCLES    = 8
RELEASE_EDGES   = 2
TRANSFER        = 3
CLOCK_STEPS     = 8

CONTROL        = 0x000
STATUS         = 0x004
STICKY         = 0x008
IRQ_ENABLE     = 0x00C
EVENT_COUNT    = 0x010
DISCARD_COUNT  = 0x014
CONFIG_ID      = 0x018
LAST_EVENT     = 0x020
LAST_VERTEX    = 0x024
LAST_SUM0      = 0x028
LAST_SUM1      = 0x02C
TRACK_SELECT   = 0x040
PT_CAP         = 0x044
WINDOW         = 0x048
VERTEX_MIN_SUM = 0x04C
OUTPUT_MODE    = 0x050
ACTIVE_OFFSET  = 0x040

ENABLE = 0x1
COMMIT = 0x2
STICKY_ALL = 0x3F

READABLE = (CONTROL, STATUS, STICKY, IRQ_ENABLE, EVENT_COUNT, DISCARD_COUNT, CONFIG_ID, LAST_EVENT, LAST_VERTEX,
            LAST_SUM0, LAST_SUM1, TRACK_SELECT, PT_CAP, WINDOW, VERTEX_MIN_SUM, OUTPUT_MODE,
            TRACK_SELECT + ACTIVE_OFFSET, PT_CAP + ACTIVE_OFFSET, WINDOW + ACTIVE_OFFSET,
            VERTEX_MIN_SUM + ACTIVE_OFFSET, OUTPUT_MODE + ACTIVE_OFFSET)


class Skip(Exception):
    """A test that cannot apply at the size asked for."""


def need_links(count, reason):
    if TRACK_LINKS < count:
        raise Skip("%s, TRACK_LINKS is %d" % (reason, TRACK_LINKS))


# -----------------------------------------------------------------------------
# Word encoding
# -----------------------------------------------------------------------------
def field(value, width):
    return value & ((1 << width) - 1)


def header(event_id, rng=None):
    word = 1 << 63 | (event_id & 0xFFFF)
    if rng is not None and rng.random() < 0.5:
        word |= rng.getrandbits(47) << 16
    return word


def track(pt, z0, quality=15, eta=None, phi=None, reserved=0, rng=None):
    rng = rng or random
    eta = rng.randint(-511, 511) if eta is None else eta
    phi = rng.randint(-511, 511) if phi is None else phi
    return (field(pt, 16) | field(eta, 10) << 16 | field(phi, 10) << 26 | field(z0, 10) << 36
            | field(quality, 4) << 46 | field(reserved, 13) << 50)


def bin_z0(bin_index, rng=None, offset=None):
    """A z0 that falls in bin_index."""
    if offset is None:
        offset = (rng or random).randint(0, 3)
    z0 = 4 * bin_index - 512 + offset
    if z0 == -512:
        z0 = -511
    return z0


# -----------------------------------------------------------------------------
# Scenario
# -----------------------------------------------------------------------------
class Scenario:
    """Cycle-exact plan of every link word, APB transfer and reset."""

    def __init__(self, rng, case, name):
        self.rng = rng
        self.case = case
        self.name = name
        self.beats = {link: [] for link in range(TRACK_LINKS)}
        self.apb = []
        # (cycle, length) or (cycle, length, fall step, rise step)
        self.resets = []
        self.expect_emitted = None
        self.expect_discarded = None
        self.count_emitted = True
        self.end = None
        self.next_id = rng.randrange(65536)
        self.emitted = 0
        self.discarded = 0
        self.apb_cursor = RESET_CYCLES + RELEASE_EDGES + 2
        self.last_close = None

    def parameter(self, name, default):
        return type(default)(self.case.get(name, default))

    def new_id(self):
        identity = self.next_id
        self.next_id = (self.next_id + 1) & 0xFFFF
        return identity

    # APB
    def write(self, cycle, address, data, strobes=0xF):
        self.apb.append((cycle, "W", address, data, strobes))
        return cycle

    def read(self, cycle, address):
        self.apb.append((cycle, "R", address, 0, 0))
        return cycle

    def write_next(self, address, data, strobes=0xF):
        cycle = self.apb_cursor
        self.apb_cursor += TRANSFER
        return self.write(cycle, address, data, strobes)

    def read_next(self, address):
        cycle = self.apb_cursor
        self.apb_cursor += TRANSFER
        return self.read(cycle, address)

    def configure(self, fields=None, enable=True, irq=True):
        """Staging writes, a commit while idle, interrupt enables and ENABLE."""
        fields = fields or {}
        for address, value in fields.items():
            self.write_next(address, value)
        if fields:
            self.write_next(CONTROL, COMMIT)
            self.apb_cursor += 4
        if irq:
            self.write_next(IRQ_ENABLE, STICKY_ALL)
        if enable:
            self.write_next(CONTROL, ENABLE)
        self.apb_cursor += 4
        return self.apb_cursor

    # Link words
    def put(self, link, cycle, data, last):
        beats = self.beats[link]
        if beats and beats[-1][0] >= cycle:
            raise ValueError("link %d: word at cycle %d after cycle %d" % (link, cycle, beats[-1][0]))
        beats.append((cycle, data, int(last)))

    def place(self, link, words, first, last_cycle, burst=False, closing=False, anchored=False):
        """Places (data, last) words on link inside first..last_cycle.

        An anchored link puts its first word on first.
        """
        rng = self.rng
        count = len(words)
        if count == 0:
            return []
        span = last_cycle - first + 1
        if count > span:
            raise ValueError("link %d: %d words do not fit in %d cycles" % (link, count, span))
        end = last_cycle if closing else rng.randint(first + count - 1, last_cycle)
        if anchored and count > 1:
            positions = [first] + sorted(rng.sample(range(first + 1, end), count - 2)) + [end]
        elif burst:
            positions = list(range(end - count + 1, end + 1))
        else:
            positions = sorted(rng.sample(range(first, end), count - 1)) + [end]
        for cycle, (data, last) in zip(positions, words):
            self.put(link, cycle, data, last)
        return positions

    def frame(self, event_id, tracks, last=True, header_word=None):
        words = [(header_word if header_word is not None else header(event_id, self.rng), 0)]
        words += [(word, 0) for word in tracks]
        if last:
            words[-1] = (words[-1][0], 1)
        return words

    def event(self, tracks_per_link, gap=EVENT_INTERVAL, event_id=None, closing=None, burst=None, start=None,
              extra=None, trailer=None, anchored=False, accepted=True):
        """One event whose frames end by its close, gap cycles after the last close.

        tracks_per_link: list of track word lists, one per link.
        closing: links whose last word is on the close (one random link when None).
        extra: {link: [(data, last), ...]} placed before the frame on that link.
        trailer: {link: [(data, last), ...]} placed after the frame, on links
        that do not close the event.
        Returns (event ID, close cycle).
        """
        rng = self.rng
        event_id = self.new_id() if event_id is None else event_id
        previous = self.last_close if self.last_close is not None else self.apb_cursor
        close = previous + gap
        first = previous + 1 if start is None else start
        if closing is None:
            closing = {rng.randrange(TRACK_LINKS)}
        for link in range(TRACK_LINKS):
            words = []
            if extra and link in extra:
                words += extra[link]
            words += self.frame(event_id, tracks_per_link[link])
            if trailer and link in trailer and link not in closing:
                words += trailer[link]
            link_burst = rng.random() < 0.25 if burst is None else burst
            self.place(link, words, first, close, burst=link_burst, closing=link in closing, anchored=anchored)
        self.last_close = close
        if accepted:
            self.emitted += 1
        return event_id, close

    def finish(self, drain=LATENCY + 40):
        last_apb = max((entry[0] for entry in self.apb), default=0)
        last_beat = max((beats[-1][0] for beats in self.beats.values() if beats), default=0)
        ends = [last_apb + 4, last_beat + drain, self.apb_cursor]
        if self.last_close is not None:
            ends.append(self.last_close + drain)
        for cycle, length, *_ in self.resets:
            ends.append(cycle + length + 20)
        self.end = max(ends) if self.end is None else self.end
        if self.expect_emitted is None and self.count_emitted:
            self.expect_emitted = self.emitted

    def lines(self):
        out = ["# Generated by dv/vtx/gen_vtx_cases.py from dv/tests/cases/vtx/%s.ini" % self.name,
               "TEST %s" % self.name, "SEED %d" % self.case_seed, "RESET_CYCLES %d" % RESET_CYCLES,
               "END %d" % self.end]
        if self.expect_emitted is not None:
            out.append("EXPECT_EMITTED %d" % self.expect_emitted)
        if self.expect_discarded is not None:
            out.append("EXPECT_DISCARDED %d" % self.expect_discarded)
        previous = RESET_CYCLES
        for reset in sorted(self.resets):
            cycle, length = reset[:2]
            if cycle <= previous:
                raise ValueError("reset at cycle %d does not start after the previous one has ended" % cycle)
            previous = cycle + length
            if any(not 0 < step < CLOCK_STEPS for step in reset[2:]):
                raise ValueError("reset at cycle %d has a step outside the cycle" % cycle)
            out.append("R " + " ".join("%d" % value for value in reset))
        previous = 0
        for cycle, kind, address, data, strobes in sorted(self.apb, key=lambda entry: entry[0]):
            if cycle < previous + TRANSFER:
                raise ValueError("APB transfer at cycle %d overlaps the one at cycle %d" % (cycle, previous))
            if cycle <= RESET_CYCLES:
                raise ValueError("APB transfer at cycle %d is inside the first reset" % cycle)
            previous = cycle
            if kind == "W":
                out.append("A %d W %04x %08x %x" % (cycle, address, data & 0xFFFFFFFF, strobes))
            else:
                out.append("A %d R %04x" % (cycle, address))
        for link in range(TRACK_LINKS):
            for cycle, data, last in self.beats[link]:
                out.append("W %d %d %016x %d" % (cycle, link, data, last))
        return out


# -----------------------------------------------------------------------------
# Test definitions
# -----------------------------------------------------------------------------
def read_case(name):
    path = CASES / ("%s.ini" % name)
    if not path.is_file():
        raise SystemExit("error: no test definition %s" % path)
    parser = configparser.ConfigParser()
    parser.read(path)
    if "case" not in parser:
        raise SystemExit("error: %s has no [case] section" % path)
    return dict(parser["case"])


def scenario_lines(name, track_links=TRACK_LINKS):
    global TRACK_LINKS
    # The recipes take the sizes from this module by name when they are
    # imported, so the running script stands in for it with its size set
    # first.
    TRACK_LINKS = track_links
    sys.modules.setdefault("gen_vtx_cases", sys.modules[__name__])
    sys.path.insert(0, str(HERE))
    case = read_case(name)
    recipes = importlib.import_module(case.get("recipes", "recipes_vtx")).RECIPES
    recipe = case.get("recipe", name)
    if recipe not in recipes:
        raise SystemExit("error: unknown recipe %s" % recipe)
    seed = int(case["seed"])
    # Helpers called without a generator draw from the module's, so it is
    # seeded too and a test stays fixed by its seed.
    random.seed(seed)
    scenario = Scenario(random.Random(seed), case, name)
    scenario.case_seed = seed
    recipes[recipe](scenario)
    scenario.finish()
    return scenario.lines()


def main():
    parser = argparse.ArgumentParser(description="Write the scenario file of one vertex finder test")
    parser.add_argument("test", nargs="?")
    parser.add_argument("output", nargs="?")
    parser.add_argument("--track-links", type=int, default=TRACK_LINKS,
                        help="TRACK_LINKS of the build, %d to %d" % (TRACK_LINKS_MIN, TRACK_LINKS_MAX))
    parser.add_argument("--list", action="store_true", help="list the test definitions")
    arguments = parser.parse_args()
    if arguments.list:
        for path in sorted(CASES.glob("*.ini")):
            print(path.stem)
        return 0
    if not arguments.test or not arguments.output:
        parser.error("give a test name and an output file")
    if not TRACK_LINKS_MIN <= arguments.track_links <= TRACK_LINKS_MAX:
        parser.error("TRACK_LINKS must be %d to %d" % (TRACK_LINKS_MIN, TRACK_LINKS_MAX))
    try:
        lines = scenario_lines(arguments.test, arguments.track_links)
    except Skip as reason:
        print("skip: %s" % reason)
        return 3
    output = pathlib.Path(arguments.output)
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
