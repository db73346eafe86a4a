#!/usr/bin/env python3
# =============================================================================
# gen_cases.py
# Scenario generator for the top-level tests
# =============================================================================
#
# Usage: gen_cases.py <test> <scenario file>, or gen_cases.py --list.
# The test definition is dv/tests/cases/<test>.ini. Its recipe names one of
# the builders below, and its seed fixes every random choice. FU_SIZES gives
# the testbench's size parameters when they are not the full size, as
# NAME=value items (for example "TRACKS=12 CANDIDATES=16"). A recipe that
# cannot apply at those sizes prints its reason and exits with SKIP_STATUS.

import argparse
import importlib
import configparser
import math
import os
import pathlib
import random
import sys

CASES = pathlib.Path(__file__).resolve().parent / "cases"

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
ADDRESS_CONTROL = 0x0000
ADDRESS_IRQ_ENABLE = 0x000C
BANK_BASES = (0x4000, 0x8000)
BANK_OFFSET_REGISTERS = {"track": 0x000, "hadronic": 0x004, "em": 0x008, "muon": 0x00C}
BANK_ETA_GEOMETRY = 0x010
BANK_PHI_GEOMETRY = 0x014
BANK_SLACK = 0x018
BANK_MODE_BASE = 0x100
BANK_MODE_STRIDE = 0x040
BANK_GAIN_TABLE = 0x0400
BANK_LOGISTIC_TABLE = 0x1000

MODE_LINK_CUT = 0x00
MODE_TRACK_SELECT = 0x04
MODE_RESOLUTION = 0x08
MODE_ETA_BAND = 0x0C
MODE_Z0_CUT_LOW = 0x10
MODE_Z0_CUT_HIGH = 0x14
MODE_PUPPI_CONE = 0x18
MODE_LOGISTIC_INDEX = 0x1C
MODE_WEIGHTED_PT_MIN = 0x20

CONTROL_ENABLE = 0x1
CONTROL_SWAP = 0x2
STICKY_ALL = 0x7FF

# -----------------------------------------------------------------------------
# Event sizes and timing
# -----------------------------------------------------------------------------
FULL_SIZES = {"TRACKS": 30, "HADRONIC": 20, "EM": 15, "MUONS": 4, "PAIR_UNITS": 16, "LINK_LANES": 20,
              "CANDIDATES": 32}
SKIP_STATUS = 3


def parameter_sizes(text):
    """Size parameters of the testbench, the full size unless text overrides them."""
    sizes = dict(FULL_SIZES)
    for item in text.split():
        name, _, value = item.partition("=")
        if name not in sizes or not value.isdigit() or int(value) < 1:
            raise SystemExit(f"error: FU_SIZES item {item} is not one of {', '.join(FULL_SIZES)} with a count")
        sizes[name] = int(value)
    return sizes


def skip_at_these_sizes(reason):
    """Ends generation of a test that does not apply at the testbench's sizes."""
    print(f"skip: {reason} at {' '.join(f'{key}={value}' for key, value in SIZES.items())}")
    raise SystemExit(SKIP_STATUS)


# Recipe modules import this file again under its own name, so every copy
# reads the sizes from the environment rather than from the command line.
SIZES = parameter_sizes(os.environ.get("FU_SIZES", ""))
TRACKS = SIZES["TRACKS"]
HADRONIC = SIZES["HADRONIC"]
EM = SIZES["EM"]
MUONS = SIZES["MUONS"]
KEPT_NEUTRALS = 2 * SIZES["PAIR_UNITS"]
CANDIDATES = SIZES["CANDIDATES"]
EVENT_INTERVAL = 63
# rst_n sampled low at edge A puts the logic in reset from cycle A + 2
RESET_STAGES = 2
MODE_BARREL = 0
LINKS = ("track", "hadronic", "em", "muon", "vertex")
OBJECT_LINKS = ("track", "hadronic", "em", "muon")

LOG2_TABLE = [math.floor(64 * math.log2(1 + m / 64) + 0.5) for m in range(64)]


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------
def logistic_weight(index):
    return int(round(255 / (1 + math.exp(-(index - 128) / 20))))


def default_mode():
    return {
        "cluster_cut": 400,
        "muon_cut": 300,
        "quality_min": 1,
        "vertex_select": 0,
        "resolution_hadronic": 8,
        "resolution_em": 8,
        "eta_edge0": -100,
        "eta_edge1": 100,
        "z0_cuts": (24, 16, 24),
        "cone": 4000,
        "logistic_base": 384,
        "logistic_shift": 2,
        "weighted_pt_min": 4,
    }


def default_bank():
    return {
        "offsets": {link: (0, 0) for link in OBJECT_LINKS},
        "eta_core": 200,
        "eta_margin": 40,
        "phi_core": 160,
        "phi_margin": 40,
        "slack": 16,
        "modes": [default_mode() for _ in range(3)],
        "gain": [256] * 64,
        "logistic": [logistic_weight(index % 256) for index in range(1024)],
    }


def signed_field(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    if not low <= value <= high:
        raise ValueError(f"{value} does not fit in {width} signed bits")
    return value & ((1 << width) - 1)


def bank_writes(bank_number, bank):
    base = BANK_BASES[bank_number]
    writes = []
    for link, register in BANK_OFFSET_REGISTERS.items():
        eta, phi = bank["offsets"][link]
        writes.append((base + register, signed_field(eta, 11) | signed_field(phi, 11) << 16))
    writes.append((base + BANK_ETA_GEOMETRY, bank["eta_core"] | bank["eta_margin"] << 16))
    writes.append((base + BANK_PHI_GEOMETRY, bank["phi_core"] | bank["phi_margin"] << 16))
    writes.append((base + BANK_SLACK, bank["slack"]))
    for mode_number, mode in enumerate(bank["modes"]):
        block = base + BANK_MODE_BASE + BANK_MODE_STRIDE * mode_number
        cut0, cut1, cut2 = mode["z0_cuts"]
        writes += [
            (block + MODE_LINK_CUT, mode["cluster_cut"] | mode["muon_cut"] << 16),
            (block + MODE_TRACK_SELECT, mode["quality_min"] | mode["vertex_select"] << 8),
            (block + MODE_RESOLUTION, mode["resolution_hadronic"] | mode["resolution_em"] << 16),
            (block + MODE_ETA_BAND, signed_field(mode["eta_edge0"], 10) | signed_field(mode["eta_edge1"], 10) << 16),
            (block + MODE_Z0_CUT_LOW, cut0 | cut1 << 16),
            (block + MODE_Z0_CUT_HIGH, cut2),
            (block + MODE_PUPPI_CONE, mode["cone"]),
            (block + MODE_LOGISTIC_INDEX, mode["logistic_base"] | mode["logistic_shift"] << 16),
            (block + MODE_WEIGHTED_PT_MIN, mode["weighted_pt_min"]),
        ]
    for index, gain in enumerate(bank["gain"]):
        writes.append((base + BANK_GAIN_TABLE + 4 * index, gain))
    for index, weight in enumerate(bank["logistic"]):
        writes.append((base + BANK_LOGISTIC_TABLE + 4 * index, weight))
    return writes


# -----------------------------------------------------------------------------
# Arithmetic used to shape stimulus (ties), not to predict output
# -----------------------------------------------------------------------------
def most_significant_bit(value):
    return value.bit_length() - 1


def reciprocal(distance2):
    d = max(distance2, 32)
    exponent = most_significant_bit(d)
    mantissa = (d >> (exponent - 5)) & 31
    low = (32 + mantissa) << (exponent - 5)
    width = 1 << (exponent - 5)
    centre2 = 2 * low + width - 1
    return ((1 << 22) + centre2) // (2 * centre2)


def puppi_term(reference_pt, distance2):
    return (min(reference_pt, 255) ** 2 * reciprocal(distance2)) >> 11


def puppi_weight(bank, mode_number, total):
    mode = bank["modes"][mode_number]
    index = 0
    if total:
        exponent = most_significant_bit(total)
        mantissa = ((total << 6) >> exponent) & 63
        excess = 64 * exponent + LOG2_TABLE[mantissa] - mode["logistic_base"]
        half = (1 << mode["logistic_shift"]) >> 1
        index = 0 if excess < 0 else min((excess + half) >> mode["logistic_shift"], 255)
    return bank["logistic"][mode_number * 256 + index]


def distance2(first, second):
    delta_eta = max(-127, min(127, first[0] - second[0]))
    delta_phi = max(-127, min(127, first[1] - second[1]))
    return delta_eta * delta_eta + delta_phi * delta_phi


# -----------------------------------------------------------------------------
# Coordinates
# -----------------------------------------------------------------------------
def local_phi(raw, offset):
    value = raw + offset
    if value >= 720:
        return value - 1440
    if value < -720:
        return value + 1440
    return value


def raw_phi(local, offset):
    # Every raw value that maps to local is congruent to local - offset modulo 1440
    for turn in range(-2, 3):
        raw = local - offset + 1440 * turn
        if -511 <= raw <= 511 and local_phi(raw, offset) == local:
            return raw
    raise ValueError(f"local phi {local} unreachable with offset {offset}")


def raw_eta(local, offset):
    raw = local - offset
    if not -511 <= raw <= 511:
        raise ValueError(f"local eta {local} unreachable with offset {offset}")
    return raw


# -----------------------------------------------------------------------------
# Word encoding
# -----------------------------------------------------------------------------
def header_word(rng, event_id, mode=0, vertex=False):
    word = 1 << 63 | event_id & 0xFFFF
    junk = rng.getrandbits(45) if rng.random() < 0.5 else 0
    word |= junk << 18
    if vertex:
        word |= mode << 16
    elif rng.random() < 0.5:
        word |= rng.getrandbits(2) << 16
    return word


def unsigned_field(value, width):
    if not 0 <= value < 1 << width:
        raise ValueError(f"{value} does not fit in {width} unsigned bits")
    return value


def coordinate_fields(thing, offsets):
    eta = thing["raw_eta"] if "raw_eta" in thing else raw_eta(thing["eta"], offsets[0])
    phi = thing["raw_phi"] if "raw_phi" in thing else raw_phi(thing["phi"], offsets[1])
    return signed_field(eta, 10) << 16 | signed_field(phi, 10) << 26


def object_word(link, thing, offsets):
    word = unsigned_field(thing["pt"], 16) | coordinate_fields(thing, offsets)
    if link == "track":
        word |= signed_field(thing["z0"], 10) << 36 | unsigned_field(thing["quality"], 4) << 46
    elif link == "hadronic":
        word |= thing.get("em_flag", 0) << 36
    elif link == "muon":
        word |= thing.get("charge", 0) << 36
    return word | thing.get("reserved", 0)


def vertex_word(vertex):
    return (signed_field(vertex["z0"][0], 10) | vertex["valid"][0] << 10
            | signed_field(vertex["z0"][1], 10) << 16 | vertex["valid"][1] << 26)


class Event:
    """One input event: its frames, placement hints and actions."""

    def __init__(self, event_id, gap=EVENT_INTERVAL):
        self.event_id = event_id & 0xFFFF
        self.gap = gap
        self.words = {link: [] for link in LINKS}
        self.quiet = 0
        self.aligned = False
        self.closing = []
        self.burst = []
        self.stall = None
        self.apb = []
        self.resets = []

    def add_reset(self, first, release, percent=0):
        """rst_n low at edges first to release - 1, so in reset in cycles first + 2 to release + 1."""
        if release <= first:
            raise ValueError(f"reset at {first} released at {release}")
        self.resets.append((first, release - first, percent))

    def add_reset_state(self, first_in_reset, release, percent=0):
        """The logic in reset in cycles first_in_reset to release + 1."""
        self.add_reset(first_in_reset - RESET_STAGES, release, percent)

    def set_frame(self, link, words, last=True):
        self.words[link] = [[word, 0] for word in words]
        if words and last:
            self.words[link][-1][1] = 1

    def lines(self):
        out = [f"EVENT {self.event_id:04x} {self.gap}"]
        if self.quiet:
            out.append(f"QUIET {self.quiet}")
        if self.aligned:
            out.append("ALIGN")
        out += [f"CLOSE {link}" for link in self.closing]
        out += [f"BURST {link}" for link in self.burst]
        if self.stall:
            out.append("STALL " + self.stall)
        for offset, text in self.apb:
            out.append(f"APB {offset} {text}")
        for offset, length, percent in self.resets:
            out.append(f"RESET {offset} {length}" + (f" {percent}" if percent else ""))
        for link in LINKS:
            out += [f"W {link} {word:016x} {last}" for word, last in self.words[link]]
        out.append("END_EVENT")
        return out


def encode_event(rng, event, content, bank, mode=MODE_BARREL):
    """Fills the five frames of event from content in region-local units."""
    for link in OBJECT_LINKS:
        offsets = bank["offsets"][link]
        words = [header_word(rng, event.event_id)]
        words += [object_word(link, thing, offsets) for thing in content.get(link, [])]
        event.set_frame(link, words)
    words = [header_word(rng, event.event_id, mode, vertex=True)]
    vertices = content.get("vertex")
    if vertices is not None:
        words += [vertex_word(vertex) for vertex in vertices]
    event.set_frame("vertex", words)
    return event


# -----------------------------------------------------------------------------
# Random physics-like content
# -----------------------------------------------------------------------------
ETA_SPAN = (-240, 239)
PHI_SPAN = (-200, 199)
ETA_CORE = (-200, 199)
PHI_CORE = (-160, 159)


def clamp(value, limits):
    return max(limits[0], min(limits[1], value))


def random_position(rng, overlap_fraction=0.15):
    if rng.random() >= overlap_fraction:
        return rng.randint(*ETA_CORE), rng.randint(*PHI_CORE)
    if rng.random() < 0.5:
        eta = rng.choice((rng.randint(-240, -201), rng.randint(200, 239)))
        return eta, rng.randint(*PHI_SPAN)
    phi = rng.choice((rng.randint(-200, -161), rng.randint(160, 199)))
    return rng.randint(*ETA_SPAN), phi


def random_pt(rng, mean):
    if rng.random() < 0.1:
        return rng.randint(200, 4000)
    return min(65535, 1 + int(rng.expovariate(1 / mean)))


def random_vertex(rng, valid=None):
    first_valid = 1 if valid is None else valid[0]
    second_valid = int(rng.random() < 0.5) if valid is None else valid[1]
    return {"z0": (rng.randint(-150, 150), rng.randint(-300, 300)), "valid": (first_valid, second_valid)}


def random_content(rng, counts, vertex=True):
    """Clusters first, then tracks near some of them, then muons near tracks."""
    track_count, hadronic_count, em_count, muon_count = counts
    primary = rng.randint(-150, 150)
    content = {"vertex": [random_vertex(rng)] if vertex else []}
    if vertex:
        primary = content["vertex"][0]["z0"][0]
    hadronic = []
    for _ in range(hadronic_count):
        eta, phi = random_position(rng)
        hadronic.append({"pt": random_pt(rng, 40), "eta": eta, "phi": phi, "em_flag": rng.getrandbits(1)})
    em = []
    for _ in range(em_count):
        eta, phi = random_position(rng)
        em.append({"pt": random_pt(rng, 25), "eta": eta, "phi": phi})
    clusters = hadronic + em
    tracks = []
    for _ in range(track_count):
        if clusters and rng.random() < 0.6:
            cluster = rng.choice(clusters)
            eta = clamp(cluster["eta"] + rng.randint(-12, 12), ETA_SPAN)
            phi = clamp(cluster["phi"] + rng.randint(-12, 12), PHI_SPAN)
            pt = max(1, min(65535, int(cluster["pt"] * rng.uniform(0.2, 1.3))))
        else:
            eta, phi = random_position(rng)
            pt = random_pt(rng, 20)
        if rng.random() < 0.7:
            z0 = clamp(primary + rng.randint(-20, 20), (-511, 511))
        else:
            z0 = rng.randint(-480, 480)
        quality = 0 if rng.random() < 0.1 else rng.randint(1, 15)
        tracks.append({"pt": pt, "eta": eta, "phi": phi, "z0": z0, "quality": quality})
    muons = []
    for _ in range(muon_count):
        if tracks and rng.random() < 0.8:
            track = rng.choice(tracks)
            eta = clamp(track["eta"] + rng.randint(-10, 10), ETA_SPAN)
            phi = clamp(track["phi"] + rng.randint(-10, 10), PHI_SPAN)
        else:
            eta, phi = random_position(rng)
        muons.append({"pt": rng.randint(0, 65535), "eta": eta, "phi": phi, "charge": rng.getrandbits(1)})
    content.update({"track": tracks, "hadronic": hadronic, "em": em, "muon": muons})
    return content


def track(pt, eta, phi, z0=0, quality=15):
    return {"pt": pt, "eta": eta, "phi": phi, "z0": z0, "quality": quality}


def cluster(pt, eta, phi, em_flag=0):
    return {"pt": pt, "eta": eta, "phi": phi, "em_flag": em_flag}


def muon(eta, phi, pt=100, charge=0):
    return {"pt": pt, "eta": eta, "phi": phi, "charge": charge}


def primary_vertex(z0=0):
    return [{"z0": (z0, 0), "valid": (1, 0)}]


# -----------------------------------------------------------------------------
# Recipes
# -----------------------------------------------------------------------------
class Builder:
    """Holds the configuration and event list that a recipe fills."""

    def __init__(self, rng, case):
        self.rng = rng
        self.case = case
        self.banks = [default_bank(), default_bank()]
        self.active_bank = 0
        self.sink = "NONE"
        self.drain = 800
        self.expected_closes = None
        self.events = []
        self.next_id = rng.randrange(65536)

    def new_event(self, gap=EVENT_INTERVAL):
        event = Event(self.next_id, gap)
        self.next_id = (self.next_id + 1) & 0xFFFF
        self.events.append(event)
        return event

    def add(self, content, gap=EVENT_INTERVAL):
        event = self.new_event(gap)
        return encode_event(self.rng, event, content, self.banks[self.active_bank])

    def parameter(self, name, default):
        return int(self.case.get(name, default))


def full_counts():
    return TRACKS, HADRONIC, EM, MUONS


def recipe_back_to_back_full(builder):
    for _ in range(builder.parameter("events", 48)):
        builder.add(random_content(builder.rng, full_counts()))


def recipe_calo_aligned(builder):
    rng = builder.rng
    for index in range(builder.parameter("events", 24)):
        if index % 4 == 0:
            counts = full_counts()
        elif index % 4 == 1:
            equal = rng.randint(1, EM)
            counts = (rng.randint(0, TRACKS), equal, equal, rng.randint(0, MUONS))
        else:
            counts = (rng.randint(0, TRACKS), rng.randint(0, HADRONIC), rng.randint(0, EM), rng.randint(0, MUONS))
        gap = EVENT_INTERVAL if rng.random() < 0.7 else rng.randint(64, 90)
        event = builder.add(random_content(rng, counts), gap)
        event.aligned = True
        if index % 3 == 0:
            event.burst.append("hadronic")


def grid_tracks(count, z0, pt_values):
    positions = [(-150 + 60 * (index % 6), -120 + 60 * (index // 6)) for index in range(count)]
    return [track(pt_values[index], eta, phi, z0) for index, (eta, phi) in enumerate(positions)]


def grid_gaps():
    """Points between grid tracks, at least 30 LSB from every track."""
    points = [(-120 + 60 * column, -120 + 60 * row) for row in range(5) for column in range(5)]
    points += [(-120 + 60 * column, -90 + 60 * row) for row in range(4) for column in range(5)]
    return points


def recipe_saturated(builder):
    rng = builder.rng
    for variant in range(builder.parameter("events", 10)):
        kind = variant % 5
        z0 = rng.randint(-100, 100)
        content = {"vertex": primary_vertex(z0), "track": [], "hadronic": [], "em": [], "muon": []}
        if kind in (0, 1):
            # 30 references, 35 unlinked clusters, five of them in the overlap
            # margin and hard, and the hardest photons in the last EM slots
            content["track"] = grid_tracks(TRACKS, z0, [rng.randint(40, 900) for _ in range(TRACKS)])
            points = grid_gaps()
            rng.shuffle(points)
            for index in range(HADRONIC):
                if index >= HADRONIC - 5:
                    spot = (rng.randint(205, 239), rng.randint(-150, 150))
                    content["hadronic"].append(cluster(rng.randint(2000, 6000), *spot, rng.getrandbits(1)))
                else:
                    content["hadronic"].append(cluster(rng.randint(20, 400), *points.pop()))
            for index in range(EM):
                pt = rng.randint(3000, 8000) if index >= EM - 3 else rng.randint(20, 300)
                content["em"].append(cluster(pt, *points.pop()))
            for index in range(MUONS):
                spot = content["track"][index * 7 % TRACKS]
                content["muon"].append(muon(spot["eta"] + 2, spot["phi"] - 1))
        elif kind == 2:
            # exactly the kept-neutral limit, no tracks
            points = grid_gaps()
            hadronic = min(HADRONIC, KEPT_NEUTRALS)
            content["hadronic"] = [cluster(rng.randint(9, 500), *points.pop()) for _ in range(hadronic)]
            content["em"] = [cluster(rng.randint(9, 500), *points.pop()) for _ in range(KEPT_NEUTRALS - hadronic)]
        elif kind == 3:
            # one neutral past the limit, equal pT, so truncation falls on list position
            points = grid_gaps()
            hadronic = min(HADRONIC, KEPT_NEUTRALS + 1)
            content["hadronic"] = [cluster(120, *points.pop()) for _ in range(hadronic)]
            content["em"] = [cluster(120, *points.pop()) for _ in range(KEPT_NEUTRALS + 1 - hadronic)]
            content["track"] = grid_tracks(4, z0, [300] * 4)
        else:
            # every link over its capacity, two vertex words
            content = random_content(rng, (TRACKS + 2, HADRONIC + 2, EM + 2, MUONS + 1))
            content["vertex"].append(random_vertex(rng))
            for index in range(EM - 3, EM):
                content["em"][index]["pt"] = rng.randint(3000, 8000)
        builder.add(content)


def recipe_empty_events(builder):
    rng = builder.rng
    for _ in range(builder.parameter("all_empty", 10)):
        builder.add({"vertex": []})
    for _ in range(builder.parameter("mixed", 24)):
        counts = []
        for capacity in (TRACKS, HADRONIC, EM, MUONS):
            draw = rng.random()
            counts.append(0 if draw < 0.5 else capacity if draw < 0.75 else rng.randint(1, capacity))
        content = random_content(rng, counts)
        draw = rng.random()
        if draw < 0.25:
            content["vertex"] = []
        elif draw < 0.4:
            content["vertex"] = [random_vertex(rng, (0, 0))]
        builder.add(content)


def recipe_phi_wrap_edges(builder):
    rng = builder.rng
    first_offsets = {"track": (100, 1000), "hadronic": (-100, -1000), "em": (37, 1000), "muon": (-5, -1000)}
    second_offsets = {"track": (-60, -1000), "hadronic": (60, 1000), "em": (-3, -1000), "muon": (11, 1000)}
    builder.banks[0]["offsets"] = first_offsets
    builder.banks[1]["offsets"] = second_offsets
    per_bank = builder.parameter("events_per_bank", 12)

    def edge_things(link, offsets):
        eta_offset, phi_offset = offsets
        if phi_offset > 0:
            phi_edges, wrap_raws = (-201, -200, -161, -160), (-280, -281, 511, 240, 239)
        else:
            phi_edges, wrap_raws = (199, 200, 159, 160), (280, 279, -511, -240, -241)
        eta_edges = (-241, -240, -201, -200, 199, 200, 239, 240)
        middle = (-71, 71)
        things = []
        for phi in phi_edges:
            things.append({"eta": rng.randint(-150, 150), "phi": phi})
        for eta in rng.sample(eta_edges, 4):
            things.append({"eta": eta, "phi": rng.randint(*middle)})
        things.append({"eta": rng.choice(eta_edges), "phi": rng.choice(phi_edges)})
        for raw in rng.sample(wrap_raws, 2):
            things.append({"eta": rng.randint(-150, 150), "raw_phi": raw})
        if rng.random() < 0.3:
            things.append({"raw_eta": -512, "phi": rng.randint(*middle)})
        if rng.random() < 0.3:
            things.append({"eta": 0, "raw_phi": -512})
        return things

    def make_event(bank):
        z0 = rng.randint(-100, 100)
        content = {"vertex": primary_vertex(z0), "track": [], "hadronic": [], "em": [], "muon": []}
        limits = {"track": TRACKS, "hadronic": HADRONIC, "em": EM, "muon": MUONS}
        for link in OBJECT_LINKS:
            things = edge_things(link, bank["offsets"][link])
            rng.shuffle(things)
            things = things[: limits[link] - (2 if link != "muon" else 1)]
            for thing in things:
                thing["pt"] = rng.randint(10, 400)
                if link == "track":
                    thing.update(z0=clamp(z0 + rng.randint(-10, 10), (-511, 511)), quality=15)
                content[link].append(thing)
        # linked pairs across the wrap, in the window every link reaches
        for _ in range(2):
            eta, phi = rng.randint(-150, 150), rng.randint(-60, 60)
            content["track"].append(track(rng.randint(20, 200), eta, phi, z0))
            content[rng.choice(("hadronic", "em"))].append(cluster(rng.randint(50, 600), eta + 3, phi - 2))
        content["muon"].append(muon(content["track"][-1]["eta"] + 1, content["track"][-1]["phi"] + 1))
        return content

    for _ in range(per_bank):
        builder.add(make_event(builder.banks[0]))
    # The swap is requested while no frame is open, then applies at the close
    # of this event, so the next event is the first of bank 1.
    swap_gap = 150
    event = builder.add(make_event(builder.banks[0]), swap_gap)
    event.quiet = 30
    event.apb.append((-(swap_gap - 3), f"W {ADDRESS_CONTROL:04x} {CONTROL_ENABLE | CONTROL_SWAP:08x} 1"))
    builder.active_bank = 1
    for _ in range(per_bank):
        builder.add(make_event(builder.banks[1]))


def recipe_track_over_cluster(builder):
    rng = builder.rng
    for variant in range(builder.parameter("events", 10)):
        kind = variant % 7
        z0 = rng.randint(-100, 100)
        content = {"vertex": primary_vertex(z0), "track": [], "hadronic": [], "em": [], "muon": []}
        tracks = content["track"]
        if kind == 0:
            # three tracks in consecutive slots over one cluster, sum above it
            content["hadronic"] = [cluster(100, 0, 0), cluster(300, 120, 100)]
            tracks += [track(60, 2, 1, z0), track(50, -3, 2, z0), track(40, 1, -4, z0), track(20, 118, 97, z0)]
        elif kind == 1:
            # sums at the resolution edge: equal, one below, one above
            content["hadronic"] = [cluster(200, -100, -100), cluster(200, 0, 0), cluster(200, 100, 100)]
            content["em"] = [cluster(200, -100, 100)]
            tracks += [track(96, -99, -100, z0), track(96, -101, -99, z0),
                       track(96, 1, 0, z0), track(95, 0, 1, z0),
                       track(97, 100, 101, z0), track(96, 99, 100, z0),
                       track(192, -100, 101, z0)]
        elif kind == 2:
            # every track on one cluster, track sum saturates
            content["hadronic"] = [cluster(65535, 10, -20)]
            for index in range(TRACKS):
                tracks.append(track(65535 - index % 3, 10 + index % 5 - 2, -20 + index // 5 - 3, z0))
        elif kind == 3:
            # muon-linked, pile-up and low-quality tracks on one cluster
            content["hadronic"] = [cluster(400, 50, 50)]
            tracks += [track(150, 51, 50, z0), track(100, 50, 52, z0 + 200), track(80, 49, 49, z0, quality=0),
                       track(90, 52, 48, z0)]
            content["muon"] = [muon(51, 51)]
        elif kind == 4:
            # interleaved tracks on two clusters
            content["hadronic"] = [cluster(250, -40, 0)]
            content["em"] = [cluster(180, 40, 0)]
            for index in range(12):
                spot = (-40, 0) if index % 3 != 2 else (40, 0)
                tracks.append(track(rng.randint(30, 90), spot[0] + rng.randint(-3, 3), spot[1] + rng.randint(-3, 3),
                                    z0))
        elif kind == 5:
            # electrons: tracks above EM cluster energy
            for index in range(6):
                eta, phi = -150 + 60 * index, rng.randint(-100, 100)
                content["em"].append(cluster(rng.randint(20, 200), eta, phi))
                tracks.append(track(content["em"][-1]["pt"] + rng.randint(1, 100), eta + 1, phi - 1, z0))
                tracks.append(track(rng.randint(5, 30), eta - 2, phi + 1, z0))
        else:
            content = random_content(rng, full_counts())
            clusters = content["hadronic"] + content["em"]
            for item in content["track"]:
                nearest = min(clusters, key=lambda thing: distance2((item["eta"], item["phi"]),
                                                                   (thing["eta"], thing["phi"])))
                item["pt"] = min(65535, int(nearest["pt"] * rng.uniform(1.0, 2.0)) + 1)
        event = builder.add(content)
        event.burst.append("track")


def recipe_puppi_dr_zero(builder):
    rng = builder.rng
    for variant in range(builder.parameter("events", 8)):
        kind = variant % 4
        z0 = rng.randint(-100, 100)
        content = {"vertex": primary_vertex(z0), "track": [], "hadronic": [], "em": [], "muon": []}
        if kind == 0:
            # a neutral exactly on its own linked reference, and on two references
            content["track"] = [track(300, 10, 20, z0), track(100, -120, -80, z0), track(100, -120, -80, z0),
                                track(255, 120, 90, z0), track(256, 120, 90, z0)]
            content["hadronic"] = [cluster(2000, 10, 20), cluster(900, -120, -80)]
            content["em"] = [cluster(1500, 120, 90)]
        elif kind == 1:
            # neutrals at chosen distances from one reference each
            targets = [(0, 0), (1, 0), (1, 1), (2, 5), (4, 4), (3, 5), (0, 20), (1, 20), (60, 20), (40, 49),
                       (127, 0), (128, 0), (0, 130)]
            rng.shuffle(targets)
            spots = [(eta, phi) for eta in (-190, -60, 70) for phi in (-140, -40, 60)]
            for (delta_eta, delta_phi), (eta, phi) in zip(targets, spots):
                content["track"].append(track(rng.randint(100, 400), eta, phi, z0))
                link = "hadronic" if len(content["hadronic"]) < HADRONIC else "em"
                content[link].append(cluster(rng.randint(500, 3000), eta + delta_eta, phi + delta_phi))
        elif kind == 2:
            # a neutral on a pile-up track, next to a reference
            content["track"] = [track(200, 0, 0, z0 + 300), track(150, 30, 0, z0)]
            content["em"] = [cluster(800, 0, 0)]
            content["hadronic"] = [cluster(600, 30, 0)]
        else:
            content = random_content(rng, full_counts())
            clusters = content["hadronic"] + content["em"]
            for index, item in enumerate(content["track"][:12]):
                target = clusters[index % len(clusters)]
                item["eta"], item["phi"] = target["eta"], target["phi"]
                target["pt"] = max(target["pt"], item["pt"] + 50)
        builder.add(content)


def recipe_equal_pt_ties(builder):
    rng = builder.rng
    bank = builder.banks[0]
    for variant in range(builder.parameter("events", 8)):
        kind = variant % 4
        z0 = rng.randint(-100, 100)
        content = {"vertex": primary_vertex(z0), "track": [], "hadronic": [], "em": [], "muon": []}
        if kind == 0:
            # every charged key equal
            content["track"] = grid_tracks(TRACKS, z0, [100] * TRACKS)
        elif kind == 1:
            # symmetric groups: equal neutral keys, and a track tied to them
            centres = [(-150, -100), (100, 60)]
            for eta, phi in centres:
                content["track"].append(track(200, eta, phi, z0))
                for delta_eta, delta_phi in ((24, 0), (-24, 0), (0, 24), (0, -24)):
                    content["hadronic"].append(cluster(100, eta + delta_eta, phi + delta_phi))
            weight = puppi_weight(bank, MODE_BARREL, puppi_term(200, 576))
            content["track"].append(track(max(1, 100 * weight >> 8), 150, -150, z0))
        elif kind == 2:
            # more than 32 candidates with one key: charged and neutral ties
            centres = [(eta, phi) for eta in (-170, -40, 90) for phi in (-130, 0, 130)][:8]
            tracks_per_centre = [4, 4, 4, 4, 4, 4, 3, 3]
            index = 0
            for (eta, phi), count in zip(centres, tracks_per_centre):
                for _ in range(count):
                    content["track"].append(track(100, eta, phi, z0))
                total = count * puppi_term(100, 576)
                weight = puppi_weight(bank, MODE_BARREL, total)
                raw = (100 * 256 + weight - 1) // weight if weight else 100
                for delta_eta, delta_phi in ((24, 0), (-24, 0), (0, 24), (0, -24)):
                    link = "hadronic" if index < HADRONIC else "em"
                    content[link].append(cluster(raw, eta + delta_eta, phi + delta_phi))
                    index += 1
        else:
            # equal dR2 in linking: clusters and muons
            content["hadronic"] = [cluster(50, -100, -100), cluster(50, -80, -100), cluster(50, 60, 0),
                                   cluster(50, 0, 100)]
            content["em"] = [cluster(50, -60, -100), cluster(50, 0, 120)]
            content["track"] = [track(40, -90, -100, z0), track(40, -70, -100, z0), track(40, 0, 110, z0),
                                track(70, 150, 150, z0), track(70, 150, 160, z0)]
            content["muon"] = [muon(153, 154), muon(147, 146), muon(150, 155), muon(-90, -97)]
        builder.add(content)


def recipe_random_mix(builder):
    rng = builder.rng
    builder.sink = "RANDOM {} {} {}".format(builder.parameter("stall_percent", 15),
                                            builder.parameter("stall_length", 8),
                                            builder.parameter("stall_budget", 12))
    for _ in range(builder.parameter("events", 200)):
        counts = []
        for capacity in (TRACKS, HADRONIC, EM, MUONS):
            counts.append(capacity if rng.random() < 0.2 else rng.randint(0, capacity))
        gap = EVENT_INTERVAL if rng.random() < 0.6 else rng.randint(64, 110)
        builder.add(random_content(rng, counts, vertex=rng.random() < 0.95), gap)


RECIPES = {
    "back_to_back_full": recipe_back_to_back_full,
    "calo_aligned": recipe_calo_aligned,
    "saturated": recipe_saturated,
    "empty_events": recipe_empty_events,
    "phi_wrap_edges": recipe_phi_wrap_edges,
    "track_over_cluster": recipe_track_over_cluster,
    "puppi_dr_zero": recipe_puppi_dr_zero,
    "equal_pt_ties": recipe_equal_pt_ties,
    "random_mix": recipe_random_mix,
}


# -----------------------------------------------------------------------------
# Scenario file
# -----------------------------------------------------------------------------
def read_case(name):
    path = CASES / f"{name}.ini"
    if not path.is_file():
        raise SystemExit(f"error: no test definition {path}")
    parser = configparser.ConfigParser()
    parser.read(path)
    if "case" not in parser:
        raise SystemExit(f"error: {path} has no [case] section")
    return dict(parser["case"])


def load_recipe_modules():
    """Adds the recipes of every dv/tests/recipes_*.py module."""
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
    for path in sorted(pathlib.Path(__file__).resolve().parent.glob("recipes_*.py")):
        module = importlib.import_module(path.stem)
        RECIPES.update(module.RECIPES)


def scenario_lines(name):
    load_recipe_modules()
    case = read_case(name)
    recipe = case.get("recipe", name)
    if recipe not in RECIPES:
        raise SystemExit(f"error: unknown recipe {recipe}")
    seed = int(case["seed"])
    builder = Builder(random.Random(seed), case)
    RECIPES[recipe](builder)

    lines = [f"# Generated by dv/tests/gen_cases.py from dv/tests/cases/{name}.ini"]
    if SIZES != FULL_SIZES:
        lines.append("# Sizes " + " ".join(f"{key}={value}" for key, value in SIZES.items()))
    lines += [f"TEST {name}", f"SEED {seed}", f"SINK {builder.sink}", f"DRAIN {builder.drain}"]
    closes = len(builder.events) if builder.expected_closes is None else builder.expected_closes
    lines.append(f"CLOSES {closes}")
    for bank_number, bank in enumerate(builder.banks):
        lines += [f"CONFIG W {address:04x} {data:08x} f" for address, data in bank_writes(bank_number, bank)]
    lines.append(f"CONFIG W {ADDRESS_IRQ_ENABLE:04x} {STICKY_ALL:08x} f")
    lines.append(f"CONFIG W {ADDRESS_CONTROL:04x} {CONTROL_ENABLE:08x} f")
    for event in builder.events:
        lines += event.lines()
    lines.append("FINISH")
    return lines


def main():
    parser = argparse.ArgumentParser(description="Write the scenario file of one test")
    parser.add_argument("test", nargs="?")
    parser.add_argument("output", nargs="?")
    parser.add_argument("--list", action="store_true", help="list the test definitions")
    arguments = parser.parse_args()
    if arguments.list:
        for path in sorted(CASES.glob("*.ini")):
            print(path.stem)
        return 0
    if not arguments.test or not arguments.output:
        parser.error("give a test name and an output file")
    lines = scenario_lines(arguments.test)
    output = pathlib.Path(arguments.output)
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
