# =============================================================================
# recipes_coverage.py
# Directed tests for coverage gaps
# =============================================================================

from gen_cases import (ADDRESS_CONTROL, CONTROL_ENABLE, CONTROL_SWAP, EM, HADRONIC, KEPT_NEUTRALS, MODE_BARREL,
                       TRACKS, cluster, encode_event, primary_vertex, track)
from recipes_modes import ADDRESS_STATUS, gain_address, logistic_address, read, register_values, write

# -----------------------------------------------------------------------------
# Region and PUPPI limits
# -----------------------------------------------------------------------------
ETA_SPAN = (-240, 239)
PHI_SPAN = (-200, 199)
ETA_CORE = (-200, 199)
PHI_CORE = (-160, 159)
DELTA_MAX = 127
CONE_MAX = (1 << 14) - 1
BUCKET_EXPONENTS = range(5, 14)


def bucket(distance2):
    """Reciprocal bucket (exponent, mantissa) of a dR2, as the datasheet defines it."""
    d = max(distance2, 32)
    exponent = d.bit_length() - 1
    return exponent, (d >> (exponent - 5)) & 31


def bucket_deltas():
    """One (dEta, dPhi) per bucket that some pair of deltas within +-127 reaches."""
    chosen = {}
    for delta_eta in range(DELTA_MAX + 1):
        for delta_phi in range(delta_eta, DELTA_MAX + 1):
            distance2 = delta_eta * delta_eta + delta_phi * delta_phi
            key = bucket(distance2)
            if key[0] in BUCKET_EXPONENTS and key not in chosen:
                chosen[key] = (delta_eta, delta_phi)
    return [chosen[key] for key in sorted(chosen)]


def place_pair(rng, delta_eta, delta_phi):
    """A cluster in the core and a track at the given deltas inside the span."""
    while True:
        if rng.random() < 0.5:
            delta_eta, delta_phi = delta_phi, delta_eta
        cluster_eta = rng.randint(*ETA_CORE)
        cluster_phi = rng.randint(*PHI_CORE)
        track_eta = cluster_eta + rng.choice((-1, 1)) * delta_eta
        track_phi = cluster_phi + rng.choice((-1, 1)) * delta_phi
        if ETA_SPAN[0] <= track_eta <= ETA_SPAN[1] and PHI_SPAN[0] <= track_phi <= PHI_SPAN[1]:
            return (cluster_eta, cluster_phi), (track_eta, track_phi)


# -----------------------------------------------------------------------------
# PUPPI reciprocal buckets
# -----------------------------------------------------------------------------
def recipe_puppi_reciprocal_sweep(builder):
    """Neutral and reference pairs at a dR2 in every reachable reciprocal bucket."""
    rng = builder.rng
    mode = builder.banks[0]["modes"][MODE_BARREL]
    mode.update(cone=CONE_MAX, logistic_base=384, logistic_shift=3)
    builder.banks[1]["modes"][MODE_BARREL].update(cone=CONE_MAX, logistic_base=384, logistic_shift=3)

    # The cone edge: 127^2 + 15^2 lies inside the 14-bit cone, 127^2 + 16^2 outside
    pairs = bucket_deltas() + [(127, 15), (127, 16), (127, 127)]
    rng.shuffle(pairs)
    per_event = max(1, min(TRACKS, HADRONIC + EM - 5, KEPT_NEUTRALS))
    for first in range(0, len(pairs), per_event):
        z0 = rng.randint(-100, 100)
        content = {"vertex": primary_vertex(z0), "track": [], "hadronic": [], "em": [], "muon": []}
        for delta_eta, delta_phi in pairs[first:first + per_event]:
            (cluster_eta, cluster_phi), (track_eta, track_phi) = place_pair(rng, delta_eta, delta_phi)
            link = "hadronic" if len(content["hadronic"]) < HADRONIC else "em"
            content[link].append(cluster(rng.randint(20000, 40000), cluster_eta, cluster_phi))
            content["track"].append(track(rng.randint(20, 120), track_eta, track_phi, z0))
        builder.add(content)


# -----------------------------------------------------------------------------
# Neutrals of weight zero
# -----------------------------------------------------------------------------
def recipe_neutral_weight_zero(builder):
    """WEIGHTED_PT_MIN of zero, so neutrals with weight and key zero are emitted."""
    rng = builder.rng
    for bank in builder.banks:
        bank["modes"][MODE_BARREL].update(weighted_pt_min=0, cone=900)
    for variant in range(builder.parameter("events", 8)):
        kind = variant % 4
        z0 = rng.randint(-100, 100)
        content = {"vertex": primary_vertex(z0), "track": [], "hadronic": [], "em": [], "muon": []}
        if kind == 0:
            # neutrals without any reference, sum zero
            content["hadronic"] = [cluster(rng.randint(20, 3000), -180 + 45 * index, rng.randint(-150, 150))
                                   for index in range(9)]
        elif kind == 1:
            # isolated neutrals next to charged candidates far away
            content["hadronic"] = [cluster(rng.randint(20, 500), -180 + 60 * index, -150) for index in range(7)]
            content["em"] = [cluster(rng.randint(20, 500), -180 + 60 * index, 150) for index in range(7)]
            content["track"] = [track(rng.randint(5, 60), -190 + 40 * index, 0, z0) for index in range(10)]
        elif kind == 2:
            # small sums whose log2 lies below LOGISTIC_BASE, so the index is zero
            for index in range(8):
                eta, phi = -175 + 50 * index, rng.randint(-100, 100)
                content["hadronic"].append(cluster(rng.randint(100, 2000), eta, phi))
                content["track"].append(track(rng.randint(2, 6), eta + 29, phi, z0))
        else:
            # more than 32 candidates, so zero keys fall off the end
            for index in range(TRACKS):
                content["track"].append(track(rng.randint(1, 40), -200 + 13 * index, -120 + 8 * (index % 5), z0))
            for index in range(HADRONIC):
                content["hadronic"].append(cluster(rng.randint(10, 80), -190 + 20 * index, 100 + (index % 3) * 20))
        builder.add(content)


# -----------------------------------------------------------------------------
# Both banks busy
# -----------------------------------------------------------------------------
def recipe_both_banks_busy(builder):
    """Swaps between back-to-back events, with STATUS and bank accesses while both banks hold events."""
    rng = builder.rng
    rounds = builder.parameter("rounds", 3)
    for round_number in range(rounds):
        left = builder.active_bank
        for index in range(8):
            z0 = rng.randint(-100, 100)
            content = {"vertex": primary_vertex(z0),
                       "track": [track(rng.randint(10, 400), rng.randint(-190, 190), rng.randint(-150, 150), z0)
                                 for _ in range(rng.randint(0, 12))],
                       "hadronic": [cluster(rng.randint(10, 900), rng.randint(-190, 190), rng.randint(-150, 150))
                                    for _ in range(rng.randint(0, 8))],
                       "em": [], "muon": []}
            event = builder.new_event()
            encode_event(rng, event, content, builder.banks[builder.active_bank], MODE_BARREL)
            if index == 2:
                # applies at this event's close, the next event is the first of the other bank
                event.apb.append((-30, write(ADDRESS_CONTROL, CONTROL_ENABLE | CONTROL_SWAP)))
                builder.active_bank ^= 1
            if index in (3, 4, 5, 6, 7):
                for offset in (5, 30):
                    event.apb.append((offset, read(ADDRESS_STATUS)))
            if index == 4:
                # the bank left by the swap still holds events: table reads and writes are refused
                event.apb.append((10, read(gain_address(left, rng.randrange(64)))))
                event.apb.append((12, read(logistic_address(left, rng.randrange(1024)))))
                address, data = register_values(left, builder.banks[left])[rng.randrange(7, 16)]
                event.apb.append((14, write(address, data)))
                event.apb.append((16, read(address)))
        if round_number == rounds - 1:
            for offset in range(40, 400, 20):
                builder.events[-1].apb.append((offset, read(ADDRESS_STATUS)))
    builder.drain = 1200


RECIPES = {
    "puppi_reciprocal_sweep": recipe_puppi_reciprocal_sweep,
    "neutral_weight_zero": recipe_neutral_weight_zero,
    "both_banks_busy": recipe_both_banks_busy,
}
