# =============================================================================
# generator.py
# Seeded hard-scatter plus pile-up event generator
# =============================================================================
#
# Physics runs in region-local units (pT LSB 0.25 GeV, eta and phi LSB pi/720,
# z0 in track-finder units of 0.5 mm). Objects are then written as link words
# in each link's own frame, with the link offsets of the chosen geometry.

import numpy as np

# -----------------------------------------------------------------------------
# Units and region
# -----------------------------------------------------------------------------
PT_LSB_GEV       = 0.25
ANGLE_LSB        = np.pi / 720
PHI_TURN         = 1440

ETA_CORE         = 200
ETA_MARGIN       = 40
PHI_CORE         = 160
PHI_MARGIN       = 40
ETA_SPAN         = ETA_CORE + ETA_MARGIN
PHI_SPAN         = PHI_CORE + PHI_MARGIN

# Particles are thrown over the span plus this band, so the region edge cuts
# showers and jets the way a neighbouring region would see them.
GENERATION_BAND  = 60

CAPACITY         = {"track": 30, "hadronic": 20, "em": 15, "muon": 4}
OBJECT_LINKS     = ("track", "hadronic", "em", "muon")
MODES            = {"barrel": 0, "endcap": 1, "forward": 2}
MODE_LINKS       = {
    "barrel":  ("track", "hadronic", "em", "muon"),
    "endcap":  ("track", "hadronic"),
    "forward": ("hadronic", "em"),
}

# -----------------------------------------------------------------------------
# Link geometries
# -----------------------------------------------------------------------------
# Offsets are (eta, phi) per link. With a phi offset of +-1000 every object
# reaches its region-local phi through the phi wrap, and the link covers local
# phi -200 to 71 (positive) or -71 to 199 (negative) only.
GEOMETRIES = {
    "core": {"track": (12, -40), "hadronic": (-20, 56), "em": (8, 24), "muon": (-4, -72)},
    "wrap_positive": {"track": (12, 1000), "hadronic": (-20, 1000), "em": (8, 1000), "muon": (-4, 1000)},
    "wrap_negative": {"track": (-16, -1000), "hadronic": (6, -1000), "em": (-2, -1000), "muon": (30, -1000)},
}

# -----------------------------------------------------------------------------
# Physics settings
# -----------------------------------------------------------------------------
Z0_SPREAD            = 90.0
Z0_LIMIT             = 500
TRACK_PT_MIN_GEV     = 2.0
TRACK_EFFICIENCY     = 0.95
FAKE_TRACKS_MEAN     = 0.5

PILEUP_CHARGED       = 0.22
PILEUP_SOFT_CHARGED  = 0.30
PILEUP_PHOTONS       = 0.30
PILEUP_NEUTRAL       = 0.12
PILEUP_CLUMP         = 0.5
PILEUP_CLUMP_WIDTH   = 30.0

JET_FRACTIONS        = (0.62, 0.25, 0.13)
HADRON_RESPONSE      = (0.87, 0.25)
EM_RESPONSE          = (1.0, 0.05)
HADRONIC_CELL        = 20
EM_CELL              = 12
HADRONIC_THRESHOLD   = 4
EM_THRESHOLD         = 2
MERGED_EM_FRACTION   = 0.5


# -----------------------------------------------------------------------------
# Particles
# -----------------------------------------------------------------------------
class Particles:
    """Flat particle list: kind 0 charged, 1 photon, 2 neutral hadron, 3 muon."""

    CHARGED = 0
    PHOTON  = 1
    NEUTRAL = 2
    MUON    = 3

    def __init__(self):
        self.columns = {"kind": [], "pt": [], "eta": [], "phi": [], "z": [], "pileup": []}

    def add(self, kind, pt, eta, phi, z, pileup):
        count = np.size(pt)
        self.columns["kind"].append(np.full(count, kind))
        self.columns["pt"].append(np.atleast_1d(pt).astype(float))
        self.columns["eta"].append(np.atleast_1d(eta).astype(float))
        self.columns["phi"].append(np.atleast_1d(phi).astype(float))
        self.columns["z"].append(np.full(count, float(z)))
        self.columns["pileup"].append(np.full(count, bool(pileup)))

    def arrays(self):
        return {name: (np.concatenate(parts) if parts else np.zeros(0)) for name, parts in self.columns.items()}


def generation_limits():
    return ETA_SPAN + GENERATION_BAND, PHI_SPAN + GENERATION_BAND


def power_law_pt(rng, minimum, index, size, maximum=400.0):
    return np.minimum(minimum * rng.random(size) ** (-1.0 / index), maximum)


def pileup_vertex(rng, particles, z):
    eta_limit, phi_limit = generation_limits()
    clumped = rng.random() < PILEUP_CLUMP
    centre = (rng.uniform(-eta_limit, eta_limit), rng.uniform(-phi_limit, phi_limit))

    def positions(count):
        if clumped:
            return (centre[0] + rng.normal(0, PILEUP_CLUMP_WIDTH, count),
                    centre[1] + rng.normal(0, PILEUP_CLUMP_WIDTH, count))
        return rng.uniform(-eta_limit, eta_limit, count), rng.uniform(-phi_limit, phi_limit, count)

    count = rng.poisson(PILEUP_CHARGED)
    particles.add(Particles.CHARGED, power_law_pt(rng, TRACK_PT_MIN_GEV, 3.0, count), *positions(count), z, True)
    count = rng.poisson(PILEUP_SOFT_CHARGED)
    particles.add(Particles.CHARGED, rng.uniform(0.5, TRACK_PT_MIN_GEV, count), *positions(count), z, True)
    count = rng.poisson(PILEUP_PHOTONS)
    particles.add(Particles.PHOTON, power_law_pt(rng, 0.5, 2.5, count), *positions(count), z, True)
    count = rng.poisson(PILEUP_NEUTRAL)
    particles.add(Particles.NEUTRAL, power_law_pt(rng, 1.0, 2.5, count), *positions(count), z, True)


def hard_scatter(rng, particles, z):
    """A few jets of collimated particles, sometimes a muon or a photon."""
    eta_limit, phi_limit = generation_limits()
    jets = min(1 + rng.poisson(1.2), 4)
    for _ in range(jets):
        axis = (rng.uniform(-eta_limit + 30, eta_limit - 30), rng.uniform(-phi_limit + 30, phi_limit - 30))
        jet_pt = float(power_law_pt(rng, 20.0, 1.5, 1, 300.0)[0])
        count = min(4 + rng.poisson(jet_pt / 6.0), 30)
        shares = rng.dirichlet(np.full(count, 0.8)) * jet_pt
        kinds = rng.choice(3, size=count, p=JET_FRACTIONS)
        width = 6.0 + 300.0 / (jet_pt + 10.0)
        eta = axis[0] + rng.normal(0, width, count)
        phi = axis[1] + rng.normal(0, width, count)
        for kind in range(3):
            chosen = kinds == kind
            particles.add(kind, shares[chosen], eta[chosen], phi[chosen], z, False)
    if rng.random() < 0.3:
        particles.add(Particles.MUON, rng.uniform(5.0, 60.0), rng.uniform(-eta_limit, eta_limit),
                      rng.uniform(-phi_limit, phi_limit), z, False)
    if rng.random() < 0.2:
        particles.add(Particles.PHOTON, rng.uniform(10.0, 80.0), rng.uniform(-eta_limit, eta_limit),
                      rng.uniform(-phi_limit, phi_limit), z, False)


# -----------------------------------------------------------------------------
# Detector response
# -----------------------------------------------------------------------------
def to_pt(gev):
    return np.clip(np.rint(gev / PT_LSB_GEV), 0, 65535).astype(int)


def cluster_cells(pt, eta, phi, cell):
    """Sums deposits per grid cell, at the pT-weighted position of each cell."""
    if pt.size == 0:
        return np.zeros(0), np.zeros(0), np.zeros(0), np.zeros(0, dtype=int)
    keys = np.floor(eta / cell).astype(int) * 4096 + np.floor(phi / cell).astype(int)
    unique, inverse = np.unique(keys, return_inverse=True)
    total = np.bincount(inverse, weights=pt)
    safe = np.where(total > 0, total, 1.0)
    mean_eta = np.bincount(inverse, weights=pt * eta) / safe
    mean_phi = np.bincount(inverse, weights=pt * phi) / safe
    return total, mean_eta, mean_phi, inverse


def calorimeter(rng, arrays, mode):
    kind = arrays["kind"]
    pt = arrays["pt"]
    eta = arrays["eta"] + rng.normal(0, 3.0, kind.size)
    phi = arrays["phi"] + rng.normal(0, 3.0, kind.size)
    hadronic = (kind == Particles.CHARGED) | (kind == Particles.NEUTRAL)
    electromagnetic = kind == Particles.PHOTON
    hadronic_pt = np.where(hadronic, np.maximum(pt * rng.normal(*HADRON_RESPONSE, kind.size), 0.0), 0.0)
    em_pt = np.where(electromagnetic, np.maximum(pt * rng.normal(*EM_RESPONSE, kind.size), 0.0), 0.0)

    if mode == "endcap":
        total, mean_eta, mean_phi, inverse = cluster_cells(hadronic_pt + em_pt, eta, phi, HADRONIC_CELL)
        em_share = np.bincount(inverse, weights=em_pt, minlength=total.size) if total.size else np.zeros(0)
        em_flag = (em_share > MERGED_EM_FRACTION * total).astype(int)
        keep = to_pt(total) >= HADRONIC_THRESHOLD
        merged = [{"pt": int(p), "eta": e, "phi": f, "em_flag": int(flag)}
                  for p, e, f, flag in zip(to_pt(total[keep]), mean_eta[keep], mean_phi[keep], em_flag[keep])]
        return {"hadronic": merged, "em": []}

    result = {}
    for link, deposits, cell, threshold in (("hadronic", hadronic_pt, HADRONIC_CELL, HADRONIC_THRESHOLD),
                                            ("em", em_pt, EM_CELL, EM_THRESHOLD)):
        used = deposits > 0
        total, mean_eta, mean_phi, _ = cluster_cells(deposits[used], eta[used], phi[used], cell)
        keep = to_pt(total) >= threshold
        result[link] = [{"pt": int(p), "eta": e, "phi": f, "em_flag": 0}
                        for p, e, f in zip(to_pt(total[keep]), mean_eta[keep], mean_phi[keep])]
    return result


def tracker(rng, arrays):
    kind = arrays["kind"]
    charged = ((kind == Particles.CHARGED) | (kind == Particles.MUON)) & (arrays["pt"] >= TRACK_PT_MIN_GEV)
    found = charged & (rng.random(kind.size) < TRACK_EFFICIENCY)
    tracks = []
    for index in np.flatnonzero(found):
        pt_gev = arrays["pt"][index]
        resolution = 0.01 + 0.002 * pt_gev
        eta = arrays["eta"][index] + rng.normal(0, 1.0)
        z_width = 1.5 * (1.0 + abs(eta) / ETA_SPAN)
        quality = 15 if rng.random() < 0.8 else int(rng.integers(0, 15))
        tracks.append({"pt": int(to_pt(pt_gev * (1 + rng.normal(0, resolution)))),
                       "eta": eta, "phi": arrays["phi"][index] + rng.normal(0, 1.0),
                       "z0": arrays["z"][index] + rng.normal(0, z_width), "quality": quality,
                       "muon": kind[index] == Particles.MUON})
    eta_limit, phi_limit = generation_limits()
    for _ in range(rng.poisson(FAKE_TRACKS_MEAN)):
        tracks.append({"pt": int(to_pt(power_law_pt(rng, TRACK_PT_MIN_GEV, 2.0, 1)[0])),
                       "eta": rng.uniform(-eta_limit, eta_limit), "phi": rng.uniform(-phi_limit, phi_limit),
                       "z0": rng.uniform(-Z0_LIMIT, Z0_LIMIT), "quality": int(rng.integers(0, 5)), "muon": False})
    return tracks


def muon_system(rng, tracks):
    muons = []
    for track in tracks:
        if track["muon"]:
            muons.append({"pt": track["pt"], "eta": track["eta"] + rng.normal(0, 4.0),
                          "phi": track["phi"] + rng.normal(0, 4.0), "charge": int(rng.integers(0, 2))})
    eta_limit, phi_limit = generation_limits()
    if rng.random() < 0.1:
        muons.append({"pt": int(rng.integers(8, 200)), "eta": rng.uniform(-eta_limit, eta_limit),
                      "phi": rng.uniform(-phi_limit, phi_limit), "charge": int(rng.integers(0, 2))})
    return muons


# -----------------------------------------------------------------------------
# Link words
# -----------------------------------------------------------------------------
def link_raw(local_eta, local_phi, offsets):
    """Raw link coordinates that convert to the local ones, or None when the link does not reach them."""
    raw_eta = local_eta - offsets[0]
    if not -511 <= raw_eta <= 511:
        return None
    for raw_phi in (local_phi - offsets[1], local_phi - offsets[1] + PHI_TURN, local_phi - offsets[1] - PHI_TURN):
        if not -511 <= raw_phi <= 511:
            continue
        converted = raw_phi + offsets[1]
        if converted >= 720:
            converted -= PHI_TURN
        elif converted < -720:
            converted += PHI_TURN
        if converted == local_phi:
            return raw_eta, raw_phi
    return None


def field(value, width):
    return int(value) & ((1 << width) - 1)


def object_word(link, thing, raw):
    word = field(thing["pt"], 16) | field(raw[0], 10) << 16 | field(raw[1], 10) << 26
    if link == "track":
        word |= field(thing["z0"], 10) << 36 | field(thing["quality"], 4) << 46
    elif link == "hadronic":
        word |= thing.get("em_flag", 0) << 36
    elif link == "muon":
        word |= thing.get("charge", 0) << 36
    return word


def vertex_word(z0, valid):
    return field(z0[0], 10) | valid[0] << 10 | field(z0[1], 10) << 16 | valid[1] << 26


def link_words(rng, link, things, offsets):
    """Words of the objects inside the span and the link's reach, highest pT kept, in random order."""
    placed = []
    for thing in things:
        local_eta = int(np.rint(thing["eta"]))
        local_phi = int(np.rint(thing["phi"]))
        if not (-ETA_SPAN <= local_eta < ETA_SPAN and -PHI_SPAN <= local_phi < PHI_SPAN):
            continue
        if thing["pt"] <= 0:
            continue
        raw = link_raw(local_eta, local_phi, offsets)
        if raw is None:
            continue
        if link == "track":
            thing = dict(thing, z0=int(np.clip(np.rint(thing["z0"]), -511, 511)))
        placed.append((thing["pt"], object_word(link, thing, raw)))
    placed.sort(key=lambda item: -item[0])
    words = [word for _, word in placed[:CAPACITY[link]]]
    order = rng.permutation(len(words))
    return [words[index] for index in order]


# -----------------------------------------------------------------------------
# Events
# -----------------------------------------------------------------------------
def generate_event(rng, mode, geometry, pileup):
    """One event as {link: [object words]} plus its vertex word."""
    particles = Particles()
    hard_z = float(np.clip(rng.normal(0, Z0_SPREAD), -Z0_LIMIT, Z0_LIMIT))
    hard_scatter(rng, particles, hard_z)
    vertices = np.clip(rng.normal(0, Z0_SPREAD, rng.poisson(pileup)), -Z0_LIMIT, Z0_LIMIT)
    for z in vertices:
        pileup_vertex(rng, particles, z)
    arrays = particles.arrays()

    offsets = GEOMETRIES[geometry]
    content = calorimeter(rng, arrays, mode)
    content["track"] = tracker(rng, arrays)
    content["muon"] = muon_system(rng, content["track"])

    frames = {}
    for link in OBJECT_LINKS:
        if link in MODE_LINKS[mode]:
            frames[link] = link_words(rng, link, content[link], offsets[link])
        else:
            frames[link] = []

    second = float(vertices[rng.integers(vertices.size)]) if vertices.size else 0.0
    z0 = (int(np.rint(hard_z + rng.normal(0, 1.0))), int(np.rint(second)))
    valid = (int(rng.random() < 0.97), int(rng.random() < 0.5))
    frames["vertex"] = [vertex_word(z0, valid)]
    return frames


def generate_sample(name, seed, mode, geometry, pileup, events):
    """Events of one named sample, reproducible from its seed."""
    rng = np.random.default_rng(seed)
    return [{"sample": name, "number": number, "mode": MODES[mode],
             "frames": generate_event(rng, mode, geometry, pileup)} for number in range(events)]


def read_seeds(path):
    """Sample lines: name seed mode geometry pileup events."""
    samples = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            tokens = text.split()
            if len(tokens) != 6 or tokens[2] not in MODES or tokens[3] not in GEOMETRIES:
                raise ValueError("%s line %d not understood: %r" % (path, number, line.rstrip()))
            samples.append({"name": tokens[0], "seed": int(tokens[1]), "mode": tokens[2], "geometry": tokens[3],
                            "pileup": int(tokens[4]), "events": int(tokens[5])})
    return samples
