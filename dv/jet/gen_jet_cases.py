#!/usr/bin/env python3
# =============================================================================
# gen_jet_cases.py
# Scenario generator for the jet engine top-level tests
# =============================================================================
#
# Usage: gen_jet_cases.py [--regions N] [--kept K] <test> <scenario file>, or
# gen_jet_cases.py --list. The test definition is
# dv/tests/cases/jet/<test>.ini. Its recipe names one of the builders of
# recipes_jet.py, or of the module that its recipes key names, and its seed
# fixes every random choice. A recipe that cannot apply at the given size
# prints "skip: <reason>" and exits with status 3.

import argparse
import configparser
import importlib
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
CASES = HERE.parent / "tests" / "cases" / "jet"

# -----------------------------------------------------------------------------
# Sizes, timing and registers
# -----------------------------------------------------------------------------
REGIONS        = 18
KEPT           = 8
EVENT_INTERVAL = 63
LATENCY        = 196
RESET_CYCLES   = 8
RELEASE_EDGES  = 2
ASSERT_EDGES   = 2
CYCLE_TIME     = 10
HALF_CYCLE     = CYCLE_TIME // 2
TRANSFER       = 3
CAPACITY       = 32
SEEDS          = 10
SEED_EXAMINE   = 48
PHI_STEPS      = 1440
CONE_R2_MAX    = 16129
PT_MAX         = 0xFFFF

CONTROL          = 0x000
STATUS           = 0x004
STICKY           = 0x008
IRQ_ENABLE       = 0x00C
EVENT_COUNT      = 0x010
DISCARD_COUNT    = 0x014
CONFIG_ID        = 0x018
LAST_EVENT       = 0x020
LAST_MET         = 0x024
LAST_HT          = 0x028
TYPE_MASK        = 0x040
CANDIDATE_PT_MIN = 0x044
SEED_PT_MIN      = 0x048
CONE_R2          = 0x04C
HT_JET_PT_MIN    = 0x050
HT_ETA_MAX       = 0x054
REGION_ENABLE    = 0x058
REGION_FLAG_MASK = 0x05C
REGION_OFFSET    = 0x080
ACTIVE_OFFSET    = 0x100
REGION_SLOTS     = 32

ENABLE = 0x1
COMMIT = 0x2
STICKY_ALL = 0xFF

# Event flags, also the STICKY bits
FLAG_CAPACITY    = 0
FLAG_RANGE       = 1
FLAG_FRAMING     = 2
FLAG_DISCARD     = 3
FLAG_ORDER       = 4
FLAG_REGION_FLAG = 5
FLAG_SEED_LIMIT  = 6
FLAG_SATURATE    = 7

# Correlator header flags. The reset REGION_FLAG_MASK selects the fault ones.
CORRELATOR_FAULTS  = (0, 1, 2, 4)
CORRELATOR_ROUTINE = (3, 5, 6, 7, 8)
CORRELATOR_CANDIDATE_TRUNC = 7

RESET_VALUES = {
    TYPE_MASK:        0x1F,
    CANDIDATE_PT_MIN: 0,
    SEED_PT_MIN:      20,
    CONE_R2:          8403,
    HT_JET_PT_MIN:    120,
    HT_ETA_MAX:       0x800,
    REGION_FLAG_MASK: 0x017,
}
CONFIG_FIELDS = (TYPE_MASK, CANDIDATE_PT_MIN, SEED_PT_MIN, CONE_R2, HT_JET_PT_MIN, HT_ETA_MAX, REGION_ENABLE,
                 REGION_FLAG_MASK)
STATUS_REGISTERS = (CONTROL, STATUS, STICKY, IRQ_ENABLE, EVENT_COUNT, DISCARD_COUNT, CONFIG_ID, LAST_EVENT, LAST_MET,
                    LAST_HT)


class Skip(Exception):
    """A test that cannot apply at the size asked for."""


# -----------------------------------------------------------------------------
# Word encoding
# -----------------------------------------------------------------------------
def field(value, width):
    return value & ((1 << width) - 1)


def header(event_id, count=0, flags=0, rng=None):
    """A correlator header word. Ignored bits are random when rng is given."""
    word = 1 << 63 | field(flags, 9) << 25 | field(count, 6) << 19 | field(event_id, 16)
    if rng is not None and rng.random() < 0.5:
        word |= rng.getrandbits(29) << 34 | rng.getrandbits(3) << 16
    return word


def candidate(pt, eta, phi, kind=0, rng=None, reserved=0):
    """A correlator candidate word in region-local coordinates. Index and weight are random."""
    rng = rng or random
    return (field(pt, 16) | field(eta, 10) << 16 | field(phi, 10) << 26 | rng.getrandbits(8) << 36
            | field(kind, 3) << 44 | rng.getrandbits(6) << 47 | field(reserved, 10) << 53)


def candidate_pt(word):
    return word & 0xFFFF


def wrap_phi(value):
    """A phi difference wrapped into -720 to 719."""
    return (value + PHI_STEPS // 2) % PHI_STEPS - PHI_STEPS // 2


def region_offset(eta_offset, phi_offset):
    return field(eta_offset, 12) | field(phi_offset, 11) << 16


# -----------------------------------------------------------------------------
# Scenario
# -----------------------------------------------------------------------------
class Scenario:
    """Cycle-exact plan of every region word, APB transfer and reset."""

    def __init__(self, rng, case, name, regions, kept):
        self.rng = rng
        self.case = case
        self.name = name
        self.regions = regions
        self.kept = kept
        self.beats = {region: [] for region in range(regions)}
        self.apb = []
        self.resets = []
        self.hold = False
        self.handshakes = {region: [] for region in range(regions)}
        self.frames = []
        self.expect_emitted = None
        self.expect_discarded = None
        self.count_emitted = True
        self.end = None
        self.next_id = rng.randrange(65536)
        self.emitted = 0
        self.apb_cursor = RESET_CYCLES + RELEASE_EDGES + 2
        self.last_close = None
        self.enabled = set(range(regions))
        self.eta_offsets = [0] * regions
        self.phi_offsets = [0] * regions
        self.routine_flags = 0.3

    def parameter(self, name, default):
        return type(default)(self.case.get(name, default))

    def new_id(self):
        identity = self.next_id
        self.next_id = (self.next_id + 1) & 0xFFFF
        return identity

    def need(self, condition, reason):
        if not condition:
            raise Skip(reason)

    @property
    def all_regions(self):
        return (1 << self.regions) - 1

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

    def free(self, cycle):
        """cycle, or the first later cycle clear of the transfers planned so far."""
        while any(abs(entry[0] - cycle) < TRANSFER for entry in self.apb):
            cycle += 1
        return cycle

    def read_free(self, cycle, address):
        return self.read(self.free(cycle), address)

    def write_free(self, cycle, address, data, strobes=0xF):
        return self.write(self.free(cycle), address, data, strobes)

    def read_next(self, address):
        cycle = self.apb_cursor
        self.apb_cursor += TRANSFER
        return self.read(cycle, address)

    def geometry(self, eta_band=420):
        """Offsets of a detector split into phi sectors and two eta bands."""
        sectors = (self.regions + 1) // 2
        width = PHI_STEPS // sectors
        fields = {}
        for region in range(self.regions):
            sector = region % sectors
            band = region // sectors
            self.eta_offsets[region] = -eta_band if band == 0 else eta_band
            self.phi_offsets[region] = (sector * width + width // 2) % PHI_STEPS
            fields[REGION_OFFSET + 4 * region] = region_offset(self.eta_offsets[region], self.phi_offsets[region])
        self.sectors = sectors
        self.sector_width = width
        return fields

    def set_offsets(self, offsets):
        """Staging fields of explicit (eta, phi) offsets by region."""
        fields = {}
        for region, (eta, phi) in offsets.items():
            self.eta_offsets[region] = eta
            self.phi_offsets[region] = phi
            fields[REGION_OFFSET + 4 * region] = region_offset(eta, phi)
        return fields

    def configure(self, fields=None, enable=True, irq=True, geometry=True):
        """Staging writes, a commit while idle, interrupt enables and ENABLE."""
        all_fields = self.geometry() if geometry else {}
        all_fields.update(fields or {})
        if REGION_ENABLE in all_fields:
            self.enabled = {region for region in range(self.regions) if all_fields[REGION_ENABLE] >> region & 1}
        for address, value in all_fields.items():
            self.write_next(address, value)
        if all_fields:
            self.write_next(CONTROL, COMMIT)
            self.apb_cursor += 4
        if irq:
            self.write_next(IRQ_ENABLE, STICKY_ALL)
        if enable:
            self.write_next(CONTROL, ENABLE)
        self.apb_cursor += 4
        return self.apb_cursor

    # Coordinates
    def local(self, region, eta_g, phi_g):
        """Region-local (eta, phi) of a global position, or None when outside the region's reach."""
        eta = eta_g - self.eta_offsets[region]
        phi = wrap_phi(phi_g - self.phi_offsets[region])
        if not -511 <= eta <= 511 or not -511 <= phi <= 511:
            return None
        return eta, phi

    def owner(self, eta_g, phi_g):
        """The region of the default geometry whose core holds a global position."""
        sector = min(phi_g % PHI_STEPS // self.sector_width, self.sectors - 1)
        band = 0 if eta_g < 0 else 1
        region = band * self.sectors + sector
        return region if region < self.regions else sector

    # Link words
    def put(self, region, cycle, data, last):
        beats = self.beats[region]
        if beats and beats[-1][0] >= cycle:
            raise ValueError("region %d: word at cycle %d after cycle %d" % (region, cycle, beats[-1][0]))
        if cycle < RESET_CYCLES + RELEASE_EDGES:
            raise ValueError("region %d: word at cycle %d is inside the first reset" % (region, cycle))
        beats.append((cycle, data, int(last)))

    def place(self, region, words, first, last_cycle, burst=False, closing=False, anchored=False):
        """Places (data, last) words on a region link inside first..last_cycle.

        An anchored link puts its first word on first.
        """
        rng = self.rng
        count = len(words)
        if count == 0:
            return []
        span = last_cycle - first + 1
        if count > span:
            raise ValueError("region %d: %d words do not fit in %d cycles" % (region, count, span))
        end = last_cycle if closing else rng.randint(first + count - 1, last_cycle)
        if anchored and count > 1:
            positions = [first] + sorted(rng.sample(range(first + 1, end), count - 2)) + [end]
        elif burst:
            positions = list(range(end - count + 1, end + 1))
        else:
            positions = sorted(rng.sample(range(first, end), count - 1)) + [end]
        for cycle, (data, last) in zip(positions, words):
            self.put(region, cycle, data, last)
        return positions

    def header_flags(self):
        """Routine correlator flags that full events raise, on some headers."""
        rng = self.rng
        if rng.random() >= self.routine_flags:
            return 0
        flags = 0
        for bit in CORRELATOR_ROUTINE:
            if rng.random() < 0.4:
                flags |= 1 << bit
        return flags

    def frame(self, event_id, words, last=True, count=None, flags=None):
        """(data, last) words of one frame. The count field is the candidate words unless given."""
        count = len(words) if count is None else count
        flags = self.header_flags() if flags is None else flags
        out = [(header(event_id, count, flags, self.rng), 0)]
        out += [(word, 0) for word in words]
        if last:
            out[-1] = (out[-1][0], 1)
        return out

    def event(self, words_per_region, gap=EVENT_INTERVAL, event_id=None, closing=None, burst=None, start=None,
              extra=None, trailer=None, anchored=False, accepted=True, counts=None, flags=None):
        """One event whose frames end by its close, gap cycles after the last close.

        words_per_region: a candidate word list per region, or None for a
        region that sends no frame.
        closing: regions whose last word is on the close (one random enabled
        region with a frame when None).
        extra: {region: [(data, last), ...]} placed before the frame.
        trailer: {region: [(data, last), ...]} placed after the frame, on
        regions that do not close the event.
        counts, flags: {region: value} header fields other than the default.
        Returns (event ID, close cycle).
        """
        rng = self.rng
        event_id = self.new_id() if event_id is None else event_id
        previous = self.last_close if self.last_close is not None else self.apb_cursor
        close = previous + gap
        first = previous + 1 if start is None else start
        if closing is None:
            closing = self.closer(words_per_region)
        for region in range(self.regions):
            words = []
            if extra and region in extra:
                words += extra[region]
            if words_per_region[region] is not None:
                words += self.frame(event_id, words_per_region[region],
                                    count=None if counts is None else counts.get(region),
                                    flags=None if flags is None else flags.get(region))
            if trailer and region in trailer and region not in closing:
                words += trailer[region]
            region_burst = rng.random() < 0.25 if burst is None else burst
            self.place(region, words, first, close, burst=region_burst, closing=region in closing,
                       anchored=anchored)
        self.last_close = close
        if accepted:
            self.accept(close, event_id)
        return event_id, close

    def closer(self, words_per_region):
        """The region whose last word is on the close: one random enabled region with a frame."""
        sending = [region for region in range(self.regions) if words_per_region[region] is not None]
        choice = [region for region in sending if region in self.enabled] or sending
        return {self.rng.choice(choice)} if choice else set()

    def accept(self, close, event_id):
        """Counts an accepted close, whose frame the testbench waits for."""
        self.emitted += 1
        self.frames.append((close, event_id))

    def reset(self, cycle, length, fall=HALF_CYCLE, rise=HALF_CYCLE):
        """rst_n low from point fall of cycle A = cycle to point rise of cycle R = cycle + length.

        A point counts the simulation steps after the edge that starts the
        cycle, of CYCLE_TIME in a cycle. The edges ending A to R - 1 sample
        rst_n low. The logic runs through the edge ending A + 1, shows its
        reset values and region_tready low from cycle A + 2, and works again
        from the edge ending R + 2, region_tready high from cycle R + 2.
        Returns R.
        """
        if length < 1 or not 0 < fall < CYCLE_TIME or not 0 < rise < CYCLE_TIME:
            raise ValueError("reset in cycle %d: length %d, points %d and %d" % (cycle, length, fall, rise))
        self.resets.append((cycle, length, fall, rise))
        return cycle + length

    def expect_handshake(self, region, cycle, taken):
        """The word presented on region in cycle is transferred with the edge ending it, or held."""
        self.handshakes[region].append((cycle, int(taken)))

    def finish(self, drain=LATENCY + 40):
        last_apb = max((entry[0] for entry in self.apb), default=0)
        last_beat = max((beats[-1][0] for beats in self.beats.values() if beats), default=0)
        ends = [last_apb + 4, last_beat + drain, self.apb_cursor]
        if self.last_close is not None:
            ends.append(self.last_close + drain)
        for cycle, length, _, _ in self.resets:
            ends.append(cycle + length + 20)
        self.end = max(ends) if self.end is None else self.end
        if self.expect_emitted is None and self.count_emitted:
            self.expect_emitted = self.emitted
        # region_tready is low from A + 2 to R + 1, and only a driver that
        # holds its words may present one then
        for cycle, length, _, _ in self.resets:
            for region, beats in self.beats.items():
                for beat_cycle, _, _ in beats:
                    if (not self.hold
                            and cycle + ASSERT_EDGES <= beat_cycle <= cycle + length + RELEASE_EDGES - 1):
                        raise ValueError("region %d: word at cycle %d while region_tready is low"
                                         % (region, beat_cycle))

    def lines(self):
        out = ["# Generated by dv/jet/gen_jet_cases.py from dv/tests/cases/jet/%s.ini" % self.name,
               "TEST %s" % self.name, "SEED %d" % self.case_seed, "RESET_CYCLES %d" % RESET_CYCLES,
               "SIZES %d %d" % (self.regions, self.kept), "END %d" % self.end]
        if self.expect_emitted is not None:
            out.append("EXPECT_EMITTED %d" % self.expect_emitted)
        if self.expect_discarded is not None:
            out.append("EXPECT_DISCARDED %d" % self.expect_discarded)
        if self.count_emitted:
            for close, event_id in sorted(self.frames):
                out.append("EXPECT_FRAME %d %04x" % (close, event_id))
        if self.hold:
            out.append("HOLD 1")
        for cycle, length, fall, rise in sorted(self.resets):
            if fall == HALF_CYCLE and rise == HALF_CYCLE:
                out.append("R %d %d" % (cycle, length))
            else:
                out.append("R %d %d %d %d" % (cycle, length, fall, rise))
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
        for region in range(self.regions):
            for cycle, data, last in self.beats[region]:
                out.append("W %d %d %016x %d" % (cycle, region, data, last))
        for region in range(self.regions):
            for cycle, taken in sorted(self.handshakes[region]):
                out.append("T %d %d %d" % (cycle, region, taken))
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


def scenario_lines(name, regions=REGIONS, kept=KEPT):
    sys.path.insert(0, str(HERE))
    case = read_case(name)
    recipes = importlib.import_module(case.get("recipes", "recipes_jet")).RECIPES
    recipe = case.get("recipe", name)
    if recipe not in recipes:
        raise SystemExit("error: unknown recipe %s" % recipe)
    seed = int(case["seed"])
    # Helpers called without a generator draw from the module's, so it is
    # seeded too and a test stays fixed by its seed.
    random.seed(seed)
    scenario = Scenario(random.Random(seed), case, name, regions, kept)
    scenario.case_seed = seed
    recipes[recipe](scenario)
    scenario.finish()
    return scenario.lines()


def main():
    parser = argparse.ArgumentParser(description="Write the scenario file of one jet engine test")
    parser.add_argument("test", nargs="?")
    parser.add_argument("output", nargs="?")
    parser.add_argument("--regions", type=int, default=REGIONS, help="REGIONS of the build, 2 to 24")
    parser.add_argument("--kept", type=int, default=KEPT, help="KEPT of the build, 1 to 8")
    parser.add_argument("--list", action="store_true", help="list the test definitions")
    arguments = parser.parse_args()
    if arguments.list:
        for path in sorted(CASES.glob("*.ini")):
            print(path.stem)
        return 0
    if not arguments.test or not arguments.output:
        parser.error("give a test name and an output file")
    if not 2 <= arguments.regions <= 24 or not 1 <= arguments.kept <= 8:
        parser.error("REGIONS must be 2 to 24 and KEPT 1 to 8")
    try:
        lines = scenario_lines(arguments.test, arguments.regions, arguments.kept)
    except Skip as reason:
        print("skip: %s" % reason)
        return 3
    output = pathlib.Path(arguments.output)
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
