# =============================================================================
# vtx_generator.py
# Seeded hard-scatter plus pile-up track events
# =============================================================================
#
# Units are those of the track link: pT LSB 0.25 GeV, z0 in z0 LSB (0.5 mm
# each, so the link covers -25.5 cm to 25.5 cm). Events are spread over the
# track links and placed in cycles that keep the datasheet's input contract.

from dataclasses import dataclass

import numpy as np

# -----------------------------------------------------------------------------
# Sizes and timing
# -----------------------------------------------------------------------------
TRACK_LINKS    = 18
LINK_TRACKS    = 48
OUTPUT_LINKS   = 3
EVENT_INTERVAL = 63
LATENCY        = 84
RESET_CYCLES   = 8
TRANSFER       = 3

PT_LSB_GEV     = 0.25
Z0_LIMIT       = 511
COORD_LIMIT    = 511

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
CONTROL        = 0x000
IRQ_ENABLE     = 0x00C
TRACK_SELECT   = 0x040
PT_CAP         = 0x044
WINDOW         = 0x048
VERTEX_MIN_SUM = 0x04C
OUTPUT_MODE    = 0x050

CONTROL_ENABLE = 0x1
CONTROL_COMMIT = 0x2
STICKY_ALL     = 0x3F

# -----------------------------------------------------------------------------
# Physics settings
# -----------------------------------------------------------------------------
BEAM_SPOT_SIGMA      = 100.0
TRACK_PT_MIN_GEV     = 2.0
PILEUP_TRACKS_MEAN   = 4.0
PILEUP_PT_INDEX      = 2.5
HARD_TRACKS_MEAN     = 40.0
HARD_PT_INDEX        = 1.2
PT_MAXIMUM_GEV       = 400.0
FAKE_TRACKS_MEAN     = 8.0
FAKE_PT_INDEX        = 3.0
RESOLUTION_CONSTANT  = 1.2
RESOLUTION_SLOPE_GEV = 6.0
TAIL_FRACTION        = 0.02
TAIL_SCALE           = 5.0
QUALITY_REAL         = (3, 15)
QUALITY_FAKE         = (0, 5)


@dataclass
class Settings:
    """One sample's generator and configuration settings."""
    name: str
    seed: int
    events: int
    pileup: float
    window: int = 3
    quality_min: int = 0
    pt_min: int = 0
    pt_cap: int = 0xFFFF
    vertex_min_sum: int = 1
    output_mode: int = 0
    interval: tuple = (63, 80)


@dataclass
class Event:
    event_id: int
    links: list
    hard_z: float
    pileup_z: list
    trimmed: int


# -----------------------------------------------------------------------------
# Tracks
# -----------------------------------------------------------------------------
def power_law_pt(rng, minimum, index, size):
    return np.minimum(minimum * rng.random(size) ** (-1.0 / index), PT_MAXIMUM_GEV)


def smeared_z0(rng, z, pt):
    sigma = np.sqrt(RESOLUTION_CONSTANT ** 2 + (RESOLUTION_SLOPE_GEV / pt) ** 2)
    tail = rng.random(pt.size) < TAIL_FRACTION
    sigma = np.where(tail, sigma * TAIL_SCALE, sigma)
    return z + rng.normal(0.0, 1.0, pt.size) * sigma


def vertex_tracks(rng, z, count, index):
    pt = power_law_pt(rng, TRACK_PT_MIN_GEV, index, count)
    return pt, smeared_z0(rng, z, pt), rng.integers(QUALITY_REAL[0], QUALITY_REAL[1] + 1, count)


def track_words(rng, pt_gev, z0, quality):
    count = pt_gev.size
    pt = np.clip(np.rint(pt_gev / PT_LSB_GEV), 0, 0xFFFF).astype(np.int64)
    z = np.clip(np.rint(z0), -Z0_LIMIT, Z0_LIMIT).astype(np.int64)
    eta = rng.integers(-COORD_LIMIT, COORD_LIMIT + 1, count)
    phi = rng.integers(-COORD_LIMIT, COORD_LIMIT + 1, count)
    return [int(p) | (int(e) & 0x3FF) << 16 | (int(f) & 0x3FF) << 26 | (int(v) & 0x3FF) << 36 | int(q) << 46
            for p, e, f, v, q in zip(pt, eta, phi, z, quality)]


def spread_over_links(rng, order, track_links, link_tracks):
    """Random link per track, overflow moved to the emptiest links."""
    links = [[] for _ in range(track_links)]
    for position in order:
        link = int(rng.integers(track_links))
        if len(links[link]) >= link_tracks:
            link = min(range(track_links), key=lambda index: len(links[index]))
        links[link].append(position)
    return links


def generate_event(rng, settings, event_id, track_links=TRACK_LINKS, link_tracks=LINK_TRACKS):
    """One event: a hard scatter, Poisson pile-up vertices and fake tracks."""
    hard_z = float(np.clip(rng.normal(0.0, BEAM_SPOT_SIGMA), -450, 450))
    pileup_count = rng.poisson(settings.pileup)
    pileup_z = rng.normal(0.0, BEAM_SPOT_SIGMA, pileup_count)

    parts = [vertex_tracks(rng, hard_z, max(2, rng.poisson(HARD_TRACKS_MEAN)), HARD_PT_INDEX)]
    for z in pileup_z:
        parts.append(vertex_tracks(rng, z, rng.poisson(PILEUP_TRACKS_MEAN), PILEUP_PT_INDEX))
    fakes = rng.poisson(FAKE_TRACKS_MEAN)
    parts.append((power_law_pt(rng, TRACK_PT_MIN_GEV, FAKE_PT_INDEX, fakes),
                  rng.uniform(-Z0_LIMIT, Z0_LIMIT, fakes),
                  rng.integers(QUALITY_FAKE[0], QUALITY_FAKE[1] + 1, fakes)))
    pt = np.concatenate([part[0] for part in parts])
    z0 = np.concatenate([part[1] for part in parts])
    quality = np.concatenate([part[2] for part in parts])
    words = track_words(rng, pt, z0, quality)

    # The capacity of the links bounds an event, so the softest tracks go first
    capacity = track_links * link_tracks
    keep = np.argsort(-pt, kind="stable")[:capacity]
    trimmed = len(words) - keep.size
    order = rng.permutation(keep)
    assignment = spread_over_links(rng, order, track_links, link_tracks)
    links = [[words[position] for position in link] for link in assignment]
    return Event(event_id & 0xFFFF, links, hard_z, [float(z) for z in pileup_z], trimmed)


def generate_sample(settings, first_id=None, track_links=TRACK_LINKS, link_tracks=LINK_TRACKS):
    rng = np.random.default_rng(settings.seed)
    event_id = int(rng.integers(65536)) if first_id is None else first_id
    events = []
    for index in range(settings.events):
        events.append(generate_event(rng, settings, event_id + index, track_links, link_tracks))
    return events


# -----------------------------------------------------------------------------
# Placement in cycles
# -----------------------------------------------------------------------------
def place_event(rng, event, first, last):
    """Word cycles of every link within first..last, one link ending at last."""
    beats = []
    ending = int(rng.integers(len(event.links)))
    span = last - first + 1
    for link, tracks in enumerate(event.links):
        words = [(1 << 63) | event.event_id] + tracks
        if len(words) > span:
            raise ValueError("event %04x link %d: %d words do not fit %d cycles"
                             % (event.event_id, link, len(words), span))
        cycles = np.sort(rng.choice(span, size=len(words), replace=False)) + first
        if link == ending:
            cycles[-1] = last
        for position, (cycle, word) in enumerate(zip(cycles, words)):
            beats.append((int(cycle), link, word, int(position == len(words) - 1)))
    return beats


def schedule(rng, events, start, interval):
    """Beats of every event and each event's C, closes interval cycles apart."""
    beats = []
    closes = []
    previous = start - 1
    for event in events:
        gap = int(rng.integers(interval[0], interval[1] + 1)) if closes else interval[0]
        last = previous + gap
        beats += place_event(rng, event, previous + 1, last)
        closes.append(last)
        previous = last
    return beats, closes


def configuration_actions(settings, first_cycle):
    """APB writes that commit the sample's configuration while disabled, then enable."""
    writes = [
        (IRQ_ENABLE, STICKY_ALL),
        (TRACK_SELECT, settings.quality_min | settings.pt_min << 16),
        (PT_CAP, settings.pt_cap),
        (WINDOW, settings.window),
        (VERTEX_MIN_SUM, settings.vertex_min_sum),
        (OUTPUT_MODE, settings.output_mode),
        (CONTROL, CONTROL_COMMIT),
    ]
    actions = [(first_cycle + TRANSFER * index, address, data) for index, (address, data) in enumerate(writes)]
    cycle = first_cycle + TRANSFER * len(writes) + 4
    actions.append((cycle, CONTROL, CONTROL_ENABLE))
    return actions, cycle


def scenario_text(settings, events, test_name, generator_name):
    """Scenario file of the vertex finder testbench and the C of every event."""
    rng = np.random.default_rng(settings.seed + 0x5EED)
    actions, enable_cycle = configuration_actions(settings, 12)
    beats, closes = schedule(rng, events, enable_cycle + 6, settings.interval)
    end = closes[-1] + LATENCY + 40 if closes else enable_cycle + 100
    lines = ["# Generated by %s" % generator_name, "TEST %s" % test_name, "SEED %d" % settings.seed,
             "RESET_CYCLES %d" % RESET_CYCLES, "END %d" % end, "EXPECT_EMITTED %d" % len(events),
             "EXPECT_DISCARDED 0"]
    lines += ["A %d W %04x %08x f" % (cycle, address, data) for cycle, address, data in actions]
    beats.sort(key=lambda beat: (beat[1], beat[0]))
    lines += ["W %d %d %016x %d" % beat for beat in beats]
    return "\n".join(lines) + "\n", closes


# -----------------------------------------------------------------------------
# Sample lists
# -----------------------------------------------------------------------------
SAMPLE_FIELDS = ("name", "seed", "events", "pileup", "window", "quality_min", "pt_min", "pt_cap",
                 "vertex_min_sum")


def read_samples(path):
    """Sample settings, one line each: the fields of SAMPLE_FIELDS in order."""
    samples = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split()
            if len(fields) != len(SAMPLE_FIELDS):
                raise ValueError("%s line %d: %d fields, expected %d" % (path, number, len(fields),
                                                                         len(SAMPLE_FIELDS)))
            values = [fields[0]] + [int(fields[1]), int(fields[2]), float(fields[3])]
            values += [int(field, 0) for field in fields[4:]]
            samples.append(Settings(**dict(zip(SAMPLE_FIELDS, values))))
    return samples
