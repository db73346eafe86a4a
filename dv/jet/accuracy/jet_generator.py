# =============================================================================
# jet_generator.py
# Seeded hard-scatter plus pile-up correlator frames
# =============================================================================
#
# Units are those of the region links: pT LSB 0.25 GeV, eta and phi LSB
# pi/720. Candidates are made in global coordinates, handed to the region
# that owns them, and framed per region as the correlator emits them: pT
# descending, at most 32. The regions tile |eta| < 2.4 as two eta bands by
# REGIONS / 2 phi sectors (one band over |eta| < 2.2 for an odd count or 2),
# and each region's offsets, written to REGION_OFFSET, are its tile's centre.

import math
import os
import random
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import gen_jet_cases  # noqa: E402

# -----------------------------------------------------------------------------
# Sizes and registers
# -----------------------------------------------------------------------------
REGIONS        = 18
KEPT           = 8
FRAME_CAPACITY = 32
EVENT_INTERVAL = 63

PT_LSB_GEV     = 0.25
ANGLE_LSB      = math.pi / 720.0
PHI_STEPS      = 1440
ETA_ACCEPTANCE = 2.4
NARROW_ETA     = 2.2

TYPE_MASK        = 0x040
CANDIDATE_PT_MIN = 0x044
SEED_PT_MIN      = 0x048
CONE_R2          = 0x04C
HT_JET_PT_MIN    = 0x050
HT_ETA_MAX       = 0x054
REGION_ENABLE    = 0x058
REGION_OFFSET    = 0x080

CANDIDATE_TRUNC = 7

GENERATOR_NAME = "dv/jet/accuracy/jet_generator.py"

# -----------------------------------------------------------------------------
# Physics settings
# -----------------------------------------------------------------------------
CHARGED_TYPES        = (0, 1, 2)
JET_TYPE_SHARES      = (0.62, 0.01, 0.01, 0.24, 0.12)
PILEUP_TYPE_SHARES   = (0.55, 0.0, 0.0, 0.30, 0.15)
PILEUP_PT_MIN_GEV    = 0.5
PILEUP_PT_INDEX      = 2.6
PARTON_PT_MIN_GEV    = 20.0
PARTON_PT_INDEX      = 2.2
PARTON_PT_MAX_GEV    = 1500.0
SHOWER_BASE          = 3.0
SHOWER_SLOPE         = 2.5
SHOWER_SCALE_GEV     = 5.0
SHOWER_SHARPNESS     = 0.6
SHOWER_SPREAD        = 0.10
SHOWER_SPREAD_PT_GEV = 40.0
SHOWER_RADIUS_MAX    = 0.45
RECOIL_PHI_SIGMA     = 0.25
LEPTON_PT_RANGE_GEV  = (20.0, 120.0)
DENSE_PARTONS        = 10
DENSE_PT_RANGE_GEV   = (150.0, 400.0)
DENSE_SPREAD         = 0.6
DENSE_ETA_CENTRE     = 0.3


@dataclass
class Settings:
    """One sample's generator and configuration settings."""
    name: str
    seed: int
    events: int
    pileup: float
    process: str = "qcd"
    type_mask: int = 0x1F
    candidate_pt_min: int = 0
    seed_pt_min: int = 0x14
    cone_r2: int = 8403
    ht_jet_pt_min: int = 0x78
    ht_eta_max: int = 0x800
    interval: tuple = (63, 80)


@dataclass
class Event:
    event_id: int
    frames: list
    partons: list = field(default_factory=list)
    invisible: tuple = (0.0, 0.0)
    generated: int = 0
    truncated: int = 0


# -----------------------------------------------------------------------------
# Region tiling
# -----------------------------------------------------------------------------
@dataclass
class Tiling:
    """Regions as eta bands by phi sectors, region = sector x bands + band."""
    regions: int
    bands: int
    sectors: int
    eta_limit: int
    eta_edges: list
    phi_edges: list

    def offsets(self):
        """ETA_OFFSET and PHI_OFFSET of every region, the centres of its band and sector."""
        result = []
        for region in range(self.regions):
            sector, band = divmod(region, self.bands)
            eta = (self.eta_edges[band] + self.eta_edges[band + 1]) // 2
            phi = (self.phi_edges[sector] + self.phi_edges[sector + 1]) // 2
            result.append((eta, phi))
        return result

    def register(self, region):
        eta, phi = self.offsets()[region]
        return (eta & 0xFFF) | (phi << 16)


def tiling(regions):
    """Two eta bands when the count is even and at least 4, one band otherwise."""
    bands = 2 if regions % 2 == 0 and regions >= 4 else 1
    sectors = regions // bands
    acceptance = ETA_ACCEPTANCE if bands == 2 else NARROW_ETA
    eta_limit = int(round(acceptance / ANGLE_LSB))
    eta_edges = [-eta_limit + (2 * eta_limit * band) // bands for band in range(bands)] + [eta_limit + 1]
    phi_edges = [(PHI_STEPS * sector) // sectors for sector in range(sectors + 1)]
    result = Tiling(regions, bands, sectors, eta_limit, eta_edges, phi_edges)
    for region, (eta, phi) in enumerate(result.offsets()):
        sector, band = divmod(region, bands)
        reach_eta = max(eta - eta_edges[band], eta_edges[band + 1] - 1 - eta)
        reach_phi = max(phi - phi_edges[sector], phi_edges[sector + 1] - 1 - phi)
        if max(reach_eta, reach_phi) > 511:
            raise ValueError("no tiling of %d regions keeps local coordinates within -511 to 511" % regions)
    return result


def owner(tiles, eta_g, phi_g):
    band = np.searchsorted(np.asarray(tiles.eta_edges[1:-1]), eta_g, side="right")
    sector = np.searchsorted(np.asarray(tiles.phi_edges[1:-1]), phi_g, side="right")
    return sector * tiles.bands + band


# -----------------------------------------------------------------------------
# Candidates
# -----------------------------------------------------------------------------
def power_law(rng, minimum, index, size, maximum=None):
    values = minimum * rng.random(size) ** (-1.0 / (index - 1.0))
    return values if maximum is None else np.minimum(values, maximum)


def draw_types(rng, shares, size):
    return rng.choice(len(shares), size=size, p=np.asarray(shares) / sum(shares))


def shower(rng, pt, eta, phi):
    """Constituents of one parton within a cone around it."""
    count = max(1, int(rng.poisson(SHOWER_BASE + SHOWER_SLOPE * math.log1p(pt / SHOWER_SCALE_GEV))))
    fractions = rng.dirichlet(np.full(count, SHOWER_SHARPNESS))
    spread = SHOWER_SPREAD * (SHOWER_SPREAD_PT_GEV / max(pt, SHOWER_SPREAD_PT_GEV)) ** 0.3
    radius = np.minimum(np.abs(rng.normal(0.0, spread, count)) * np.sqrt(2.0), SHOWER_RADIUS_MAX)
    angle = rng.uniform(0.0, 2.0 * math.pi, count)
    return (fractions * pt, eta + radius * np.cos(angle), phi + radius * np.sin(angle),
            draw_types(rng, JET_TYPE_SHARES, count))


def partons(rng, settings):
    """(pt, eta, phi) of the hard partons and the invisible (px, py) of the process."""
    acceptance = NARROW_ETA
    found = []
    invisible = (0.0, 0.0)
    leptons = []
    if settings.process == "qcd":
        lead = float(power_law(rng, PARTON_PT_MIN_GEV, PARTON_PT_INDEX, 1, PARTON_PT_MAX_GEV)[0])
        phi = rng.uniform(0.0, 2.0 * math.pi)
        found.append((lead, rng.uniform(-acceptance, acceptance), phi))
        found.append((lead * rng.uniform(0.6, 1.0), rng.uniform(-acceptance, acceptance),
                      phi + math.pi + rng.normal(0.0, RECOIL_PHI_SIGMA)))
        for _ in range(min(4, int(rng.poisson(0.8)))):
            found.append((float(power_law(rng, PARTON_PT_MIN_GEV, PARTON_PT_INDEX, 1, lead)[0]),
                          rng.uniform(-acceptance, acceptance), rng.uniform(0.0, 2.0 * math.pi)))
    elif settings.process == "top":
        for _ in range(6):
            found.append((float(rng.uniform(25.0, 45.0) + power_law(rng, 10.0, 3.0, 1, 300.0)[0]),
                          rng.uniform(-acceptance, acceptance), rng.uniform(0.0, 2.0 * math.pi)))
        for _ in range(int(rng.integers(0, 3))):
            pt = rng.uniform(*LEPTON_PT_RANGE_GEV)
            leptons.append((pt, rng.uniform(-acceptance, acceptance), rng.uniform(0.0, 2.0 * math.pi),
                            int(rng.choice((1, 2)))))
            phi = rng.uniform(0.0, 2.0 * math.pi)
            neutrino = rng.uniform(*LEPTON_PT_RANGE_GEV)
            invisible = (invisible[0] + neutrino * math.cos(phi), invisible[1] + neutrino * math.sin(phi))
    elif settings.process == "dense":
        # Many hard partons in one spot of the detector, more than real
        # events hold, so that the examination limit is reached
        eta = rng.uniform(-DENSE_ETA_CENTRE, DENSE_ETA_CENTRE)
        phi = rng.uniform(0.0, 2.0 * math.pi)
        for _ in range(DENSE_PARTONS):
            found.append((rng.uniform(*DENSE_PT_RANGE_GEV), eta + rng.normal(0.0, DENSE_SPREAD),
                          phi + rng.normal(0.0, DENSE_SPREAD)))
    return found, leptons, invisible


def generate_event(rng, settings, event_id, tiles):
    """One event: hard partons showered into candidates, leptons and pile-up, framed per region."""
    found, leptons, invisible = partons(rng, settings)
    parts = []
    for pt, eta, phi in found:
        parts.append(shower(rng, pt, eta, phi))
    for pt, eta, phi, kind in leptons:
        parts.append((np.array([pt]), np.array([eta]), np.array([phi]), np.array([kind])))
    pileup = int(rng.poisson(settings.pileup))
    parts.append((power_law(rng, PILEUP_PT_MIN_GEV, PILEUP_PT_INDEX, pileup, 200.0),
                  rng.uniform(-ETA_ACCEPTANCE, ETA_ACCEPTANCE, pileup), rng.uniform(0.0, 2.0 * math.pi, pileup),
                  draw_types(rng, PILEUP_TYPE_SHARES, pileup)))
    pt_gev = np.concatenate([part[0] for part in parts])
    eta = np.concatenate([part[1] for part in parts])
    phi = np.concatenate([part[2] for part in parts])
    kinds = np.concatenate([part[3] for part in parts]).astype(np.int64)
    return frame_event(rng, event_id, tiles, pt_gev, eta, phi, kinds, found, invisible)


def frame_event(rng, event_id, tiles, pt_gev, eta, phi, kinds, found=(), invisible=(0.0, 0.0)):
    """Quantises candidates, hands each to its region and frames every region."""
    pt = np.clip(np.rint(pt_gev / PT_LSB_GEV), 0, 65535).astype(np.int64)
    eta_g = np.rint(eta / ANGLE_LSB).astype(np.int64)
    phi_g = np.mod(np.rint(phi / ANGLE_LSB).astype(np.int64), PHI_STEPS)
    inside = (pt > 0) & (np.abs(eta_g) <= tiles.eta_limit)
    pt, eta_g, phi_g, kinds = pt[inside], eta_g[inside], phi_g[inside], kinds[inside]
    regions = owner(tiles, eta_g, phi_g)
    offsets = tiles.offsets()
    frames = []
    truncated = 0
    for region in range(tiles.regions):
        members = np.flatnonzero(regions == region)
        # The correlator's order: pT descending, ties in a fixed index order
        members = members[np.argsort(-pt[members], kind="stable")]
        flags = 0
        if members.size > FRAME_CAPACITY:
            truncated += members.size - FRAME_CAPACITY
            members = members[:FRAME_CAPACITY]
            flags |= 1 << CANDIDATE_TRUNC
        eta_offset, phi_offset = offsets[region]
        words = []
        charged = neutral = 0
        for item in members.tolist():
            local_eta = int(eta_g[item]) - eta_offset
            local_phi = (int(phi_g[item]) - phi_offset + 720) % PHI_STEPS - 720
            kind = int(kinds[item])
            if kind in CHARGED_TYPES:
                index, weight = min(charged, 29), 255
                charged += 1
            else:
                index, weight = 32 + min(neutral, 31), int(rng.integers(64, 256))
                neutral += 1
            words.append(candidate_word(int(pt[item]), local_eta, local_phi, kind, weight, index))
        frames.append((header_word(event_id, len(words), flags), words))
    return Event(event_id & 0xFFFF, frames, list(found), invisible, int(pt.size), truncated)


def candidate_word(pt, eta, phi, kind, weight=255, index=0):
    return (pt & 0xFFFF) | (eta & 0x3FF) << 16 | (phi & 0x3FF) << 26 | (weight & 0xFF) << 36 | kind << 44 \
        | (index & 0x3F) << 47


def header_word(event_id, count, flags=0, mode=0):
    return 1 << 63 | (flags & 0x1FF) << 25 | (count & 0x3F) << 19 | (mode & 3) << 16 | (event_id & 0xFFFF)


def generate_sample(settings, regions=REGIONS, first_id=None):
    rng = np.random.default_rng(settings.seed)
    tiles = tiling(regions)
    event_id = int(rng.integers(65536)) if first_id is None else first_id
    return [generate_event(rng, settings, (event_id + index) & 0xFFFF, tiles) for index in range(settings.events)]


# -----------------------------------------------------------------------------
# Configuration and placement in cycles
# -----------------------------------------------------------------------------
def configuration_writes(settings, regions=REGIONS):
    """Staging writes of a sample: its fields and the tiling's region offsets."""
    tiles = tiling(regions)
    writes = [
        (TYPE_MASK, settings.type_mask),
        (CANDIDATE_PT_MIN, settings.candidate_pt_min),
        (SEED_PT_MIN, settings.seed_pt_min),
        (CONE_R2, settings.cone_r2),
        (HT_JET_PT_MIN, settings.ht_jet_pt_min),
        (HT_ETA_MAX, settings.ht_eta_max),
        (REGION_ENABLE, (1 << regions) - 1),
    ]
    writes += [(REGION_OFFSET + 4 * region, tiles.register(region)) for region in range(regions)]
    return writes


def scenario_text(settings, events, test_name, regions=REGIONS, kept=KEPT, interval=None):
    """Scenario file of the testbench for a sample's events, written by the testbench's scenario writer.

    The configuration is committed while the block is idle, ENABLE is set,
    and the events follow with closes interval cycles apart (the sample's
    interval when None).
    """
    scenario = gen_jet_cases.Scenario(random.Random(settings.seed), {}, test_name, regions, kept)
    scenario.case_seed = settings.seed
    scenario.configure(dict(configuration_writes(settings, regions)), geometry=False)
    interval = interval or settings.interval
    for event in events:
        gap = scenario.rng.randint(*interval)
        words = [candidates for _, candidates in event.frames]
        flags = {region: (head >> 25) & 0x1FF for region, (head, _) in enumerate(event.frames)}
        scenario.event(words, gap=gap, event_id=event.event_id, flags=flags)
    scenario.finish()
    lines = scenario.lines()
    lines[0] = "# Generated by %s" % GENERATOR_NAME
    return "\n".join(lines) + "\n", [close for close, _ in scenario.frames]
