#!/usr/bin/env python3
# =============================================================================
# gen_link.py
# Stimulus and expected results for the linker testbench
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import gen_common as common  # noqa: E402
from gen_common import fu_model  # noqa: E402

LANE_WIDTH     = 21
EVENT_INTERVAL = 63

# Events hold lane lists of the full size, so that directed events can name
# any object. Only the first HADRONIC, EM and MUONS entries reach the linker.
FULL_HADRONIC = 20
FULL_EM       = 15
FULL_MUONS    = 4
SIZE_NAMES    = ("TRACKS", "HADRONIC", "EM", "MUONS")


# -----------------------------------------------------------------------------
# Event description
# -----------------------------------------------------------------------------

class Event:
    def __init__(self, rng, mode, bank, counts):
        self.mode = mode
        self.bank = bank
        sizes = (common.TRACKS, common.HADRONIC, common.EM, common.MUONS)
        self.counts = [min(count, size) for count, size in zip(counts, sizes)]
        self.gap = EVENT_INTERVAL
        self.note = ""
        self.tracks = []
        for _ in range(common.TRACK_STORE):
            self.tracks.append({
                "pt": rng.getrandbits(16),
                "eta": rng.randint(common.ETA_LOW, common.ETA_HIGH),
                "phi": rng.randint(common.PHI_LOW, common.PHI_HIGH),
                "z0": rng.randint(-511, 511),
                "quality": rng.getrandbits(4),
                "overlap": rng.getrandbits(1),
            })
        self.hadronic = [self.random_lane(rng, rng.getrandbits(1)) for _ in range(FULL_HADRONIC)]
        self.em = [self.random_lane(rng, 1) for _ in range(FULL_EM)]
        self.muons = [self.random_lane(rng, 0) for _ in range(FULL_MUONS)]

    @staticmethod
    def random_lane(rng, em):
        return {"eta": rng.randint(common.ETA_LOW, common.ETA_HIGH),
                "phi": rng.randint(common.PHI_LOW, common.PHI_HIGH),
                "em": em}

    def lanes_word(self):
        word = 0
        lanes = self.hadronic[:common.HADRONIC] + self.em[:common.EM] + self.muons[:common.MUONS]
        for position, lane in enumerate(lanes):
            record = (common.coord_bits(lane["eta"]) | (common.coord_bits(lane["phi"]) << 10)
                      | (lane["em"] << 20))
            word |= record << (LANE_WIDTH * position)
        return word

    def track_word(self, index):
        track = self.tracks[index]
        return (track["pt"] | (common.coord_bits(track["eta"]) << 16)
                | (common.coord_bits(track["phi"]) << 26) | ((track["z0"] & 0x3FF) << 36)
                | (track["quality"] << 46) | (track["overlap"] << 50))


def expected_results(event, mode_config):
    """Per-track slot words from the model's link_event."""
    track_count, hadronic_count, em_count, muon_count = event.counts
    valid = [index for index in range(track_count)
             if event.mode in (common.BARREL, common.ENDCAP)
             and event.tracks[index]["quality"] >= mode_config["quality_min"]]
    tracks = [(index, event.tracks[index]["eta"], event.tracks[index]["phi"]) for index in valid]
    clusters = []
    muons = []
    if event.mode == common.BARREL:
        clusters += [(index, lane["eta"], lane["phi"], False)
                     for index, lane in enumerate(event.hadronic[:hadronic_count])]
        clusters += [(common.EM_BASE + index, lane["eta"], lane["phi"], True)
                     for index, lane in enumerate(event.em[:em_count])]
        muons = [(index, lane["eta"], lane["phi"]) for index, lane in enumerate(event.muons[:muon_count])]
    elif event.mode == common.ENDCAP:
        clusters += [(index, lane["eta"], lane["phi"], bool(lane["em"]))
                     for index, lane in enumerate(event.hadronic[:hadronic_count])]
    links = fu_model.link_event(tracks, clusters, muons, mode_config["cluster_cut"], mode_config["muon_cut"])
    words = []
    for slot in range(common.TRACKS):
        if slot not in links:
            words.append(0)
            continue
        link = links[slot]
        word = 1
        if link.cluster is not None:
            word |= 2 | (link.cluster << 2) | (int(link.cluster_em) << 8)
        if link.muon is not None:
            word |= 1 << 9
        words.append(word)
    return words


# -----------------------------------------------------------------------------
# Random events
# -----------------------------------------------------------------------------

def mode_counts(mode, full, rng):
    if full:
        counts = [common.TRACKS, common.HADRONIC, common.EM, common.MUONS]
    else:
        counts = [rng.randint(0, common.TRACKS), rng.randint(0, common.HADRONIC),
                  rng.randint(0, common.EM), rng.randint(0, common.MUONS)]
    if mode == common.ENDCAP:
        counts[2] = counts[3] = 0
    elif mode == common.FORWARD:
        counts[0] = counts[3] = 0
    elif mode == common.RESERVED:
        counts = [0, 0, 0, 0]
    return counts


def random_event(rng, mode, bank, full):
    event = Event(rng, mode, bank, mode_counts(mode, full, rng))
    clusters = event.hadronic[:common.HADRONIC] + (event.em[:common.EM] if mode == common.BARREL else [])
    for track in event.tracks[:common.TRACKS]:
        draw = rng.random()
        if draw < 0.6 and clusters:
            centre = rng.choice(clusters)
            track["eta"] = common.near(rng, centre["eta"], rng.choice((2, 8, 40)), common.ETA_LOW, common.ETA_HIGH)
            track["phi"] = common.near(rng, centre["phi"], rng.choice((2, 8, 40)), common.PHI_LOW, common.PHI_HIGH)
    for muon in event.muons[:common.MUONS]:
        if rng.random() < 0.8:
            centre = rng.choice(event.tracks[:max(1, event.counts[0])])
            muon["eta"] = common.near(rng, centre["eta"], rng.choice((0, 3, 20)), common.ETA_LOW, common.ETA_HIGH)
            muon["phi"] = common.near(rng, centre["phi"], rng.choice((0, 3, 20)), common.PHI_LOW, common.PHI_HIGH)
    event.note = "random"
    return event


def random_modes(rng, quality_max):
    modes = []
    for _ in range(3):
        modes.append({
            "cluster_cut": rng.choice((rng.randint(0, 16383), rng.randint(200, 3000), rng.randint(3000, 16383))),
            "muon_cut": rng.choice((rng.randint(0, 16383), rng.randint(50, 2000))),
            "quality_min": rng.randint(0, quality_max),
        })
    return modes


# -----------------------------------------------------------------------------
# Directed events
# -----------------------------------------------------------------------------

def parked_event(rng, mode, bank, counts, note):
    """Event whose objects sit apart from each other beyond any small cut."""
    event = Event(rng, mode, bank, counts)
    for index, track in enumerate(event.tracks):
        track["eta"] = -500 + 33 * index
        track["phi"] = -350
        track["quality"] = 15
    for index, lane in enumerate(event.hadronic):
        lane["eta"] = -500 + 33 * index
        lane["phi"] = 350
    for index, lane in enumerate(event.em):
        lane["eta"] = -500 + 33 * index
        lane["phi"] = 200
    for index, lane in enumerate(event.muons):
        lane["eta"] = -500 + 33 * index
        lane["phi"] = 100
    event.note = note
    return event


def place(target, eta, phi):
    target["eta"] = eta
    target["phi"] = phi


def directed_events(rng, bank_modes):
    """Directed events; every mode block of both banks uses the cuts named here."""
    events = []
    full = [common.TRACKS, common.HADRONIC, common.EM, common.MUONS]

    events.append(parked_event(rng, common.BARREL, 0, [0, 0, 0, 0], "empty barrel event"))
    events.append(parked_event(rng, common.BARREL, 1, [30, 0, 0, 0], "tracks only"))
    events.append(parked_event(rng, common.BARREL, 0, [0, 20, 15, 4], "clusters and muons only"))
    events.append(parked_event(rng, common.ENDCAP, 1, [0, 20, 0, 0], "empty endcap tracks"))

    event = parked_event(rng, common.BARREL, 0, full, "equal dR2 ties")
    place(event.tracks[3], 0, 0)
    place(event.hadronic[12], 5, 0)
    place(event.hadronic[4], -5, 0)
    place(event.tracks[7], 100, -100)
    place(event.em[9], 100, -95)
    place(event.em[2], 103, -104)
    place(event.tracks[11], -200, 50)
    place(event.hadronic[17], -200, 55)
    place(event.em[0], -195, 50)
    place(event.tracks[20], 300, 0)
    place(event.hadronic[19], 296, 3)
    place(event.hadronic[18], 305, 0)
    events.append(event)

    event = parked_event(rng, common.BARREL, 1, full, "two muons on one track")
    place(event.tracks[5], 40, 40)
    place(event.muons[0], 42, 40)
    place(event.muons[2], 41, 40)
    place(event.tracks[9], -40, -40)
    place(event.muons[1], -43, -40)
    place(event.muons[3], -37, -40)
    events.append(event)

    event = parked_event(rng, common.BARREL, 0, full, "muon ties between tracks")
    place(event.tracks[2], 60, 10)
    place(event.tracks[14], 60, 16)
    place(event.muons[1], 60, 13)
    place(event.tracks[22], -60, 10)
    event.tracks[21]["quality"] = 0
    place(event.tracks[21], -60, 11)
    place(event.muons[3], -60, 11)
    events.append(event)

    event = parked_event(rng, common.BARREL, 1, full, "delta saturation")
    place(event.tracks[0], -400, 0)
    place(event.hadronic[3], 300, 0)
    place(event.hadronic[10], -270, 0)
    place(event.tracks[1], 0, -300)
    place(event.em[5], 0, 300)
    place(event.hadronic[1], 140, -301)
    place(event.tracks[2], 511, 359)
    place(event.em[14], -512, -360)
    events.append(event)

    event = parked_event(rng, common.BARREL, 0, full, "cut edge")
    place(event.tracks[4], 0, 0)
    events.append(event)

    event = parked_event(rng, common.ENDCAP, 1, [30, 20, 0, 0], "endcap em flags")
    for index in range(8):
        place(event.tracks[index], -300 + 70 * index, 0)
        place(event.hadronic[index], -300 + 70 * index + 2, 1)
        event.hadronic[index]["em"] = index & 1
    events.append(event)

    event = parked_event(rng, common.BARREL, 0, full, "barrel ignores hadronic em flag")
    for index in range(8):
        place(event.tracks[index], -300 + 70 * index, 0)
        place(event.hadronic[index], -300 + 70 * index + 2, 1)
        event.hadronic[index]["em"] = 1
    events.append(event)

    event = parked_event(rng, common.BARREL, 1, full, "quality cut")
    for index in range(common.TRACKS):
        event.tracks[index]["quality"] = index & 15
        place(event.tracks[index], -300 + 20 * index, 0)
    for index in range(common.HADRONIC):
        place(event.hadronic[index], -300 + 20 * index, 1)
    place(event.muons[0], -300 + 20 * 2, 0)
    events.append(event)

    events.append(random_event(rng, common.FORWARD, 0, True))
    events[-1].note = "forward, no tracks"
    events.append(random_event(rng, common.RESERVED, 1, True))
    events[-1].note = "reserved mode"
    return events


def pass_events(rng):
    """Ties between clusters that the linker compares in different passes.

    Indices follow the sizes, so that the first and the last cluster of a list
    fall in different passes whenever the lanes are fewer than the list. The
    barrel event needs at least 4 EM and 6 hadronic clusters, the endcap event
    at least 5 hadronic clusters.
    """
    hadronic_last = common.HADRONIC - 1
    em_last = common.EM - 1
    events = []

    event = parked_event(rng, common.BARREL, 0, [common.TRACKS, common.HADRONIC, common.EM, common.MUONS],
                         "ties across passes")
    place(event.tracks[0], 0, 0)
    place(event.em[0], 5, 0)
    place(event.em[em_last], -5, 0)
    place(event.tracks[1], 100, -100)
    place(event.hadronic[hadronic_last], 104, -100)
    place(event.em[1], 96, -100)
    place(event.tracks[2], -200, 50)
    place(event.hadronic[0], -200, 55)
    place(event.hadronic[hadronic_last - 1], -200, 45)
    place(event.tracks[3], 300, 0)
    place(event.hadronic[1], 303, 0)
    place(event.em[2], 297, 0)
    place(event.tracks[4], -300, -200)
    place(event.hadronic[2], -304, -200)
    place(event.hadronic[hadronic_last - 2], -303, -200)
    place(event.tracks[6], -400, 100)
    place(event.muons[0], -400, 103)
    place(event.muons[common.MUONS - 1], -400, 97)
    events.append(event)

    event = parked_event(rng, common.ENDCAP, 0, [common.TRACKS, common.HADRONIC, 0, 0],
                         "endcap em flags across passes")
    place(event.tracks[0], 0, 0)
    place(event.hadronic[0], 3, 0)
    event.hadronic[0]["em"] = 1
    place(event.hadronic[hadronic_last], 0, 5)
    event.hadronic[hadronic_last]["em"] = 0
    place(event.tracks[1], 150, 0)
    place(event.hadronic[hadronic_last - 1], 150, 2)
    event.hadronic[hadronic_last - 1]["em"] = 1
    place(event.hadronic[1], 150, -4)
    event.hadronic[1]["em"] = 0
    place(event.tracks[2], -150, 0)
    place(event.hadronic[2], -150, 3)
    event.hadronic[2]["em"] = 1
    place(event.hadronic[hadronic_last - 2], -153, 0)
    event.hadronic[hadronic_last - 2]["em"] = 0
    events.append(event)
    return events


def directed_modes():
    modes = []
    for _ in range(3):
        modes.append({"cluster_cut": 10000, "muon_cut": 400, "quality_min": 4})
    return modes


def fix_cut_edge(events, bank_modes):
    """Put the cut-edge clusters exactly on and one past CLUSTER_CUT."""
    for event in events:
        if event.note != "cut edge":
            continue
        cut = bank_modes[event.bank][event.mode]["cluster_cut"]
        for delta_eta in range(0, 128):
            rest = cut - delta_eta * delta_eta
            if rest < 0:
                break
            root = int(rest ** 0.5)
            while root * root > rest:
                root -= 1
            while (root + 1) * (root + 1) <= rest:
                root += 1
            if root * root == rest and root <= 127:
                place(event.hadronic[6], delta_eta, root)
                break
        place(event.tracks[8], -250, -200)
        for delta_eta in range(0, 128):
            rest = cut + 1 - delta_eta * delta_eta
            if rest < 0:
                break
            root = int(rest ** 0.5)
            while root * root > rest:
                root -= 1
            while (root + 1) * (root + 1) <= rest:
                root += 1
            if root * root == rest and root <= 127:
                place(event.hadronic[2], -250 + delta_eta, -200 + root)
                break
        place(event.tracks[9], 250, -200)
        for delta_eta in range(0, 128):
            rest = cut - delta_eta * delta_eta
            if rest < 0:
                break
            root = int(rest ** 0.5)
            while root * root > rest:
                root -= 1
            while (root + 1) * (root + 1) <= rest:
                root += 1
            if root * root == rest and root <= 127:
                place(event.em[7], 250 - delta_eta, -200 - root)
                break
        muon_cut = bank_modes[event.bank][event.mode]["muon_cut"]
        place(event.tracks[12], 450, -300)
        place(event.muons[2], 450, -300 + int(muon_cut ** 0.5))
        place(event.tracks[13], 450, 300)
        place(event.muons[3], 450, 300 + int(muon_cut ** 0.5) + 1)


# -----------------------------------------------------------------------------
# Case files
# -----------------------------------------------------------------------------

def write_case(path, phases):
    """phases: list of (bank_modes, configs, events)."""
    writer = common.CaseWriter(path)
    notes = []
    writer.value(len(phases))
    writer.newline()
    for phase, (bank_modes, configs, events) in enumerate(phases):
        writer.value(configs[0], configs[1], len(events))
        writer.newline()
        slots = common.SlotCounter(common.seeded(len(events)))
        rng = common.seeded(len(events) * 7 + 1)
        for number, event in enumerate(events):
            mode_config = bank_modes[event.bank][event.mode] if event.mode != common.RESERVED else \
                {"cluster_cut": 0, "muon_cut": 0, "quality_min": 0}
            desc = common.descriptor(rng, slots.next(), event.mode, event.bank, event.counts)
            writer.value(event.gap, desc, event.lanes_word())
            writer.newline()
            writer.value(*[event.track_word(index) for index in range(common.TRACK_STORE)])
            writer.newline()
            results = expected_results(event, mode_config)
            writer.value(*results)
            writer.newline()
            notes.append("phase %d event %d mode %d bank %d counts %s gap %d: %s" % (
                phase, number, event.mode, event.bank, event.counts, event.gap, event.note))
    writer.close()
    with open(path + ".txt", "w") as handle:
        handle.write("\n".join(notes) + "\n")


def case_random(path, seed):
    rng = common.seeded(seed)
    bank_modes = [random_modes(rng, 3), random_modes(rng, 3)]
    events = [random_event(rng, common.BARREL, rng.getrandbits(1), True) for _ in range(64)]
    write_case(path, [(bank_modes, common.bank_configs(rng, bank_modes), events)])


def case_mixed(path, seed):
    rng = common.seeded(seed)
    phases = []
    for _ in range(2):
        bank_modes = [random_modes(rng, 15), random_modes(rng, 6)]
        events = []
        for _ in range(40):
            mode = rng.choice((common.BARREL, common.BARREL, common.ENDCAP, common.ENDCAP,
                               common.FORWARD, common.RESERVED))
            event = random_event(rng, mode, rng.getrandbits(1), rng.random() < 0.3)
            event.gap = rng.choice((EVENT_INTERVAL, EVENT_INTERVAL, rng.randint(64, 200)))
            events.append(event)
        phases.append((bank_modes, common.bank_configs(rng, bank_modes), events))
    write_case(path, phases)


def case_directed(path, seed):
    rng = common.seeded(seed)
    bank_modes = [directed_modes(), directed_modes()]
    bank_modes[1][common.BARREL]["cluster_cut"] = 16383
    bank_modes[1][common.BARREL]["muon_cut"] = 16383
    bank_modes[0][common.BARREL]["cluster_cut"] = 1234
    events = directed_events(rng, bank_modes)
    fix_cut_edge(events, bank_modes)
    saturation = [event for event in events if event.note == "delta saturation"]
    for event in saturation:
        event.bank = 1
    write_case(path, [(bank_modes, common.bank_configs(rng, bank_modes), events)])


def case_passes(path, seed):
    rng = common.seeded(seed)
    bank_modes = [directed_modes(), directed_modes()]
    bank_modes[0][common.BARREL]["cluster_cut"] = 1234
    events = pass_events(rng)
    for _ in range(6):
        events.append(random_event(rng, common.BARREL, rng.getrandbits(1), True))
        events.append(random_event(rng, common.ENDCAP, rng.getrandbits(1), True))
    write_case(path, [(bank_modes, common.bank_configs(rng, bank_modes), events)])


CASES = {
    "random": (case_random, 101),
    "mixed": (case_mixed, 202),
    "directed": (case_directed, 303),
    "passes": (case_passes, 404),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    common.add_sizes_argument(parser, SIZE_NAMES)
    arguments = parser.parse_args()
    for name, value in common.parse_sizes(parser, arguments.sizes, SIZE_NAMES).items():
        setattr(common, name, value)
    for name, (function, seed) in CASES.items():
        function(os.path.join(arguments.outdir, "link_%s.case" % name), seed)
        print("link_%s" % name)


if __name__ == "__main__":
    main()
