#!/usr/bin/env python3
# =============================================================================
# gen_sort.py
# Stimulus and expected results for the sorter testbench
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import gen_common as common  # noqa: E402
from gen_common import fu_model  # noqa: E402

EVENT_INTERVAL = 63
NEUTRAL_BASE   = 32
SIZE_NAMES     = ("TRACKS", "PAIR_UNITS", "CANDIDATES")

# Sizes of the sorter under test, set from the command line
TRACKS     = common.TRACKS
PAIR_SLOTS = common.PAIR_SLOTS
CANDIDATES = common.CANDIDATES


# -----------------------------------------------------------------------------
# Event description
# -----------------------------------------------------------------------------

class Event:
    def __init__(self, rng):
        self.gap = EVENT_INTERVAL
        self.note = ""
        self.charged = [(0, rng.getrandbits(16)) for _ in range(TRACKS)]
        self.neutral = [(0, rng.getrandbits(16)) for _ in range(PAIR_SLOTS)]

    def keys(self):
        keys = [(pt, slot) for slot, (valid, pt) in enumerate(self.charged) if valid]
        keys += [(pt, NEUTRAL_BASE + slot) for slot, (valid, pt) in enumerate(self.neutral) if valid]
        return keys


def expected(event):
    emitted, truncated = fu_model.sort_keys(event.keys(), CANDIDATES)
    indices = [index for _, index in emitted]
    return len(indices), truncated, indices + [0] * (CANDIDATES - len(indices))


def pick_pt(rng, pool):
    if pool and rng.random() < 0.5:
        return rng.choice(pool)
    return rng.choice((rng.getrandbits(16), rng.randint(0, 300), rng.randint(0, 3000)))


def random_event(rng, charged_fraction, neutral_fraction):
    event = Event(rng)
    pool = [rng.getrandbits(16) for _ in range(3)] + [0, 0xFFFF, rng.randint(0, 50)]
    event.charged = [(int(rng.random() < charged_fraction), pick_pt(rng, pool)) for _ in range(TRACKS)]
    event.neutral = [(int(rng.random() < neutral_fraction), pick_pt(rng, pool)) for _ in range(PAIR_SLOTS)]
    event.note = "random"
    return event


# -----------------------------------------------------------------------------
# Directed events
# -----------------------------------------------------------------------------

def directed_events(rng):
    events = []

    # Slots past the sizes under test are left out
    def build(note, charged, neutral):
        event = Event(rng)
        for slot, pt in charged.items():
            if slot < TRACKS:
                event.charged[slot] = (1, pt)
        for slot, pt in neutral.items():
            if slot < PAIR_SLOTS:
                event.neutral[slot] = (1, pt)
        event.note = note
        events.append(event)

    last_track = TRACKS - 1
    last_slot = PAIR_SLOTS - 1
    half = PAIR_SLOTS // 2
    build("empty event", {}, {})
    build("one charged key", {min(17, last_track): 300}, {})
    build("one neutral key of zero pT", {}, {last_slot: 0})
    build("CANDIDATES keys or fewer, no truncation", {slot: 1000 + slot for slot in range(CANDIDATES // 2)},
          {slot: 2000 - slot for slot in range(0, PAIR_SLOTS, 2)})
    build("all charged and three neutral keys", {slot: 500 for slot in range(TRACKS)},
          {5 % PAIR_SLOTS: 499, 20 % PAIR_SLOTS: 501, last_slot: 500})
    build("all keys equal", {slot: 777 for slot in range(TRACKS)}, {slot: 777 for slot in range(PAIR_SLOTS)})
    build("ties across charged and neutral", {0: 5, last_track: 9, 3: 9, 4: 0xFFFF},
          {0: 9, half - 1: 9, half: 0xFFFF, last_slot: 5})
    build("charged only, full", {slot: (slot * 37) % 11 for slot in range(TRACKS)}, {})
    build("neutral only, full", {}, {slot: (slot * 53) % 7 for slot in range(PAIR_SLOTS)})
    build("second block only", {}, {slot: 100 + slot for slot in range(half, PAIR_SLOTS)})
    build("extremes", {slot: (0, 0xFFFF)[slot & 1] for slot in range(TRACKS)},
          {slot: (0xFFFF, 0, 0xFFFE)[slot % 3] for slot in range(PAIR_SLOTS)})
    return events


# -----------------------------------------------------------------------------
# Case files
# -----------------------------------------------------------------------------

def write_case(path, events, seed):
    rng = common.seeded(seed)
    writer = common.CaseWriter(path)
    notes = []
    writer.value(len(events))
    writer.newline()
    slots = common.SlotCounter(rng)
    for number, event in enumerate(events):
        mode = rng.choice((common.BARREL, common.ENDCAP, common.FORWARD))
        counts = (rng.randint(0, 30), rng.randint(0, 20), rng.randint(0, 15), rng.randint(0, 4))
        flags = rng.getrandbits(9) & ~((1 << common.FLAG_CANDIDATE_TRUNC) | (1 << common.FLAG_NEUTRAL_TRUNC)
                                       | (1 << common.FLAG_PUPPI_SATURATE))
        pv_descriptor = common.descriptor(rng, slots.next(), mode, rng.getrandbits(1), counts, flags)
        late_flags = rng.getrandbits(9) & ((1 << common.FLAG_NEUTRAL_TRUNC) | (1 << common.FLAG_PUPPI_SATURATE))
        puppi_descriptor = pv_descriptor | (late_flags << common.DESC_FIELDS["flags"][0])
        count, truncated, indices = expected(event)
        writer.value(event.gap, pv_descriptor, puppi_descriptor)
        writer.newline()
        writer.value(*[(valid << 16) | pt for valid, pt in event.charged])
        writer.newline()
        writer.value(*[(valid << 16) | pt for valid, pt in event.neutral])
        writer.newline()
        writer.value(count, int(truncated), *indices)
        writer.newline()
        notes.append("event %d gap %d keys %d count %d truncated %d: %s" % (
            number, event.gap, len(event.keys()), count, truncated, event.note))
    writer.close()
    with open(path + ".txt", "w") as handle:
        handle.write("\n".join(notes) + "\n")


def case_random(path, seed):
    rng = common.seeded(seed)
    events = [random_event(rng, 1.0, 1.0) for _ in range(60)]
    write_case(path, events, seed + 1)


def case_mixed(path, seed):
    rng = common.seeded(seed)
    events = []
    for _ in range(80):
        event = random_event(rng, rng.choice((0.0, 0.3, 0.7, 1.0)), rng.choice((0.0, 0.2, 0.5, 1.0)))
        event.gap = rng.choice((EVENT_INTERVAL, EVENT_INTERVAL, rng.randint(64, 300)))
        events.append(event)
    write_case(path, events, seed + 1)


def case_directed(path, seed):
    rng = common.seeded(seed)
    write_case(path, directed_events(rng), seed + 1)


CASES = {
    "random": (case_random, 701),
    "mixed": (case_mixed, 802),
    "directed": (case_directed, 903),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    common.add_sizes_argument(parser, SIZE_NAMES)
    arguments = parser.parse_args()
    sizes = common.parse_sizes(parser, arguments.sizes, SIZE_NAMES)
    global TRACKS, PAIR_SLOTS, CANDIDATES
    TRACKS = sizes.get("TRACKS", common.TRACKS)
    PAIR_SLOTS = 2 * sizes.get("PAIR_UNITS", common.PAIR_SLOTS // 2)
    CANDIDATES = sizes.get("CANDIDATES", common.CANDIDATES)
    for name, (function, seed) in CASES.items():
        function(os.path.join(arguments.outdir, "sort_%s.case" % name), seed)
        print("sort_%s" % name)


if __name__ == "__main__":
    main()
