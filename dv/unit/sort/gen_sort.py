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


# -----------------------------------------------------------------------------
# Event description
# -----------------------------------------------------------------------------

class Event:
    def __init__(self, rng):
        self.gap = EVENT_INTERVAL
        self.note = ""
        self.charged = [(0, rng.getrandbits(16)) for _ in range(common.TRACKS)]
        self.neutral = [(0, rng.getrandbits(16)) for _ in range(common.PAIR_SLOTS)]

    def keys(self):
        keys = [(pt, slot) for slot, (valid, pt) in enumerate(self.charged) if valid]
        keys += [(pt, NEUTRAL_BASE + slot) for slot, (valid, pt) in enumerate(self.neutral) if valid]
        return keys


def expected(event):
    emitted, truncated = fu_model.sort_keys(event.keys(), common.CANDIDATES)
    indices = [index for _, index in emitted]
    return len(indices), truncated, indices + [0] * (common.CANDIDATES - len(indices))


def pick_pt(rng, pool):
    if pool and rng.random() < 0.5:
        return rng.choice(pool)
    return rng.choice((rng.getrandbits(16), rng.randint(0, 300), rng.randint(0, 3000)))


def random_event(rng, charged_fraction, neutral_fraction):
    event = Event(rng)
    pool = [rng.getrandbits(16) for _ in range(3)] + [0, 0xFFFF, rng.randint(0, 50)]
    event.charged = [(int(rng.random() < charged_fraction), pick_pt(rng, pool)) for _ in range(common.TRACKS)]
    event.neutral = [(int(rng.random() < neutral_fraction), pick_pt(rng, pool)) for _ in range(common.PAIR_SLOTS)]
    event.note = "random"
    return event


# -----------------------------------------------------------------------------
# Directed events
# -----------------------------------------------------------------------------

def directed_events(rng):
    events = []

    def build(note, charged, neutral):
        event = Event(rng)
        for slot, pt in charged.items():
            event.charged[slot] = (1, pt)
        for slot, pt in neutral.items():
            event.neutral[slot] = (1, pt)
        event.note = note
        events.append(event)

    build("empty event", {}, {})
    build("one charged key", {17: 300}, {})
    build("one neutral key of zero pT", {}, {31: 0})
    build("32 keys, no truncation", {slot: 1000 + slot for slot in range(16)},
          {slot: 2000 - slot for slot in range(0, 32, 2)})
    build("33 keys, one truncated", {slot: 500 for slot in range(30)}, {5: 499, 20: 501, 31: 500})
    build("all keys equal", {slot: 777 for slot in range(30)}, {slot: 777 for slot in range(32)})
    build("ties across charged and neutral", {0: 5, 29: 9, 3: 9, 4: 0xFFFF},
          {0: 9, 15: 9, 16: 0xFFFF, 31: 5})
    build("charged only, full", {slot: (slot * 37) % 11 for slot in range(30)}, {})
    build("neutral only, full", {}, {slot: (slot * 53) % 7 for slot in range(32)})
    build("second block only", {}, {slot: 100 + slot for slot in range(16, 32)})
    build("extremes", {slot: (0, 0xFFFF)[slot & 1] for slot in range(30)},
          {slot: (0xFFFF, 0, 0xFFFE)[slot % 3] for slot in range(32)})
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
    arguments = parser.parse_args()
    for name, (function, seed) in CASES.items():
        function(os.path.join(arguments.outdir, "sort_%s.case" % name), seed)
        print("sort_%s" % name)


if __name__ == "__main__":
    main()
