# =============================================================================
# recipes_modes.py
# Modes, bank swaps and register map tests
# =============================================================================

import copy
import math
import pathlib
import sys

from gen_cases import (ADDRESS_CONTROL, ADDRESS_IRQ_ENABLE, BANK_BASES, BANK_GAIN_TABLE, BANK_LOGISTIC_TABLE,
                       CONTROL_ENABLE, CONTROL_SWAP, EM, EVENT_INTERVAL, FULL_SIZES, HADRONIC, MUONS, OBJECT_LINKS,
                       SIZES, STICKY_ALL, TRACKS, bank_writes, clamp, cluster, encode_event, logistic_weight, muon,
                       random_content, random_position, random_pt, random_vertex, track)
from recipes_errors import reserved_bit

REPOSITORY = pathlib.Path(__file__).resolve().parents[2]

sys.path.append(str(REPOSITORY / "dv" / "model"))

from fu_regs_program import run_header_program  # noqa: E402

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
ADDRESS_STATUS = 0x0004
ADDRESS_EVENT_COUNT = 0x0010
ADDRESS_DROP_COUNT = 0x0014
ADDRESS_DISCARD_COUNT = 0x0018
ADDRESS_CONFIG_ID = 0x001C
CONTROL_REGISTERS = (0x0000, 0x0004, 0x0008, 0x000C, 0x0010, 0x0014, 0x0018, 0x001C)

MODE_BARREL = 0
MODE_ENDCAP = 1
MODE_FORWARD = 2
MODE_RESERVED = 3

GAIN_ENTRIES = 64
LOGISTIC_ENTRIES = 1024

# Addresses that no register or table decodes, and misaligned ones
UNMAPPED = (0x0020, 0x0024, 0x003C, 0x0100, 0x1000, 0x2000, 0x3FFC, 0x401C, 0x4020, 0x40FC, 0x4124, 0x413C,
            0x4164, 0x41A4, 0x41C0, 0x41FC, 0x4200, 0x43FC, 0x4500, 0x4FFC, 0x5000 + 0x1000, 0x6000, 0x7FFC,
            0x801C, 0x8500, 0x8FFC, 0xA000, 0xBFFC, 0xC000, 0xC100, 0xFFFC)
MISALIGNED = (0x0001, 0x0002, 0x0003, 0x0005, 0x000E, 0x4001, 0x4102, 0x4403, 0x5001, 0x8002, 0x8403, 0x9FFF)


def bank_register_addresses(bank_number):
    base = BANK_BASES[bank_number]
    offsets = [0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x018]
    for mode in range(3):
        offsets += [0x100 + 0x40 * mode + 4 * index for index in range(9)]
    return [base + offset for offset in offsets]


def register_values(bank_number, bank):
    """Register writes of one bank, without its tables."""
    limit = BANK_BASES[bank_number] + BANK_GAIN_TABLE
    return [(address, data) for address, data in bank_writes(bank_number, bank) if address < limit]


def gain_address(bank_number, entry):
    return BANK_BASES[bank_number] + BANK_GAIN_TABLE + 4 * entry


def logistic_address(bank_number, entry):
    return BANK_BASES[bank_number] + BANK_LOGISTIC_TABLE + 4 * entry


def write(address, data, strobes=0xF):
    return f"W {address:04x} {data & 0xFFFFFFFF:08x} {strobes:x}"


def read(address):
    return f"R {address:04x}"


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------
def distinct_modes(bank, variant):
    """Per-mode cuts and tables that differ, so a wrong mode block shows."""
    for mode_number, mode in enumerate(bank["modes"]):
        mode.update(cluster_cut=300 + 150 * mode_number + 70 * variant,
                    muon_cut=200 + 40 * variant,
                    quality_min=1 + mode_number + variant,
                    vertex_select=(mode_number + variant) & 1,
                    resolution_hadronic=4 + 6 * mode_number + 3 * variant,
                    resolution_em=10 - 3 * mode_number + 5 * variant,
                    eta_edge0=-140 + 30 * mode_number,
                    eta_edge1=60 + 25 * mode_number - 20 * variant,
                    z0_cuts=(20 + 4 * mode_number, 12 + 6 * variant, 28 - 5 * mode_number),
                    cone=2500 + 900 * mode_number + 1500 * variant,
                    logistic_base=352 + 24 * mode_number - 16 * variant,
                    logistic_shift=(1 + mode_number + variant) & 3,
                    weighted_pt_min=2 + 3 * mode_number + 6 * variant)
    bank["gain"] = [200 + 5 * (entry % 16) + 17 * (entry // 16) + 31 * variant for entry in range(GAIN_ENTRIES)]
    bank["logistic"] = [logistic_weight((index % 256) + 24 * (index // 256) - 40 * variant)
                        for index in range(LOGISTIC_ENTRIES)]
    bank["slack"] = 16 + 20 * variant


def add_mode_event(builder, content, mode, gap=EVENT_INTERVAL):
    event = builder.new_event(gap)
    return encode_event(builder.rng, event, content, builder.banks[builder.active_bank], mode)


# -----------------------------------------------------------------------------
# Content per mode
# -----------------------------------------------------------------------------
def decoys(rng, tracks, count, link):
    """Objects on an unused link, placed on tracks so that any use shows."""
    things = []
    for index in range(count):
        if tracks and rng.random() < 0.8:
            anchor = tracks[index % len(tracks)]
            eta = clamp(anchor["eta"] + rng.randint(-2, 2), (-240, 239))
            phi = clamp(anchor["phi"] + rng.randint(-2, 2), (-200, 199))
        else:
            eta, phi = random_position(rng)
        if link == "muon":
            things.append(muon(eta, phi, rng.randint(0, 65535), rng.getrandbits(1)))
        else:
            things.append(cluster(rng.randint(200, 6000), eta, phi))
    return things


def endcap_content(rng, counts, vertex=True):
    """Tracks on EM-flagged and plain merged clusters, decoys on EM and muon."""
    track_count, merged_count, em_count, muon_count = counts
    content = {"vertex": [random_vertex(rng)] if vertex else []}
    z0 = content["vertex"][0]["z0"][0] if vertex else rng.randint(-150, 150)
    merged = []
    for index in range(merged_count):
        eta, phi = random_position(rng)
        merged.append(cluster(random_pt(rng, 50), eta, phi, em_flag=index % 2 if rng.random() < 0.8 else 1))
    tracks = []
    for index in range(track_count):
        if merged and rng.random() < 0.75:
            target = merged[index % len(merged)]
            eta = clamp(target["eta"] + rng.randint(-10, 10), (-240, 239))
            phi = clamp(target["phi"] + rng.randint(-10, 10), (-200, 199))
            scale = rng.choice((0.2, 0.5, 0.9, 1.1, 1.6))
            pt = max(1, min(65535, int(target["pt"] * scale * rng.uniform(0.8, 1.2))))
        else:
            eta, phi = random_position(rng)
            pt = random_pt(rng, 20)
        z0_track = clamp(z0 + rng.randint(-25, 25), (-511, 511)) if rng.random() < 0.75 else rng.randint(-480, 480)
        tracks.append(track(pt, eta, phi, z0_track, rng.randint(0, 15)))
    content["track"] = tracks
    content["hadronic"] = merged
    content["em"] = decoys(rng, tracks, em_count, "em")
    content["muon"] = decoys(rng, tracks, muon_count, "muon")
    return content


def forward_content(rng, counts, vertex=True, hard_last=3, overlap_hard=4):
    """Calorimeter objects, hard photons last, hard overlap neutrals, decoy tracks and muons."""
    track_count, hadronic_count, em_count, muon_count = counts
    content = {"vertex": [random_vertex(rng)] if vertex else []}
    hadronic = []
    for index in range(hadronic_count):
        if index >= hadronic_count - overlap_hard:
            eta = rng.choice((rng.randint(-240, -201), rng.randint(200, 239)))
            position = (eta, rng.randint(-200, 199))
            pt = rng.randint(3000, 9000)
        else:
            position = random_position(rng, 0.1)
            pt = rng.randint(20, 600) if rng.random() < 0.9 else rng.randint(1000, 2500)
        hadronic.append(cluster(pt, *position, em_flag=rng.getrandbits(1)))
    em = []
    for index in range(em_count):
        position = random_position(rng, 0.1)
        pt = rng.randint(3000, 8000) if index >= em_count - hard_last else rng.randint(20, 500)
        em.append(cluster(pt, *position))
    clusters = hadronic + em
    tracks = []
    for index in range(track_count):
        if clusters and rng.random() < 0.8:
            target = clusters[index % len(clusters)]
            eta, phi = target["eta"], target["phi"]
            pt = max(1, min(65535, target["pt"] + rng.randint(-20, 200)))
        else:
            eta, phi = random_position(rng)
            pt = random_pt(rng, 30)
        tracks.append(track(pt, eta, phi, rng.randint(-100, 100), 15))
    content.update({"track": tracks, "hadronic": hadronic, "em": em,
                    "muon": decoys(rng, tracks, muon_count, "muon")})
    return content


def full_link_content(rng):
    return random_content(rng, (TRACKS, HADRONIC, EM, MUONS))


def content_for_mode(rng, mode, full=True):
    if full:
        counts = (TRACKS, HADRONIC, EM, MUONS)
    else:
        counts = tuple(rng.randint(1, capacity) for capacity in (TRACKS, HADRONIC, EM, MUONS))
    if mode == MODE_ENDCAP:
        return endcap_content(rng, counts)
    if mode == MODE_FORWARD:
        return forward_content(rng, counts, hard_last=rng.randint(0, 3), overlap_hard=rng.randint(0, 4))
    return random_content(rng, counts)


# -----------------------------------------------------------------------------
# Endcap and forward
# -----------------------------------------------------------------------------
def recipe_endcap_full(builder):
    rng = builder.rng
    distinct_modes(builder.banks[0], 0)
    for index in range(builder.parameter("events", 24)):
        counts = (TRACKS, HADRONIC, EM, MUONS)
        if index % 6 == 5:
            counts = (TRACKS + 2, HADRONIC + 2, EM + 3, MUONS + 2)
        content = endcap_content(rng, counts, vertex=index % 8 != 7)
        if index % 4 == 2:
            # tracks above the cluster energy, on EM-flagged and plain clusters
            for item in content["track"][:10]:
                item["quality"] = 15
                item["pt"] = min(65535, 2 * item["pt"] + 40)
        add_mode_event(builder, content, MODE_ENDCAP)


def recipe_endcap_empty(builder):
    rng = builder.rng
    distinct_modes(builder.banks[0], 0)
    for index in range(builder.parameter("events", 16)):
        kind = index % 4
        if kind == 0:
            # used links empty, unused links full
            content = endcap_content(rng, (0, 0, EM, MUONS))
            content["em"] = decoys(rng, [], EM, "em")
            content["muon"] = decoys(rng, [], MUONS, "muon")
        elif kind == 1:
            content = {"vertex": [] if index % 8 == 1 else [random_vertex(rng)]}
        elif kind == 2:
            # tracks alone, EM clusters on them
            content = endcap_content(rng, (rng.randint(1, TRACKS), 0, EM, MUONS))
        else:
            # merged clusters alone, no vertex
            content = endcap_content(rng, (0, rng.randint(1, HADRONIC), EM, MUONS), vertex=False)
        add_mode_event(builder, content, MODE_ENDCAP)


def recipe_forward_full(builder):
    rng = builder.rng
    distinct_modes(builder.banks[0], 0)
    for index in range(builder.parameter("events", 20)):
        counts = (TRACKS, HADRONIC, EM, MUONS)
        if index % 5 == 4:
            counts = (TRACKS + 1, HADRONIC + 1, EM + 2, MUONS + 1)
        content = forward_content(rng, counts, vertex=index % 6 != 5, hard_last=3, overlap_hard=4 + index % 3)
        if index % 5 == 2:
            # every neutral at one pT, truncation falls on rank and position
            for item in content["hadronic"] + content["em"]:
                item["pt"] = 400
        add_mode_event(builder, content, MODE_FORWARD)


def recipe_forward_empty(builder):
    rng = builder.rng
    distinct_modes(builder.banks[0], 0)
    for index in range(builder.parameter("events", 16)):
        kind = index % 4
        if kind == 0:
            content = forward_content(rng, (TRACKS, 0, 0, MUONS))
        elif kind == 1:
            content = {"vertex": [] if index % 8 == 1 else [random_vertex(rng)]}
        elif kind == 2:
            content = forward_content(rng, (TRACKS, 1, 0, MUONS), hard_last=0, overlap_hard=0)
        else:
            content = forward_content(rng, (rng.randint(0, TRACKS), 0, 1, MUONS), vertex=False, hard_last=1,
                                      overlap_hard=0)
        add_mode_event(builder, content, MODE_FORWARD)


def recipe_mode3_header_only(builder):
    rng = builder.rng
    distinct_modes(builder.banks[0], 0)
    for index in range(builder.parameter("events", 16)):
        kind = index % 4
        if kind == 0:
            content = full_link_content(rng)
        elif kind == 1:
            # over capacity and out of range words on every link
            content = random_content(rng, (TRACKS + 2, HADRONIC + 1, EM + 1, MUONS + 1))
            content["vertex"].append(random_vertex(rng))
            content["track"][min(3, TRACKS + 1)]["reserved"] = 1 << 55
            content["em"][min(2, EM)]["raw_eta"] = -512
        elif kind == 2:
            content = {"vertex": []}
        else:
            content = full_link_content(rng)
            content["vertex"] = []
        add_mode_event(builder, content, MODE_RESERVED)
        if index % 2:
            # a normal event right behind the header-only one
            add_mode_event(builder, content_for_mode(rng, index % 3), index % 3)


def mode_sequence(symbols):
    """De Bruijn sequence of order two over symbols: every ordered pair once."""
    count = len(symbols)
    sequence = []
    word = [0, 0, 0]

    def search(position, period):
        if position > 2:
            if 2 % period == 0:
                sequence.extend(word[1:period + 1])
            return
        word[position] = word[position - period]
        search(position + 1, period)
        for value in range(word[position - period] + 1, count):
            word[position] = value
            search(position + 1, position)

    search(1, 1)
    return [symbols[index] for index in sequence + sequence[:1]]


def recipe_mode_switch_all_orders(builder):
    rng = builder.rng
    distinct_modes(builder.banks[0], 0)
    orders = []
    for _ in range(builder.parameter("rounds", 3)):
        orders += mode_sequence((MODE_BARREL, MODE_ENDCAP, MODE_FORWARD))
    orders += mode_sequence((MODE_BARREL, MODE_ENDCAP, MODE_FORWARD, MODE_RESERVED))
    for index, mode in enumerate(orders):
        content = content_for_mode(rng, mode, full=index % 3 != 2)
        for link in OBJECT_LINKS:
            if not content.get(link):
                content[link] = random_content(rng, (TRACKS, HADRONIC, EM, MUONS))[link]
        add_mode_event(builder, content, mode)


# -----------------------------------------------------------------------------
# Bank swaps
# -----------------------------------------------------------------------------
def recipe_bank_swap_back_to_back(builder):
    rng = builder.rng
    distinct_modes(builder.banks[0], 0)
    distinct_modes(builder.banks[1], 1)
    builder.banks[1]["offsets"] = dict(builder.banks[0]["offsets"])
    # Swap requests are sampled from well before to well after the close that
    # the request meets, the close itself included.
    offsets = (-40, -5, -2, -1, 0, 1, 2, 3, 4, 10, 40, 59, 61, 62)
    for round_number, offset in enumerate(offsets):
        for index in range(8):
            mode = (round_number + index) % 3
            event = add_mode_event(builder, content_for_mode(rng, mode, full=index % 4 != 3), mode)
            if index == 1:
                event.apb.append((offset, write(ADDRESS_CONTROL, CONTROL_ENABLE | CONTROL_SWAP)))
                event.apb.append((offset, read(ADDRESS_STATUS)))
                event.apb.append((offset, read(ADDRESS_CONTROL)))
            if index in (3, 7):
                # the bank left by the swap: refused while busy, new cuts once idle
                left = round_number % 2
                for address, data in register_values(left, builder.banks[left])[7:16]:
                    event.apb.append((40, write(address, data ^ (0x00010001 if index == 7 else 0x00020002))))
                    event.apb.append((40, read(address)))
    builder.drain = 1200


def reset_and_program(builder, event, banks, offset, length):
    """A reset in the event's quiet time, then both banks and the enable."""
    release = offset + length
    event.add_reset_state(offset, release)
    actions = []
    for bank_number, bank in enumerate(banks):
        actions += [write(address, data) for address, data in bank_writes(bank_number, bank)]
    actions.append(read(ADDRESS_STATUS))
    actions.append(write(ADDRESS_CONTROL, CONTROL_SWAP))
    actions.append(read(ADDRESS_STATUS))
    actions.append(read(ADDRESS_CONTROL))
    actions.append(write(ADDRESS_IRQ_ENABLE, STICKY_ALL))
    actions.append(write(ADDRESS_CONTROL, CONTROL_ENABLE))
    actions.append(read(ADDRESS_STATUS))
    for text in actions:
        event.apb.append((release + 3, text))
    return transfer_cycles(actions)


def recipe_bank_programming_idle(builder):
    rng = builder.rng
    # The configuration block programs the default banks. A reset then clears
    # the registers and keeps the tables, and both banks are programmed anew
    # while disabled.
    programmed = [copy.deepcopy(builder.banks[0]), copy.deepcopy(builder.banks[1])]
    distinct_modes(programmed[0], 0)
    distinct_modes(programmed[1], 1)
    programmed[1]["gain"] = [256 + 3 * (entry % 8) for entry in range(GAIN_ENTRIES)]
    # About 2,300 transfers of three cycles before the enable
    gap = 7400
    first = builder.new_event(gap)
    first.quiet = gap - 50
    cycles = reset_and_program(builder, first, programmed, -(gap - 20), 6)
    assert cycles + 40 < gap - 60
    encode_event(rng, first, content_for_mode(rng, MODE_BARREL), programmed[1], MODE_BARREL)
    for index in range(builder.parameter("events", 12)):
        mode = index % 3
        event = builder.new_event()
        encode_event(rng, event, content_for_mode(rng, mode, full=index % 2 == 0), programmed[1], mode)


# -----------------------------------------------------------------------------
# Large and small events alternated
# -----------------------------------------------------------------------------
ALTERNATE_ROUND = 12
ALTERNATE_Z_SPAN = (-400, 400)
ALTERNATE_Z_APART = 90
ALTERNATE_SWAP_OFFSET = -30
# 64 log2 of a typical PUPPI sum of these events
ALTERNATE_LOG2_SUM = 1000
VALID_BITS = ((1, 1), (1, 0), (0, 1))
SMALL_PLANS = ("plain", "range", "capacity")


def alternate_modes(rounds):
    """Modes that differ between neighbours, in rounds of rising and falling order.

    Over two rounds a large event is followed by a small one in every ordered
    pair of the three modes.
    """
    modes = []
    for round_number in range(rounds):
        step = 1 if round_number % 2 == 0 else -1
        modes += [(step * index) % 3 for index in range(ALTERNATE_ROUND)]
    return modes


def alternate_ids(first, count):
    """Event IDs with every bit changed from a large event to the small one after it."""
    large = [(first + number) & 0xFFFF for number in range(count)]
    # ~x equals x + 1 only for x of 0x7FFF and 0xFFFF, so keep clear of both
    while any(identity in (0x7FFF, 0xFFFF) for identity in large):
        large = [(identity - count) & 0xFFFF for identity in large]
    return [identity for value in large for identity in (value, ~value & 0xFFFF)]


def alternate_logistic(bank, variant):
    """Logistic steps centred where these events' sums fall, so a changed sum changes the weight."""
    for mode_number, mode in enumerate(bank["modes"]):
        shift = 1 + (mode_number + variant) % 2
        table_offset = 24 * mode_number - 40 * variant
        mode.update(logistic_shift=shift, logistic_base=ALTERNATE_LOG2_SUM - ((128 - table_offset) << shift))


def far_vertices(rng, previous):
    """Two vertex positions apart from each other and from the previous event's."""
    while True:
        z0 = (rng.randint(*ALTERNATE_Z_SPAN), rng.randint(*ALTERNATE_Z_SPAN))
        values = list(z0) + list(previous)
        if all(abs(first - second) >= ALTERNATE_Z_APART
               for index, first in enumerate(values) for second in values[index + 1:]):
            return z0


def chosen_vertex(mode, vertex):
    select = mode["vertex_select"]
    for number in (select, 1 - select):
        if vertex["valid"][number]:
            return vertex["z0"][number]
    return None


def band_cut(mode, eta):
    if eta < mode["eta_edge0"]:
        return mode["z0_cuts"][0]
    if eta < mode["eta_edge1"]:
        return mode["z0_cuts"][1]
    return mode["z0_cuts"][2]


def alternate_track(rng, mode, vertex, position, pt, primary, quality=15):
    """A track inside or just outside the z0 cut of its band around the chosen vertex."""
    eta, phi = position
    chosen = chosen_vertex(mode, vertex)
    if chosen is None:
        z0 = rng.randint(-480, 480)
    else:
        cut = band_cut(mode, eta)
        if primary:
            z0 = chosen + rng.choice((-cut, cut, rng.randint(-cut, cut), rng.randint(-cut, cut)))
        else:
            others = [z for z, valid in zip(vertex["z0"], vertex["valid"]) if valid and abs(z - chosen) > cut + 8]
            if others and rng.random() < 0.6:
                z0 = rng.choice(others) + rng.randint(-8, 8)
            else:
                z0 = chosen + rng.choice((-1, 1)) * rng.choice((cut + 1, rng.randint(cut + 1, cut + 60)))
    return track(pt, clamp(eta, (-240, 239)), clamp(phi, (-200, 199)), clamp(z0, (-511, 511)), quality)


def large_position(rng):
    """A spot in the margin, or in a part of the core as dense as the full size's core."""
    if rng.random() < 0.1:
        return random_position(rng, 1.0)
    scale = min(1.0, math.sqrt(TRACKS / FULL_SIZES["TRACKS"]))
    return round(rng.randint(-200, 199) * scale), round(rng.randint(-160, 159) * scale)


def large_content(rng, mode, vertex, primary_fraction, used_clusters):
    """Every link at its capacity, the used clusters spread over the tracks in index order."""
    tracks = []
    for _ in range(TRACKS):
        pt = rng.randint(8, 500) if rng.random() < 0.85 else rng.randint(500, 3000)
        quality = 15 if rng.random() < 0.8 else rng.randint(0, 5)
        tracks.append(alternate_track(rng, mode, vertex, large_position(rng), pt, rng.random() < primary_fraction,
                                      quality))
    clusters = []
    for number in range(HADRONIC + EM):
        # Later clusters sit on later tracks and are harder, so the second
        # PUPPI block is emitted and depends on references past the first few.
        anchor = tracks[min(number * TRACKS // used_clusters, TRACKS - 1)]
        late = 2 * number >= used_clusters
        if rng.random() < 0.12:
            eta, phi = large_position(rng)
        else:
            distance = rng.randint(12, 45)
            eta = clamp(anchor["eta"] + rng.choice((-1, 1)) * rng.randint(0, distance), (-240, 239))
            phi = clamp(anchor["phi"] + rng.choice((-1, 1)) * rng.randint(0, distance), (-200, 199))
        clusters.append(cluster(rng.randint(800 if late else 100, 5000 if late else 4000), eta, phi,
                                rng.getrandbits(1)))
    muons = []
    for _ in range(MUONS):
        anchor = rng.choice(tracks)
        muons.append(muon(clamp(anchor["eta"] + rng.randint(-6, 6), (-240, 239)),
                          clamp(anchor["phi"] + rng.randint(-6, 6), (-200, 199)), rng.randint(0, 65535)))
    return {"track": tracks, "hadronic": clusters[:HADRONIC], "em": clusters[HADRONIC:], "muon": muons}


def small_content(rng, mode, vertex, mode_number):
    """A few objects around one spot, at most three candidates, the neutrals near the references.

    Forward events take their references from the neutrals, so they get two
    or three clusters, and the other modes one cluster and one or two primary
    tracks.
    """
    centre = (rng.randint(-150, 150), rng.randint(-110, 110))

    def near(spread):
        return centre[0] + rng.randint(-spread, spread), centre[1] + rng.randint(-spread, spread)

    track_count = rng.randint(1, min(3, TRACKS))
    tracks = [alternate_track(rng, mode, vertex, near(20), rng.randint(10, 200), index < 2)
              for index in range(track_count)]
    if mode_number == MODE_FORWARD:
        count = rng.randint(2, min(3, HADRONIC + EM))
        on_hadronic = max(count - EM, min(HADRONIC, count - 1))
    else:
        count = 1
        on_hadronic = 1 if mode_number == MODE_ENDCAP or rng.random() < 0.7 else 0
    clusters = [cluster(rng.randint(150, 1500), *near(25), rng.getrandbits(1)) for _ in range(count)]
    hadronic = clusters[:on_hadronic]
    em = [dict(thing, em_flag=0) for thing in clusters[on_hadronic:]]
    muons = [muon(tracks[0]["eta"] + 1, tracks[0]["phi"] - 1)] if rng.random() < 0.4 else []
    return {"track": tracks, "hadronic": hadronic, "em": em, "muon": muons}


def recipe_alternate_large_small(builder):
    """Large and small events alternated at one close every 63 cycles.

    Every per-event value differs between neighbours: the event ID, the mode,
    the bank (a swap is requested in every event), both vertex positions and
    their valid bits, the references, the candidate count and the flags.
    Forward events, which use the vertex only for NO_VERTEX, have no valid
    vertex, so their neighbours' vertices would clear that flag.
    """
    rng = builder.rng
    for variant, bank in enumerate(builder.banks):
        distinct_modes(bank, variant)
        alternate_logistic(bank, variant)
    modes = alternate_modes(builder.parameter("rounds", 4))
    identities = alternate_ids(builder.next_id, len(modes) // 2)
    previous_z0 = ()
    previous_valid = None
    previous_vertices = []
    for number, mode_number in enumerate(modes):
        bank = builder.banks[number % 2]
        mode = bank["modes"][mode_number]
        z0 = far_vertices(rng, previous_z0)
        plan = "large" if number % 2 == 0 else SMALL_PLANS[number // 2 % len(SMALL_PLANS)]
        if mode_number == MODE_FORWARD:
            valid = (0, 0)
        else:
            valid = rng.choice([bits for bits in VALID_BITS if bits != previous_valid])
        vertex = {"z0": z0, "valid": valid}
        if plan == "large" and mode_number == MODE_ENDCAP:
            content = large_content(rng, mode, vertex, 0.85, HADRONIC)
        elif plan == "large":
            content = large_content(rng, mode, vertex, 0.7, HADRONIC + EM)
        else:
            content = small_content(rng, mode, vertex, mode_number)
        content["vertex"] = [vertex]
        if plan == "capacity":
            # the extra vertex word repeats the neighbour's, and is discarded
            content["vertex"] += previous_vertices
        elif mode_number == MODE_FORWARD and number // 3 % 2 == 1:
            content["vertex"] = []
        if plan == "range":
            spoiled = dict(content["track"][0], reserved=reserved_bit(rng, "track"))
            content["track"].insert(rng.randint(0, len(content["track"])), spoiled)
        event = builder.new_event()
        event.event_id = identities[number]
        encode_event(rng, event, content, bank, mode_number)
        # A swap requested while the event arrives applies at its close, so
        # the next event takes the other bank.
        if number + 1 < len(modes):
            event.apb.append((ALTERNATE_SWAP_OFFSET, write(ADDRESS_CONTROL, CONTROL_ENABLE | CONTROL_SWAP)))
        builder.active_bank = (number + 1) % 2
        previous_z0, previous_valid, previous_vertices = z0, valid, [vertex]


# -----------------------------------------------------------------------------
# APB during traffic
# -----------------------------------------------------------------------------
def table_sample(rng, entries, count):
    fixed = {0, 1, entries - 1, entries // 4, entries // 2, 3 * entries // 4}
    return sorted(fixed | set(rng.sample(range(entries), count)))


def sweep_actions(rng, builder, full_tables=False):
    """Reads and writes of every register and table of both banks."""
    actions = []
    for bank_number in (0, 1):
        originals = dict(register_values(bank_number, builder.banks[bank_number]))
        for address in bank_register_addresses(bank_number):
            actions += [read(address), write(address, rng.getrandbits(32)), read(address),
                        write(address, originals[address]), read(address)]
        gains = range(GAIN_ENTRIES) if full_tables else table_sample(rng, GAIN_ENTRIES, 10)
        for entry in gains:
            address = gain_address(bank_number, entry)
            actions += [read(address), write(address, 200 + rng.getrandbits(7) | rng.getrandbits(22) << 10),
                        read(address), write(address, 0x3FF, rng.choice((0x1, 0x2, 0x5, 0xA, 0x0))), read(address)]
        logistics = range(LOGISTIC_ENTRIES) if full_tables else table_sample(rng, LOGISTIC_ENTRIES, 24)
        for entry in logistics:
            address = logistic_address(bank_number, entry)
            actions += [read(address), write(address, rng.getrandbits(32), rng.choice((0x1, 0x3, 0xF))),
                        read(address)]
            if entry % 16 == 0:
                actions += [write(address, 0xFF, rng.choice((0x0, 0x2, 0xE))), read(address)]
    for address in CONTROL_REGISTERS:
        actions.append(read(address))
    return actions


def map_edge_actions(rng):
    actions = []
    for address in UNMAPPED + MISALIGNED:
        actions += [read(address), write(address, rng.getrandbits(32), rng.getrandbits(4))]
    # read-only registers ignore writes without an error
    for address in (ADDRESS_STATUS, ADDRESS_EVENT_COUNT, ADDRESS_DROP_COUNT, ADDRESS_DISCARD_COUNT,
                    ADDRESS_CONFIG_ID):
        actions += [write(address, rng.getrandbits(32)), read(address)]
    # partial strobes on the control registers
    for strobes in (0x0, 0x2, 0x4, 0x8, 0xE, 0x1, 0xF):
        actions += [write(ADDRESS_IRQ_ENABLE, rng.getrandbits(32), strobes), read(ADDRESS_IRQ_ENABLE)]
    actions += [write(ADDRESS_IRQ_ENABLE, STICKY_ALL), write(ADDRESS_CONTROL, 0x2, 0xE),
                write(ADDRESS_CONTROL, 0x0, 0x2), read(ADDRESS_CONTROL), read(ADDRESS_STATUS)]
    return actions


def transfer_cycles(actions):
    """Cycles of back-to-back transfers, the setup cycle included."""
    total = 0
    for text in actions:
        kind, address = text.split()[:2]
        offset = int(address, 16) & 0x3FFF
        table = int(address, 16) >= 0x4000 and offset >= 0x400
        total += 4 if kind == "R" and table else 3
    return total


def recipe_apb_busy_banks(builder):
    rng = builder.rng
    distinct_modes(builder.banks[0], 0)
    distinct_modes(builder.banks[1], 1)
    counter = [0]

    def traffic(cycles, actions=(), gap=EVENT_INTERVAL, quiet=0):
        """Events that cover the given cycles, the actions on the first."""
        first = None
        for number in range(max(1, cycles // EVENT_INTERVAL + 1)):
            mode = counter[0] % 3
            counter[0] += 1
            event = add_mode_event(builder, content_for_mode(rng, mode, full=counter[0] % 4 == 0), mode,
                                   gap if number == 0 else EVENT_INTERVAL)
            if number == 0:
                first = event
                event.quiet = quiet
        offset = 5 if gap == EVENT_INTERVAL else -(gap - 10)
        first.apb += [(offset, text) for text in actions]

    # Bank 0 active and busy, bank 1 idle, every table entry of both banks
    traffic(300)
    actions = sweep_actions(rng, builder, full_tables=True) + map_edge_actions(rng)
    traffic(transfer_cycles(actions), actions)
    # Swap: bank 0 busy but no longer active, bank 1 active and busy
    actions = [write(ADDRESS_CONTROL, CONTROL_ENABLE | CONTROL_SWAP), read(ADDRESS_STATUS)]
    actions += sweep_actions(rng, builder)
    traffic(transfer_cycles(actions), actions)
    # Bank 0 idle again, bank 1 active and busy
    traffic(320)
    actions = sweep_actions(rng, builder) + map_edge_actions(rng)
    traffic(transfer_cycles(actions), actions)
    # Traffic stops: bank 1 active but not busy, bank 0 idle
    actions = sweep_actions(rng, builder)
    quiet_gap = transfer_cycles(actions) + 700
    traffic(0, actions, gap=quiet_gap, quiet=quiet_gap - 70)
    # A swap request and a sweep while the pending swap locks both banks
    actions = [write(ADDRESS_CONTROL, CONTROL_ENABLE | CONTROL_SWAP), read(ADDRESS_STATUS), read(ADDRESS_CONTROL)]
    actions += sweep_actions(rng, builder)
    quiet_gap = transfer_cycles(actions) + 400
    traffic(400, actions, gap=quiet_gap, quiet=quiet_gap - 70)
    builder.drain = 1500


def recipe_apb_retire_edge(builder):
    """Transfers completing on the edge of the last output word and one after."""
    rng = builder.rng
    distinct_modes(builder.banks[0], 0)
    distinct_modes(builder.banks[1], 1)
    latency = 296
    gap = 500
    # (setup offset from the close, transfer). A transfer is sampled one cycle
    # after its setup, where a write takes effect and a read, a table read of a
    # busy bank too, takes its data and PSLVERR, and completes one cycle later.
    probes = [
        (latency - 1, read(ADDRESS_STATUS)),
        (latency, read(ADDRESS_STATUS)),
        (latency - 1, read(ADDRESS_EVENT_COUNT)),
        (latency, read(ADDRESS_EVENT_COUNT)),
        (latency - 1, "table"),
        (latency, "table"),
        (latency - 1, "write"),
        (latency, "write"),
    ]
    active = 0
    for offset, probe in probes:
        mode = rng.randint(0, 2)
        event = add_mode_event(builder, content_for_mode(rng, mode, full=False), mode, gap)
        tagged = active
        if probe == "write":
            # the swap leaves the event's bank busy and no longer active
            event.apb.append((-30, write(ADDRESS_CONTROL, CONTROL_ENABLE | CONTROL_SWAP)))
            active ^= 1
            address = bank_register_addresses(tagged)[10]
            event.apb.append((offset, write(address, rng.getrandbits(14))))
            event.apb.append((offset + 5, read(address)))
        elif probe == "table":
            event.apb.append((offset, read(logistic_address(tagged, rng.randrange(LOGISTIC_ENTRIES)))))
        else:
            event.apb.append((offset, probe))
        event.apb.append((offset + 10, read(ADDRESS_STATUS)))
    builder.drain = 900


# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
def recipe_apb_first_cycle_after_reset(builder):
    rng = builder.rng
    distinct_modes(builder.banks[0], 0)
    distinct_modes(builder.banks[1], 1)
    bank_addresses = bank_register_addresses(1)
    # (setup cycle relative to the release edge R, transfer)
    firsts = [
        (1, write(bank_addresses[6], 0x2A)),
        (0, read(ADDRESS_STATUS)),
        (-6, write(ADDRESS_IRQ_ENABLE, 0x155)),
        (None, read(ADDRESS_EVENT_COUNT)),
        (1, read(logistic_address(1, 700))),
        (1, write(ADDRESS_CONTROL, CONTROL_SWAP)),
        (1, write(gain_address(0, 17), 0x123)),
        (-1, read(bank_addresses[20])),
    ]
    for round_number, (setup, first) in enumerate(firsts):
        for index in range(3):
            mode = (round_number + index) % 3
            add_mode_event(builder, content_for_mode(rng, mode, full=index == 0), mode)
        # The reset comes once the events before it have left the output.
        gap = 900
        event = builder.new_event(gap)
        event.quiet = gap - 60
        reset_at = -(gap - 360)
        length = 5 + round_number
        release = reset_at + length
        event.add_reset_state(reset_at, release)
        # setup None: the transfer starts before the first cycle in reset
        start = reset_at - 1 if setup is None else release + setup
        event.apb.append((start, first))
        follow = [read(int(first.split()[1], 16))] if first.startswith("W") else []
        follow += [read(ADDRESS_STATUS), read(ADDRESS_CONTROL)]
        for bank_number in (0, 1):
            values = register_values(bank_number, builder.banks[bank_number])
            follow += [write(address, data) for address, data in values]
        follow += [write(ADDRESS_IRQ_ENABLE, STICKY_ALL), write(ADDRESS_CONTROL, CONTROL_ENABLE)]
        event.apb += [(start + 1, text) for text in follow]
        assert start + transfer_cycles(follow) + 10 < -60
        mode = round_number % 3
        encode_event(rng, event, content_for_mode(rng, mode), builder.banks[0], mode)
    for index in range(3):
        add_mode_event(builder, content_for_mode(rng, index), index)


# -----------------------------------------------------------------------------
# Software register header
# -----------------------------------------------------------------------------
def header_scenario():
    """Builds and runs the header check program; returns its APB lines."""
    sizes = [f"-DEXPECTED_{name}={value}u" for name, value in SIZES.items()]
    return run_header_program(REPOSITORY / "dv" / "tests" / "regs_header.c", REPOSITORY / "sw", sizes)


def recipe_regs_header(builder):
    rng = builder.rng
    lines = header_scenario()
    gap = transfer_cycles(lines) + 400
    first = builder.new_event(gap)
    first.quiet = gap - 60
    first.apb += [(-(gap - 5), text) for text in lines]
    # The program leaves both banks programmed with its own values, bank 0
    # active and the block enabled. The events use zero link offsets.
    encode_event(rng, first, content_for_mode(rng, MODE_BARREL), builder.banks[0], MODE_BARREL)
    for index in range(builder.parameter("events", 9)):
        mode = index % 3
        event = add_mode_event(builder, content_for_mode(rng, mode), mode)
        if index == 4:
            event.apb.append((0, write(ADDRESS_CONTROL, CONTROL_ENABLE | CONTROL_SWAP)))


RECIPES = {
    "endcap_full": recipe_endcap_full,
    "endcap_empty": recipe_endcap_empty,
    "forward_full": recipe_forward_full,
    "forward_empty": recipe_forward_empty,
    "mode3_header_only": recipe_mode3_header_only,
    "mode_switch_all_orders": recipe_mode_switch_all_orders,
    "bank_swap_back_to_back": recipe_bank_swap_back_to_back,
    "bank_programming_idle": recipe_bank_programming_idle,
    "alternate_large_small": recipe_alternate_large_small,
    "apb_busy_banks": recipe_apb_busy_banks,
    "apb_retire_edge": recipe_apb_retire_edge,
    "apb_first_cycle_after_reset": recipe_apb_first_cycle_after_reset,
    "regs_header": recipe_regs_header,
}
