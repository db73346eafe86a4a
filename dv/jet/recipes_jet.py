# =============================================================================
# recipes_jet.py
# Scenario builders of the jet engine algorithm tests
# =============================================================================

import math

from gen_jet_cases import (CANDIDATE_PT_MIN, CAPACITY, COMMIT, CONE_R2, CONTROL, CORRELATOR_CANDIDATE_TRUNC, ENABLE,
                           EVENT_INTERVAL, HT_ETA_MAX, HT_JET_PT_MIN, LAST_EVENT, LAST_HT, LAST_MET, LATENCY, PHI_STEPS,
                           PT_MAX, REGION_ENABLE, SEED_EXAMINE, SEED_PT_MIN, STATUS_REGISTERS, TRANSFER, TYPE_MASK,
                           Skip, candidate, wrap_phi)

TYPE_WEIGHTS = (40, 8, 3, 20, 29)


# -----------------------------------------------------------------------------
# Candidate content
# -----------------------------------------------------------------------------
def empty_regions(s):
    return [[] for _ in range(s.regions)]


def silent_regions(s):
    return [None] * s.regions


def random_kind(rng):
    return rng.choices(range(5), weights=TYPE_WEIGHTS)[0]


def pileup_pt(rng):
    if rng.random() < 0.02:
        return rng.randint(400, 4000)
    return min(PT_MAX, 1 + int(rng.expovariate(1 / 14)))


class Layout:
    """Candidates of one event by region, in global coordinates, sorted per region on output."""

    def __init__(self, s, limit=None):
        self.s = s
        self.limit = s.kept if limit is None else limit
        self.lists = [[] for _ in range(s.regions)]

    def reaches(self, region, eta_g, phi_g):
        return self.s.local(region, eta_g, phi_g) is not None

    def room(self, region):
        return len(self.lists[region]) < self.limit

    def add(self, region, pt, eta_g, phi_g, kind=None):
        rng = self.s.rng
        position = self.s.local(region, eta_g, phi_g)
        if position is None:
            raise ValueError("region %d does not reach eta %d phi %d" % (region, eta_g, phi_g))
        kind = random_kind(rng) if kind is None else kind
        self.lists[region].append((pt, candidate(pt, position[0], position[1], kind, rng)))
        return region

    def add_any(self, pt, eta_g, phi_g, kind=None):
        """Adds to a random one of the emptiest regions that reach the position."""
        choices = [region for region in range(self.s.regions)
                   if self.room(region) and self.reaches(region, eta_g, phi_g)]
        if not choices:
            raise ValueError("no region with room reaches eta %d phi %d" % (eta_g, phi_g))
        fewest = min(len(self.lists[region]) for region in choices)
        choices = [region for region in choices if len(self.lists[region]) <= fewest + 1]
        return self.add(self.s.rng.choice(choices), pt, eta_g, phi_g, kind)

    def add_local(self, region, pt, eta, phi, kind=None, reserved=0):
        rng = self.s.rng
        kind = random_kind(rng) if kind is None else kind
        self.lists[region].append((pt, candidate(pt, eta, phi, kind, rng, reserved)))

    def count(self):
        return sum(len(entries) for entries in self.lists)

    def words(self):
        """Candidate words per region, by pT descending, equal pT in the order added."""
        return [[word for _, word in sorted(entries, key=lambda entry: -entry[0])] for entries in self.lists]


def spread(rng, centre, width, low=-2048, high=2047):
    return max(low, min(high, centre + int(round(rng.gauss(0, width)))))


def jet_axes(s, count):
    rng = s.rng
    return [(rng.randint(-800, 800), rng.randrange(PHI_STEPS), rng.randint(80, 2400)) for _ in range(count)]


def physics_event(s, jets=None, pileup=None, limit=CAPACITY):
    """Hard-scatter jets plus pile-up, framed per owning region with the correlator's sort and truncation.

    Returns (words per region, header flags per region).
    """
    rng = s.rng
    jets = rng.randint(0, 6) if jets is None else jets
    pileup = rng.randint(0, 12 * s.regions) if pileup is None else pileup
    entries = [[] for _ in range(s.regions)]

    def add(pt, eta_g, phi_g):
        region = s.owner(eta_g, phi_g)
        position = s.local(region, eta_g, phi_g)
        if position is None:
            return
        entries[region].append((pt, candidate(pt, position[0], position[1], random_kind(rng), rng)))

    for eta_axis, phi_axis, total in jet_axes(s, jets):
        constituents = rng.randint(2, 14)
        shares = sorted((rng.random() ** 2 for _ in range(constituents)), reverse=True)
        scale = total / sum(shares)
        for share in shares:
            pt = max(1, min(PT_MAX, int(share * scale)))
            add(pt, spread(rng, eta_axis, 25, -920, 920), (phi_axis + int(round(rng.gauss(0, 25)))) % PHI_STEPS)
    for _ in range(pileup):
        add(pileup_pt(rng), rng.randint(-920, 920), rng.randrange(PHI_STEPS))

    words = []
    flags = {}
    for region, region_entries in enumerate(entries):
        region_entries.sort(key=lambda entry: -entry[0])
        if len(region_entries) > limit:
            flags[region] = s.header_flags() | 1 << CORRELATOR_CANDIDATE_TRUNC
            del region_entries[limit:]
        words.append([word for _, word in region_entries])
    return words, flags


def full_region(s, rng=None, low=1, high=3000):
    """CAPACITY candidates in one region's reach, sorted by pT."""
    rng = rng or s.rng
    pts = sorted((rng.randint(low, high) for _ in range(CAPACITY)), reverse=True)
    return [candidate(pt, rng.randint(-500, 500), rng.randint(-500, 500), random_kind(rng), rng) for pt in pts]


def occupancy_event(s, kind):
    """Words and flags of one event of a named occupancy."""
    rng = s.rng
    if kind == "empty":
        return empty_regions(s), {}
    if kind == "light":
        return physics_event(s, jets=rng.randint(0, 2), pileup=rng.randint(0, s.regions))
    if kind == "medium":
        return physics_event(s, jets=rng.randint(1, 4), pileup=rng.randint(2 * s.regions, 8 * s.regions))
    if kind == "full":
        flags = {region: s.header_flags() | 1 << CORRELATOR_CANDIDATE_TRUNC for region in range(s.regions)}
        return [full_region(s) for _ in range(s.regions)], flags
    if kind == "one":
        words = empty_regions(s)
        words[rng.randrange(s.regions)] = full_region(s)
        return words, {}
    return physics_event(s)


def status_reads(s, close, offsets=(5, 40, LATENCY + 1)):
    """Register reads around an event, avoiding other transfers."""
    for offset, address in zip(offsets, s.rng.sample(STATUS_REGISTERS, len(offsets))):
        s.read_free(close + offset, address)


def stage(s, cycle, fields, commit=True):
    """Staging writes from cycle on, one transfer apart, then a COMMIT."""
    for address, value in fields.items():
        cycle = s.write_free(cycle, address, value) + TRANSFER
    if commit:
        cycle = s.write_free(cycle, CONTROL, ENABLE | COMMIT) + TRANSFER
    return cycle


def apply_config(s, fields, words=None):
    """Staging writes and a COMMIT after the last close, applied at the accept of one more event.

    That event, empty unless words are given, still uses the old copy, and
    every event after it the new one.
    """
    base = s.last_close if s.last_close is not None else s.apb_cursor
    commit_cycle = stage(s, base + 6, fields) - TRANSFER
    s.event(empty_regions(s) if words is None else words, gap=max(EVENT_INTERVAL, commit_cycle + 1 - base))
    if REGION_ENABLE in fields:
        s.enabled = {region for region in range(s.regions) if fields[REGION_ENABLE] >> region & 1}


def split_total(rng, total, count):
    """count positive values that add up to total."""
    cuts = sorted(rng.sample(range(1, total), count - 1))
    return [high - low for low, high in zip([0] + cuts, cuts + [total])]


def central(s):
    """At small sizes, sites where both eta bands reach, so that enough regions can take their candidates."""
    return {} if s.regions * s.kept >= 60 else {"eta_low": -80, "eta_high": 80}


def isolated_sites(s, count, spacing=300, eta_low=-880, eta_high=880):
    """count global positions at least spacing apart in eta or phi."""
    rng = s.rng
    sites = []
    attempts = 0
    while len(sites) < count:
        attempts += 1
        if attempts > 20000:
            raise ValueError("cannot place %d isolated sites" % count)
        eta = rng.randint(eta_low, eta_high)
        phi = rng.randrange(PHI_STEPS)
        if all(abs(eta - other_eta) >= spacing or abs(wrap_phi(phi - other_phi)) >= spacing
               for other_eta, other_phi in sites):
            sites.append((eta, phi))
    return sites


# -----------------------------------------------------------------------------
# Occupancy and rate
# -----------------------------------------------------------------------------
def recipe_back_to_back_mixed(s):
    """Back-to-back events whose occupancy changes from event to event."""
    rng = s.rng
    s.configure()
    kinds = ("empty", "light", "medium", "full", "one", "random")
    for index in range(s.parameter("events", 30)):
        kind = kinds[index % len(kinds)] if index < 12 else rng.choice(kinds)
        words, flags = occupancy_event(s, kind)
        gap = EVENT_INTERVAL if index % 5 else EVENT_INTERVAL + rng.randint(1, 30)
        _, close = s.event(words, flags=flags, gap=gap, burst=index % 3 == 0)
        if index % 4 == 1:
            status_reads(s, close, (10, 30, 50))


def recipe_empty_events(s):
    """Empty frames, and events whose candidates are all cut or all below the seed threshold."""
    rng = s.rng
    s.configure()
    for _ in range(s.parameter("all_empty", 4)):
        s.event(empty_regions(s))
    # every candidate below SEED_PT_MIN: MET and the scalar sum without jets
    words = empty_regions(s)
    for region in rng.sample(range(s.regions), min(5, s.regions)):
        words[region] = [candidate(pt, rng.randint(-300, 300), rng.randint(-70, 70), rng=rng)
                         for pt in sorted((rng.randint(1, 19) for _ in range(rng.randint(1, 6))), reverse=True)]
    s.event(words)
    # every candidate fails TYPE_MASK
    apply_config(s, {TYPE_MASK: 0x01})
    words = empty_regions(s)
    for region in range(s.regions):
        words[region] = [candidate(pt, rng.randint(-300, 300), rng.randint(-70, 70), rng.randint(1, 4), rng)
                         for pt in sorted((rng.randint(20, 900) for _ in range(rng.randint(0, 10))), reverse=True)]
    s.event(words)
    # every candidate below CANDIDATE_PT_MIN
    apply_config(s, {TYPE_MASK: 0x1F, CANDIDATE_PT_MIN: 1000})
    words = empty_regions(s)
    for region in range(s.regions):
        words[region] = [candidate(pt, rng.randint(-300, 300), rng.randint(-70, 70), rng=rng)
                         for pt in sorted((rng.randint(1, 999) for _ in range(rng.randint(0, 12))), reverse=True)]
    s.event(words)
    apply_config(s, {CANDIDATE_PT_MIN: 0})
    for _ in range(s.parameter("mixed", 8)):
        words = empty_regions(s)
        for region in range(s.regions):
            if rng.random() < 0.15:
                words[region] = [candidate(rng.randint(1, 60), rng.randint(-400, 400), rng.randint(-70, 70),
                                           rng=rng)]
        s.event(words)


def recipe_full_kept(s):
    """Full correlator frames on every region, so that REGIONS x KEPT candidates are kept."""
    rng = s.rng
    s.configure()
    for index in range(s.parameter("events", 10)):
        words, flags = occupancy_event(s, "full")
        if index % 3 == 1:
            # high pT everywhere: many seeds, saturated sums likely
            words = [full_region(s, low=200, high=PT_MAX) for _ in range(s.regions)]
        elif index % 3 == 2:
            # every candidate in the cone of a few sites
            sites = isolated_sites(s, rng.randint(1, 4))
            words = []
            for region in range(s.regions):
                entries = []
                for _ in range(CAPACITY):
                    eta, phi = rng.choice(sites)
                    position = s.local(region, spread(rng, eta, 20), (phi + rng.randint(-40, 40)) % PHI_STEPS)
                    if position is None:
                        position = (rng.randint(-400, 400), rng.randint(-400, 400))
                    pt = rng.randint(20, 800)
                    entries.append((pt, candidate(pt, position[0], position[1], random_kind(rng), rng)))
                entries.sort(key=lambda entry: -entry[0])
                words.append([word for _, word in entries])
        _, close = s.event(words, flags=flags, burst=index % 2 == 0)
        status_reads(s, close, (8, 30, LATENCY + 2))
    # the first KEPT passing candidates are kept when earlier ones fail the cuts
    apply_config(s, {TYPE_MASK: 0x19, CANDIDATE_PT_MIN: 300})
    for _ in range(s.parameter("cut_events", 4)):
        words, flags = occupancy_event(s, "full")
        s.event(words, flags=flags)


def recipe_one_region(s):
    """One region alone holds every candidate, then one region alone is enabled."""
    rng = s.rng
    s.configure()
    order = list(range(s.regions))
    rng.shuffle(order)
    order = [0, s.regions - 1] + order
    for region in order[:s.parameter("events", 8)]:
        words = empty_regions(s)
        words[region] = full_region(s, low=10, high=rng.choice((300, 3000, PT_MAX)))
        s.event(words)
    for index, region in enumerate(order[:s.parameter("alone_events", 6)]):
        # the others send nothing, or frames that a disabled region does not use
        apply_config(s, {REGION_ENABLE: 1 << region}, [full_region(s) for _ in range(s.regions)])
        for repeat in range(2):
            if (index + repeat) % 2 == 0:
                words = silent_regions(s)
            else:
                words = [full_region(s) for _ in range(s.regions)]
            words[region] = full_region(s, low=5, high=2000)
            s.event(words, closing={region})
        apply_config(s, {REGION_ENABLE: s.all_regions}, words)
    s.event(physics_event(s)[0])


# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------
def recipe_phi_wrap(s):
    """Candidates at phi 0 and 1439, across the wrap and across region edges."""
    rng = s.rng
    s.need(s.regions >= 4 and s.regions % 2 == 0 and s.kept >= 2,
           "needs an even REGIONS of at least four, two kept candidates each, so both eta bands cover every phi")
    s.need(s.regions > 8 or s.kept >= 4,
           "needs four kept candidates a region at eight regions or fewer, where two regions of an eta band take "
           "the seven candidates of a jet on the phi wrap")
    s.configure()
    width = s.sector_width
    for index in range(s.parameter("events", 12)):
        layout = Layout(s)
        kind = index % 4
        if kind == 0:
            # a jet on the wrap, its members on both sides and in both edge regions
            eta = rng.randint(-600, 600)
            base = rng.randint(200, 900)
            for offset, pt in ((0, base), (-1, base - 1), (1, base - 2), (-40, base // 3), (45, base // 4),
                               (-90, base // 5), (91, base // 6)):
                layout.add_any(max(1, pt), eta + rng.randint(-5, 5), offset % PHI_STEPS)
        elif kind == 1:
            # every sector edge, a candidate on each side, in the two neighbouring regions
            for sector in range(s.sectors):
                edge = sector * width % PHI_STEPS
                eta = rng.randint(-700, 700)
                pt = rng.randint(30, 600)
                layout.add_any(pt, eta, edge)
                layout.add_any(max(1, pt - rng.randint(0, 3)), eta + rng.randint(-3, 3), (edge - 1) % PHI_STEPS)
        elif kind == 2:
            # MET along the quadrant edges and the wrap
            phi = rng.choice((0, 1439, 1, 720, 719, 721, 360, 1080, 359, 1081))
            layout.add_any(rng.randint(100, 5000), rng.randint(-300, 300), phi)
        else:
            # seeds at 1439 and 0 whose cones reach across the wrap
            for phi, eta in ((1439, -300), (0, 300), (1400, 0), (40, 0)):
                pt = rng.randint(200, 900)
                layout.add_any(pt, eta, phi)
                for _ in range(3):
                    layout.add_any(rng.randint(1, 150), eta + rng.randint(-40, 40),
                                   (phi + rng.randint(-60, 60)) % PHI_STEPS)
        s.event(layout.words())
    # regions whose local phi wraps: PHI_OFFSET 0 and 1439
    last = s.regions - 1
    apply_config(s, s.set_offsets({0: (0, 0), last: (0, 1439)}))
    for index in range(s.parameter("offset_events", 6)):
        layout = Layout(s)
        for region in (0, last):
            for phi in (-511, -1, 0, 1, 511, rng.randint(-511, 511))[:s.kept]:
                layout.add_local(region, rng.randint(20, 400), rng.randint(-100, 100), phi)
        s.event(layout.words())


def cone_pairs(value):
    """Offsets (d_eta, d_phi) of squared distance value, both below 128 in magnitude."""
    pairs = []
    for d_eta in range(0, 128):
        rest = value - d_eta * d_eta
        if rest < 0:
            break
        d_phi = math.isqrt(rest)
        if d_phi * d_phi == rest and d_phi < 128:
            pairs.append((d_eta, d_phi))
    return pairs


def edge_offsets(rng, cone_r2):
    """One offset just inside the cone (largest sum below CONE_R2) and one just outside (smallest sum at or above)."""
    inside = outside = None
    value = cone_r2 - 1
    while value >= 0 and inside is None:
        pairs = cone_pairs(value)
        inside = rng.choice(pairs) if pairs else None
        value -= 1
    value = cone_r2
    while value <= 2 * 127 * 127 and outside is None:
        pairs = cone_pairs(value)
        outside = rng.choice(pairs) if pairs else None
        value += 1

    def signed(pair):
        d_eta, d_phi = pair
        if rng.random() < 0.5:
            d_eta, d_phi = d_phi, d_eta
        return d_eta * rng.choice((1, -1)), d_phi * rng.choice((1, -1))

    return signed(inside), (signed(outside) if outside else (128, 0))


def far_regions(s, spacing=320):
    """Regions whose centres are at least spacing apart, so cones around them do not meet."""
    chosen = []
    for region in range(s.regions):
        eta, phi = s.eta_offsets[region], s.phi_offsets[region]
        if all(abs(eta - s.eta_offsets[other]) >= spacing or abs(wrap_phi(phi - s.phi_offsets[other])) >= spacing
               for other in chosen):
            chosen.append(region)
    return chosen


def recipe_cone_edge(s):
    """Candidates at dR^2 = CONE_R2 - 1 and CONE_R2 from a seed, and at |d| of 127 and 128."""
    rng = s.rng
    values = [int(value) for value in s.case.get("cone_r2", "8403 1 2 5 26 2500 8450 16128 16129").split()]
    s.configure({CONE_R2: values[0]})
    sites = far_regions(s)
    for value_index, cone_r2 in enumerate(values):
        if value_index:
            apply_config(s, {CONE_R2: cone_r2})
        for _ in range(s.parameter("events_per_value", 3)):
            layout = Layout(s)
            for site_index, region in enumerate(rng.sample(sites, min(4, len(sites)))):
                inside, outside = edge_offsets(rng, cone_r2)
                eta = rng.randint(-20, 20)
                phi = rng.randint(-20, 20)
                seed_pt = 900 - 10 * site_index
                layout.add_local(region, seed_pt, eta, phi)
                # at or above SEED_PT_MIN, so a probe outside the cone makes a jet of its own
                if s.kept > 1:
                    layout.add_local(region, seed_pt - 300, eta + inside[0], phi + inside[1])
                if s.kept > 2:
                    layout.add_local(region, seed_pt - 400, eta + outside[0], phi + outside[1])
                # below SEED_PT_MIN, so it only changes constituents
                if s.kept > 3:
                    probe = rng.choice(((127, 0), (128, 0), (0, 127), (0, -128), (-127, 0), (-128, 0), (127, 127)))
                    layout.add_local(region, rng.randint(1, 19), eta + probe[0], phi + probe[1])
            s.event(layout.words())
    # eta_g 2047 against -2048 is a difference of 4095, not 1
    last = s.regions - 1
    apply_config(s, s.set_offsets({0: (1600, 100), last: (-1600, 100)}))
    for phi in (0, 5, -7):
        layout = Layout(s)
        layout.add_local(0, 800, 447, phi)
        layout.add_local(last, 700, -448, phi)
        if s.kept > 1:
            layout.add_local(last, 10, -447, phi + 1)
        s.event(layout.words())


def recipe_equal_pt(s):
    """Equal pT across regions and within one region, for examination order and jet order."""
    rng = s.rng
    s.configure()
    sites = far_regions(s)
    for index in range(s.parameter("events", 12)):
        layout = Layout(s)
        kind = index % 4
        pt = rng.randint(30, 900)
        if kind == 0:
            # equal pT seeds far apart: jets of equal pT leave in seed order
            for region in rng.sample(sites, min(len(sites), rng.randint(2, 5))):
                layout.add_local(region, pt, rng.randint(-200, 200), rng.randint(-60, 60))
        elif kind == 1:
            # equal pT in neighbouring regions at one spot: the lower region seeds
            eta, phi = rng.randint(-80, 80), rng.randrange(PHI_STEPS)
            reach = [region for region in range(s.regions) if layout.reaches(region, eta, phi)]
            for region in rng.sample(reach, min(len(reach), 4)):
                position = eta + rng.randint(-10, 10), (phi + rng.randint(-10, 10)) % PHI_STEPS
                if not layout.reaches(region, *position):
                    # the spot lies at the edge of this region's reach
                    position = eta, phi
                layout.add(region, pt, *position)
        elif kind == 2:
            # equal pT within one region: position order
            region = rng.randrange(s.regions)
            for _ in range(min(s.kept, 5)):
                layout.add_local(region, pt, rng.randint(-300, 300), rng.randint(-300, 300))
        else:
            # two jets whose summed pT is equal, made of different constituents
            first, second = rng.sample(sites, 2) if len(sites) > 1 else (0, 1 % s.regions)
            layout.add_local(first, 500, 0, 0)
            layout.add_local(first, 100, 10, 10)
            layout.add_local(second, 400, 0, 0)
            layout.add_local(second, 200, -10, 5)
            layout.add_local(second, 0, -12, 5)
        s.event(layout.words())


# -----------------------------------------------------------------------------
# Seeding
# -----------------------------------------------------------------------------
def in_flight_event(s, pattern):
    """Candidates in strictly falling pT whose seeds depend on the candidates just ahead of them.

    pattern is a list of distances k: the candidate k places after a fresh
    seed lies in that seed's cone. Fillers between them lie in the cone of
    an older seed, so they make no seed of their own. A chained candidate
    lies in the cone of a follower only, which is no seed, so it is one.
    """
    rng = s.rng
    layout = Layout(s)
    sites = isolated_sites(s, len(pattern) + 1, spacing=300, **dict({"eta_high": 700}, **central(s)))
    anchor = sites[-1]
    sequence = [("seed", anchor)]
    for site, distance in zip(sites, pattern):
        sequence.append(("seed", site))
        sequence += [("filler", anchor)] * (distance - 1)
        sequence.append(("follower", site))
        if rng.random() < 0.5:
            sequence.append(("chained", site))
    pt = 2000
    for kind, (eta, phi) in sequence:
        pt -= rng.randint(1, 15)
        if kind == "seed":
            layout.add_any(pt, eta, phi)
        elif kind == "filler":
            layout.add_any(pt, eta + rng.randint(-30, 30), (phi + rng.randint(-30, 30)) % PHI_STEPS)
        elif kind == "follower":
            layout.add_any(pt, eta, (phi + 70) % PHI_STEPS)
        else:
            layout.add_any(pt, eta, (phi + 150) % PHI_STEPS)
    return layout


def recipe_in_flight_seed(s):
    """A candidate in flight covered by a seed one to six places ahead of it."""
    rng = s.rng
    s.need(s.regions >= 4 and s.regions * s.kept >= 24,
           "needs four regions and 24 kept candidates, REGIONS x KEPT is %d" % (s.regions * s.kept))
    s.configure()
    capacity = s.regions * s.kept
    for index in range(s.parameter("events", 16)):
        pattern = [1 + (index + step) % 6 for step in range(rng.randint(1, 4 if capacity >= 60 else 2))]
        # a site takes at most its distance plus three candidates
        while len(pattern) > 1 and 1 + sum(distance + 3 for distance in pattern) > capacity:
            pattern.pop()
        pattern = [min(distance, capacity - 4) for distance in pattern]
        layout = in_flight_event(s, pattern)
        s.event(layout.words(), burst=index % 2 == 0)


def recipe_seed_eleventh(s):
    """Ten seeds, then an eleventh qualifying candidate that makes no seed."""
    s.need(s.regions * s.kept >= 24 and s.kept >= 2,
           "needs 24 kept candidates, two a region, REGIONS x KEPT is %d" % (s.regions * s.kept))
    s.configure()
    for index in range(s.parameter("events", 10)):
        count = (10, 11, 12, 14, 11)[index % 5]
        # At small sizes some phi are reached by few regions, which can fill
        # up, and then the sites are drawn again
        for _ in range(50):
            try:
                layout = eleventh_layout(s, index, count)
                break
            except ValueError:
                pass
        else:
            raise ValueError("the sites of event %d do not fit in 50 draws" % index)
        s.event(layout.words())


def eleventh_layout(s, index, count):
    rng = s.rng
    layout = Layout(s)
    sites = isolated_sites(s, count, spacing=100, **central(s))
    pts = sorted((rng.randint(20, 1500) for _ in sites), reverse=True)
    if index % 5 == 4:
        # the tenth and eleventh have equal pT: the region order decides
        pts[10] = pts[9]
    for (eta, phi), pt in zip(sites, pts):
        layout.add_any(pt, eta, phi)
        # members of every site, including the sites that make no seed
        if layout.count() + 2 <= s.regions * s.kept and rng.random() < 0.5:
            layout.add_any(rng.randint(1, 19), eta + rng.randint(-10, 10), phi)
    return layout


def limit_event(s, clusters, total, low_from=None, pt_min=20, at_49=None):
    """total kept candidates in a few tight clusters, all at least pt_min up to rank low_from.

    at_49 sets the pT of the 49th candidate of the examination order. When
    every kept slot is needed, the clusters may not fit the regions that
    reach them, so other sites are drawn a few times.
    """
    for _ in range(20):
        try:
            return limit_layout(s, clusters, total, low_from, pt_min, at_49)
        except ValueError:
            continue
    raise Skip("%d candidates in %d clusters do not fit REGIONS %d KEPT %d" % (total, clusters, s.regions, s.kept))


def limit_layout(s, clusters, total, low_from, pt_min, at_49):
    rng = s.rng
    layout = Layout(s)
    # on a grid in the eta band that both halves of the detector reach, so
    # that the clusters find enough regions with room
    shift = rng.randrange(PHI_STEPS)
    grid = [(eta, (shift + 160 * column) % PHI_STEPS) for eta in (-60, 60) for column in range(9)]
    sites = [(eta + rng.randint(-5, 5), (phi + rng.randint(-5, 5)) % PHI_STEPS)
             for eta, phi in rng.sample(grid, clusters)]
    pts = sorted(rng.sample(range(pt_min + 1, pt_min + 1500), total), reverse=True)
    if low_from is not None:
        for rank in range(low_from, total):
            pts[rank] = rng.randint(1, pt_min - 1)
        pts.sort(reverse=True)
    if at_49 is not None:
        for rank in range(SEED_EXAMINE, total):
            pts[rank] = at_49 if rank == SEED_EXAMINE else rng.randint(1, at_49)
        pts.sort(reverse=True)
    # each cluster's seed is its highest candidate, at the centre
    for rank, pt in enumerate(pts):
        eta, phi = sites[rank % clusters]
        if rank < clusters:
            layout.add_any(pt, eta, phi)
        else:
            layout.add_any(pt, eta + rng.randint(-20, 20), (phi + rng.randint(-20, 20)) % PHI_STEPS)
    return layout


def recipe_seed_limit(s):
    """SEED_LIMIT: 48 examined, fewer than 10 seeds, and a qualifying 49th candidate."""
    capacity = s.regions * s.kept
    s.need(capacity > SEED_EXAMINE,
           "SEED_LIMIT needs %d kept candidates, REGIONS x KEPT is %d" % (SEED_EXAMINE + 1, capacity))
    s.configure()
    total = min(60, max(SEED_EXAMINE + 1, capacity * 7 // 8))
    variants = [
        (5, total, None),               # flagged
        (7, SEED_EXAMINE + 1, None),    # flagged, exactly 49 kept
        (5, SEED_EXAMINE, None),        # 48 kept, no 49th: no flag
        (6, total, SEED_EXAMINE),       # 49th below SEED_PT_MIN: no flag
        (9, total, None),               # nine seeds: flagged
        (10, total, None),              # ten seeds within the first 48: no flag
        (3, total, SEED_EXAMINE - 1),   # examination stops at the 48th: no flag
    ]
    for index in range(s.parameter("events", 14)):
        clusters, count, low_from = variants[index % len(variants)]
        s.event(limit_event(s, clusters, count, low_from).words())
    # the 49th candidate exactly at SEED_PT_MIN, then one below it
    apply_config(s, {SEED_PT_MIN: 300})
    for at_49 in (300, 299):
        s.event(limit_event(s, 4, total, pt_min=300, at_49=at_49).words())


# -----------------------------------------------------------------------------
# Sums and saturation
# -----------------------------------------------------------------------------
def recipe_saturation(s):
    """Saturated jet pT, scalar sum, HT, and clamped MET and MHT, and the values just below."""
    rng = s.rng
    s.configure()
    sites = far_regions(s)
    slots = s.regions * s.kept
    for index in range(s.parameter("events", 12)):
        layout = Layout(s)
        kind = index % 6
        if kind == 0:
            # one jet of exactly 65,535 and one of 65,536
            for region, total in ((sites[0], 65535), (sites[-1], 65536)):
                parts = min(s.kept, 2)
                if total > PT_MAX and parts < 2:
                    continue
                for position, pt in enumerate(split_total(rng, total, parts)):
                    layout.add_local(region, pt, position * 3, position * 3)
        elif kind == 1:
            # every kept candidate at 65,535 near one phi: MET and MHT components clamp
            phi = rng.choice((0, 360, 720, 1080, rng.randrange(PHI_STEPS)))
            eta = rng.randint(-60, 60)
            for region in range(s.regions):
                if layout.reaches(region, eta, phi):
                    for _ in range(s.kept):
                        layout.add(region, PT_MAX, eta + rng.randint(-5, 5), phi)
        elif kind in (2, 3):
            # a scalar sum of exactly 65,535, then of 65,536
            count = min(slots, 40)
            values = split_total(rng, 65535 + kind - 2, count)
            regions = [region for region in range(s.regions) for _ in range(s.kept)]
            rng.shuffle(regions)
            for region, pt in zip(regions, values):
                layout.add_local(region, pt, rng.randint(-400, 400), rng.randint(-400, 400))
        elif kind == 4:
            # two saturated jets opposite each other: HT saturates, MHT small
            for region in (sites[0], sites[-1]):
                layout.add_local(region, PT_MAX, 0, 0)
                if s.kept > 1:
                    layout.add_local(region, PT_MAX, 3, 0)
        else:
            # every kept candidate at random high pT
            for region in range(s.regions):
                for _ in range(s.kept):
                    layout.add_local(region, rng.randint(30000, PT_MAX), rng.randint(-300, 300),
                                     rng.randint(-300, 300))
        s.event(layout.words())


def recipe_sums(s):
    """Scalar sum, MET and HT: quadrant angles, balanced events, and the HT cuts at their edges."""
    rng = s.rng
    s.need(s.regions >= 4, "needs four regions to cover every phi")
    s.configure()
    sites = far_regions(s)
    # one candidate at each quadrant edge and its neighbours
    for phi in (0, 1, 180, 359, 360, 361, 719, 720, 721, 1079, 1080, 1081, 1439):
        layout = Layout(s)
        layout.add_any(rng.choice((1, 40, 400, 5000)), rng.randint(-200, 200), phi)
        s.event(layout.words())
    # balanced pairs: MET of zero and its angle
    for _ in range(3):
        layout = Layout(s)
        phi = rng.randrange(720)
        pt = rng.randint(20, 900)
        layout.add_any(pt, 100, phi)
        layout.add_any(pt, -100, phi + 720)
        s.event(layout.words())
    # single-candidate jets at HT_JET_PT_MIN - 1, + 0, + 1 and |eta_g| at HT_ETA_MAX - 1, + 0, + 1
    for ht_pt_min, ht_eta_max in ((120, 417), (300, 0), (20, 1), (1000, 900), (0xFFFF, 91)):
        apply_config(s, {HT_JET_PT_MIN: ht_pt_min, HT_ETA_MAX: ht_eta_max})
        for event_index in range(3):
            layout = Layout(s)
            for site_index, region in enumerate(sites):
                pt = max(20, min(PT_MAX, ht_pt_min + (site_index + event_index) % 3 - 1))
                sign = -1 if s.eta_offsets[region] < 0 else 1
                eta_g = sign * (ht_eta_max + (site_index + 2 * event_index) % 3 - 1)
                local = eta_g - s.eta_offsets[region]
                if not -511 <= local <= 511:
                    local = rng.randint(-300, 300)
                layout.add_local(region, pt, local, rng.randint(-50, 50))
            s.event(layout.words())
    # eta_g at -2048, and a sum past 2047 that wraps
    last = s.regions - 1
    fields = s.set_offsets({0: (-1600, 100), last: (2000, 900)})
    for ht_eta_max in (2047, 0x800):
        fields[HT_ETA_MAX] = ht_eta_max
        fields[HT_JET_PT_MIN] = 120
        apply_config(s, fields)
        fields = {}
        layout = Layout(s)
        layout.add_local(0, 900, -448, 0)
        layout.add_local(last, 800, 100, 0)
        s.event(layout.words())
    # random events with LAST registers read after them
    apply_config(s, s.geometry())
    for _ in range(s.parameter("random_events", 6)):
        _, close = s.event(physics_event(s, jets=rng.randint(1, 6))[0])
        s.read(close + LATENCY + 2, rng.choice((LAST_EVENT, LAST_MET, LAST_HT)))


def recipe_kept_rule(s):
    """TYPE_MASK, CANDIDATE_PT_MIN and the KEPT limit, with failing candidates between kept ones."""
    rng = s.rng
    s.configure()
    s.event(physics_event(s)[0])
    for type_mask, pt_min in ((0x1F, 0), (0x01, 0), (0x1E, 50), (0x10, 1), (0x1F, 0xFFFF), (0x0A, 200),
                              (0x00, 0), (0x1F, 0x8000)):
        apply_config(s, {TYPE_MASK: type_mask, CANDIDATE_PT_MIN: pt_min})
        for _ in range(2):
            words = []
            for _ in range(s.regions):
                pts = [pt_min - 1, pt_min, pt_min + 1] + [rng.randint(1, PT_MAX) for _ in range(rng.randint(0, 20))]
                pts = sorted((min(PT_MAX, max(0, pt)) for pt in pts), reverse=True)
                words.append([candidate(pt, rng.randint(-400, 400), rng.randint(-400, 400), rng.randrange(5), rng)
                              for pt in pts])
            s.event(words)


RECIPES = {
    "back_to_back_mixed": recipe_back_to_back_mixed,
    "empty_events": recipe_empty_events,
    "full_kept": recipe_full_kept,
    "one_region": recipe_one_region,
    "phi_wrap": recipe_phi_wrap,
    "cone_edge": recipe_cone_edge,
    "equal_pt": recipe_equal_pt,
    "in_flight_seed": recipe_in_flight_seed,
    "seed_eleventh": recipe_seed_eleventh,
    "seed_limit": recipe_seed_limit,
    "saturation": recipe_saturation,
    "sums": recipe_sums,
    "kept_rule": recipe_kept_rule,
}
