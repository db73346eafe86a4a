#!/usr/bin/env python3
# =============================================================================
# gen_puppi.py
# Stimulus and expected results for the PUPPI testbench
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import gen_common as common  # noqa: E402
from gen_common import fu_model  # noqa: E402

EVENT_INTERVAL    = 63
REFERENCE_STORE   = 32
LOGISTIC_ENTRIES  = 1024
PHOTON            = fu_model.PHOTON
NEUTRAL_HADRON    = fu_model.NEUTRAL_HADRON
SIZE_NAMES        = ("TRACKS", "HADRONIC", "EM", "PAIR_UNITS")


class Sizes:
    """Parameters of the unit under test, the full size unless the command line says."""
    tracks = common.TRACKS
    neutrals = common.NEUTRALS
    slots = common.PAIR_SLOTS


SIZES = Sizes()


# -----------------------------------------------------------------------------
# Event description
# -----------------------------------------------------------------------------

class Event:
    def __init__(self, rng, mode, bank):
        self.mode = mode
        self.bank = bank
        self.gap = EVENT_INTERVAL
        self.note = ""
        self.neutrals = [self.random_neutral(rng) for _ in range(SIZES.neutrals)]
        self.length = 0
        self.references = [self.random_reference(rng) for _ in range(REFERENCE_STORE)]
        self.reference_count = 0

    @staticmethod
    def random_neutral(rng):
        return {"pt": rng.getrandbits(16), "eta": rng.randint(common.ETA_LOW, common.ETA_HIGH),
                "phi": rng.randint(common.PHI_LOW, common.PHI_HIGH), "photon": rng.getrandbits(1),
                "overlap": rng.getrandbits(1), "cluster": rng.getrandbits(6)}

    @staticmethod
    def random_reference(rng):
        return {"pt": rng.getrandbits(16), "eta": rng.randint(common.ETA_LOW, common.ETA_HIGH),
                "phi": rng.randint(common.PHI_LOW, common.PHI_HIGH)}

    def neutral_word(self, position):
        neutral = self.neutrals[position]
        return (neutral["pt"] | (common.coord_bits(neutral["eta"]) << 16)
                | (common.coord_bits(neutral["phi"]) << 26) | (neutral["photon"] << 36)
                | (neutral["overlap"] << 37) | ((neutral["cluster"] & 0x3F) << 38))

    def reference_word(self, position):
        reference = self.references[position]
        return (reference["pt"] | (common.coord_bits(reference["eta"]) << 16)
                | (common.coord_bits(reference["phi"]) << 26))

    def list_entries(self):
        return [fu_model.Neutral(position=position, pt=neutral["pt"], eta=neutral["eta"], phi=neutral["phi"],
                                 overlap=bool(neutral["overlap"]), is_em=bool(neutral["photon"]))
                for position, neutral in enumerate(self.neutrals[:self.length])]

    def masks(self):
        """Keep and forward reference masks over list positions, from the ranking rule."""
        entries = self.list_entries()
        ranked = sorted(entries, key=fu_model.neutral_rank_key)
        kept = ranked[:SIZES.slots]
        keep = 0
        for entry in kept:
            keep |= 1 << entry.position
        excluded = max(0, len(kept) - fu_model.FORWARD_REFERENCE_LIMIT)
        reference = 0
        for entry in kept[:len(kept) - excluded]:
            reference |= 1 << entry.position
        return keep, reference


def expected(event, mode_config, logistic):
    """Key slots, payload words and the saturation flag from the model."""
    keep, reference_mask = event.masks()
    kept = [entry for entry in event.list_entries() if (keep >> entry.position) & 1]
    for number, entry in enumerate(kept):
        entry.number = number
    if event.mode == common.FORWARD:
        references = [(entry.number, entry.pt, entry.eta, entry.phi) for entry in kept
                      if (reference_mask >> entry.position) & 1]
    else:
        references = [(None, reference["pt"], reference["eta"], reference["phi"])
                      for reference in event.references[:event.reference_count]]
    results = fu_model.puppi_weights([(entry.number, entry.eta, entry.phi) for entry in kept], references,
                                     mode_config["cone"], mode_config["logistic_base"],
                                     mode_config["logistic_shift"],
                                     logistic[event.mode * 256:(event.mode + 1) * 256])
    keys = []
    payloads = []
    for slot in range(SIZES.slots):
        if slot >= len(kept):
            keys.append(0)
            payloads.append(0)
            continue
        entry = kept[slot]
        result = results[slot]
        weighted = (entry.pt * result.weight) >> 8
        emitted = (not entry.overlap) and weighted >= mode_config["weighted_pt_min"]
        keys.append((int(emitted) << 16) | weighted)
        kind = PHOTON if entry.is_em else NEUTRAL_HADRON
        payload = (weighted | (common.coord_bits(entry.eta) << 16) | (common.coord_bits(entry.phi) << 26)
                   | (result.weight << 36) | (kind << 44))
        payloads.append((int(emitted) << 47) | payload)
    saturated = any(result.saturated for result in results)
    return keep, reference_mask, keys, payloads, saturated, results


# -----------------------------------------------------------------------------
# Random events
# -----------------------------------------------------------------------------

def random_event(rng, mode, bank, full):
    event = Event(rng, mode, bank)
    if full:
        event.length = rng.choice(range(SIZES.slots, SIZES.neutrals + 1))
        event.reference_count = SIZES.tracks
    else:
        event.length = rng.randint(0, SIZES.neutrals)
        event.reference_count = rng.randint(0, SIZES.tracks)
    clusters = sorted(rng.sample(range(SIZES.neutrals), event.length))
    for position, neutral in enumerate(event.neutrals[:event.length]):
        neutral["cluster"] = clusters[position]
        neutral["overlap"] = int(rng.random() < 0.15)
        neutral["pt"] = rng.choice((rng.randint(0, 400), rng.randint(0, 4000), rng.getrandbits(16)))
    centres = [(neutral["eta"], neutral["phi"]) for neutral in event.neutrals[:max(1, event.length)]]
    for reference in event.references[:event.reference_count]:
        reference["pt"] = rng.choice((rng.randint(0, 255), rng.randint(0, 600), rng.getrandbits(16)))
        if rng.random() < 0.7:
            eta, phi = rng.choice(centres)
            spread = rng.choice((0, 5, 30, 90))
            reference["eta"] = common.near(rng, eta, spread, common.ETA_LOW, common.ETA_HIGH)
            reference["phi"] = common.near(rng, phi, spread, common.PHI_LOW, common.PHI_HIGH)
    if mode == common.FORWARD:
        for neutral in event.neutrals[:event.length]:
            if rng.random() < 0.5:
                eta, phi = rng.choice(centres)
                spread = rng.choice((0, 10, 60))
                neutral["eta"] = common.near(rng, eta, spread, common.ETA_LOW, common.ETA_HIGH)
                neutral["phi"] = common.near(rng, phi, spread, common.PHI_LOW, common.PHI_HIGH)
    event.note = "random"
    return event


def random_modes(rng):
    modes = []
    for _ in range(3):
        modes.append({
            "cone": rng.choice((rng.randint(200, 4000), rng.randint(4000, 16383), 16383)),
            "logistic_base": rng.choice((rng.randint(500, 900), rng.randint(500, 900), rng.randint(0, 2047))),
            "logistic_shift": rng.choice((0, 1, 1, 2, 3)),
            "weighted_pt_min": rng.choice((0, 0, rng.randint(0, 300))),
        })
    return modes


def random_logistic(rng):
    return [[rng.getrandbits(8) for _ in range(LOGISTIC_ENTRIES)] for _ in range(2)]


# -----------------------------------------------------------------------------
# Directed events
# -----------------------------------------------------------------------------

def sparse_event(rng, mode, bank, length, references, note):
    """Neutrals and references on a grid, far apart from each other."""
    event = Event(rng, mode, bank)
    event.length = min(length, SIZES.neutrals)
    event.reference_count = min(references, SIZES.tracks)
    for position, neutral in enumerate(event.neutrals):
        neutral["eta"] = -480 + 27 * position
        neutral["phi"] = -300 + 150 * (position % 3)
        neutral["overlap"] = 0
        neutral["cluster"] = position
        neutral["pt"] = 1000 + 37 * position
    for position, reference in enumerate(event.references):
        reference["eta"] = -470 + 29 * position
        reference["phi"] = 340
        reference["pt"] = 100 + 5 * position
    event.note = note
    return event


def place(target, eta, phi):
    target["eta"] = eta
    target["phi"] = phi


def two_squares(total, choice):
    """Deltas (a, b) with a * a + b * b == total, both at most 127."""
    pairs = [(a, b) for a in range(128) for b in range(128) if a * a + b * b == total]
    if not pairs:
        raise ValueError("%d is not a sum of two squares below 128" % total)
    return pairs[choice % len(pairs)]


def directed_events(rng, bank_modes):
    events = []
    events.append(sparse_event(rng, common.BARREL, 0, 0, 30, "empty neutral list"))
    events.append(sparse_event(rng, common.FORWARD, 1, 0, 0, "empty forward event"))
    events.append(sparse_event(rng, common.BARREL, 1, 12, 0, "no references, zero sums"))

    event = sparse_event(rng, common.BARREL, 0, 10, 10, "dR2 zero and pT clip")
    for position in range(min(event.length, event.reference_count)):
        place(event.references[position], event.neutrals[position]["eta"], event.neutrals[position]["phi"])
        event.references[position]["pt"] = (0, 1, 17, 254, 255, 256, 1000, 65535, 128, 3)[position]
    events.append(event)

    event = sparse_event(rng, common.ENDCAP, 0, 8, 8, "cone edge")
    cone = bank_modes[0][common.ENDCAP]["cone"]
    for position in range(8):
        neutral = event.neutrals[position]
        delta_eta, delta_phi = two_squares(cone + (position & 1), position)
        place(event.references[position], neutral["eta"] + delta_eta, neutral["phi"] + delta_phi)
        event.references[position]["pt"] = 200
    events.append(event)

    event = sparse_event(rng, common.BARREL, 1, 4, 30, "saturated sum")
    for position in range(event.reference_count):
        owner = 1 if position >= event.reference_count - 2 else 0
        place(event.references[position], event.neutrals[owner]["eta"], event.neutrals[owner]["phi"] + (position % 3))
        event.references[position]["pt"] = 255 + position
    events.append(event)

    event = sparse_event(rng, common.FORWARD, 1, 20, 0, "forward self skip")
    for position in range(event.length, SIZES.neutrals):
        event.neutrals[position]["pt"] = 9
    place(event.neutrals[5], 0, 0)
    place(event.neutrals[6], 0, 0)
    place(event.neutrals[7], 3, 4)
    events.append(event)

    event = sparse_event(rng, common.FORWARD, 0, 35, 0, "forward %d neutrals, %d kept, %d references" % (
        SIZES.neutrals, SIZES.slots, min(SIZES.slots, fu_model.FORWARD_REFERENCE_LIMIT)))
    for position in range(event.length):
        event.neutrals[position]["overlap"] = int(position in (3, 17, 30))
        event.neutrals[position]["pt"] = (position * 7919) % 3000
        place(event.neutrals[position], (position % 6) * 3, (position // 6) * 3)
    events.append(event)

    event = sparse_event(rng, common.FORWARD, 1, 31, 0, "forward 31 kept, one excluded reference")
    for position in range(event.length):
        event.neutrals[position]["pt"] = 500 + (position % 4)
        place(event.neutrals[position], (position % 5) * 6, (position // 5) * 6)
    events.append(event)

    event = sparse_event(rng, common.BARREL, 0, 35, 30, "delta saturation with full cone")
    for position in range(event.reference_count):
        place(event.references[position], 511 - position, 359)
        event.references[position]["pt"] = 255
    for position in range(event.length):
        place(event.neutrals[position], -512 + 3 * position, -360 + position)
    events.append(event)

    event = sparse_event(rng, common.BARREL, 1, 33, 30, "overlap and truncated neutrals")
    for position in range(event.length):
        event.neutrals[position]["overlap"] = int(position % 4 == 0)
        event.neutrals[position]["pt"] = 40 * position
    events.append(event)
    return events


def directed_modes(rng):
    modes = []
    for mode in range(3):
        modes.append({"cone": 2500, "logistic_base": 800, "logistic_shift": 1,
                      "weighted_pt_min": 0})
    return modes


# -----------------------------------------------------------------------------
# Case files
# -----------------------------------------------------------------------------

def write_case(path, phases, seed):
    writer = common.CaseWriter(path)
    notes = []
    writer.value(len(phases))
    writer.newline()
    rng = common.seeded(seed)
    for phase, (bank_modes, logistic, events) in enumerate(phases):
        configs = common.bank_configs(rng, bank_modes)
        writer.value(configs[0], configs[1])
        writer.newline()
        for bank in range(2):
            writer.value(*logistic[bank])
            writer.newline()
        writer.value(len(events))
        writer.newline()
        slots = common.SlotCounter(rng)
        for number, event in enumerate(events):
            mode_config = bank_modes[event.bank][event.mode]
            keep, reference_mask, keys, payloads, saturated, results = expected(event, mode_config,
                                                                                logistic[event.bank])
            flags = rng.getrandbits(9) & ~((1 << common.FLAG_NEUTRAL_TRUNC) | (1 << common.FLAG_CANDIDATE_TRUNC)
                                           | (1 << common.FLAG_PUPPI_SATURATE))
            if event.length > SIZES.slots:
                flags |= 1 << common.FLAG_NEUTRAL_TRUNC
            counts = (rng.randint(0, 30), rng.randint(0, 20), rng.randint(0, 15), rng.randint(0, 4))
            desc = common.descriptor(rng, slots.next(), event.mode, event.bank, counts, flags)
            writer.value(event.gap, desc, event.length, keep, reference_mask, event.reference_count)
            writer.newline()
            writer.value(*[event.neutral_word(position) for position in range(SIZES.neutrals)])
            writer.newline()
            writer.value(*[event.reference_word(position) for position in range(REFERENCE_STORE)])
            writer.newline()
            writer.value(*keys)
            writer.newline()
            writer.value(*payloads)
            writer.newline()
            writer.value(int(saturated))
            writer.newline()
            notes.append("phase %d event %d mode %d bank %d length %d references %d saturated %d: %s" % (
                phase, number, event.mode, event.bank, event.length, event.reference_count, saturated, event.note))
            notes.append("  sums %s" % [result.total for result in results])
            notes.append("  weights %s" % [result.weight for result in results])
    writer.close()
    with open(path + ".txt", "w") as handle:
        handle.write("\n".join(notes) + "\n")


def case_random(path, seed):
    rng = common.seeded(seed)
    bank_modes = [random_modes(rng), random_modes(rng)]
    events = []
    for _ in range(60):
        mode = rng.choice((common.BARREL, common.BARREL, common.ENDCAP, common.FORWARD))
        events.append(random_event(rng, mode, rng.getrandbits(1), True))
    write_case(path, [(bank_modes, random_logistic(rng), events)], seed + 1)


def case_mixed(path, seed):
    rng = common.seeded(seed)
    phases = []
    for _ in range(2):
        bank_modes = [random_modes(rng), random_modes(rng)]
        events = []
        for _ in range(30):
            mode = rng.choice((common.BARREL, common.ENDCAP, common.FORWARD))
            event = random_event(rng, mode, rng.getrandbits(1), rng.random() < 0.3)
            event.gap = rng.choice((EVENT_INTERVAL, rng.randint(64, 180)))
            events.append(event)
        phases.append((bank_modes, random_logistic(rng), events))
    write_case(path, phases, seed + 1)


def case_directed(path, seed):
    rng = common.seeded(seed)
    bank_modes = [directed_modes(rng), directed_modes(rng)]
    bank_modes[0][common.BARREL]["cone"] = 16383
    bank_modes[1][common.BARREL]["logistic_shift"] = 2
    bank_modes[1][common.FORWARD]["logistic_base"] = 500
    events = directed_events(rng, bank_modes)
    write_case(path, [(bank_modes, random_logistic(rng), events)], seed + 1)


CASES = {
    "random": (case_random, 401),
    "mixed": (case_mixed, 502),
    "directed": (case_directed, 603),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    common.add_sizes_argument(parser, SIZE_NAMES)
    arguments = parser.parse_args()
    sizes = common.parse_sizes(parser, arguments.sizes, SIZE_NAMES)
    SIZES.tracks = sizes.get("TRACKS", common.TRACKS)
    SIZES.neutrals = sizes.get("HADRONIC", common.HADRONIC) + sizes.get("EM", common.EM)
    SIZES.slots = 2 * sizes.get("PAIR_UNITS", common.PAIR_SLOTS // 2)
    for name, (function, seed) in CASES.items():
        function(os.path.join(arguments.outdir, "puppi_%s.case" % name), seed)
        print("puppi_%s" % name)


if __name__ == "__main__":
    main()
