# =============================================================================
# jet_float_model.py
# Floating-point iterative cone, MET, MHT and HT
# =============================================================================
#
# Works on the kept candidates of an event in physical units (GeV, eta and
# radians), with the keeping rule applied here to the generated frames. The
# jets come from the textbook iterative seeded cone, and the sums from
# double-precision trigonometry, with no table, clamp or saturation.

import math
from dataclasses import dataclass

import numpy as np

PT_LSB_GEV  = 0.25
ANGLE_LSB   = math.pi / 720.0
JETS        = 10


@dataclass
class FloatConfig:
    """The configuration fields that the float model uses, as register values."""
    kept: int = 8
    type_mask: int = 0x1F
    candidate_pt_min: int = 0
    seed_pt_min: int = 0x14
    cone_r2: int = 8403
    ht_jet_pt_min: int = 0x78
    ht_eta_max: int = 0x800


@dataclass
class Kept:
    """Kept candidates as arrays, in the order pT descending, then region, then position."""
    pt: np.ndarray
    eta: np.ndarray
    phi: np.ndarray
    eta_step: np.ndarray
    phi_step: np.ndarray
    region: np.ndarray
    position: np.ndarray


def local(value):
    value &= 0x3FF
    return value - 1024 if value & 0x200 else value


def kept_candidates(frames, offsets, config):
    """The keeping rule on each region's frame and global coordinates.

    frames: (header, candidate words) per region; offsets: (ETA_OFFSET,
    PHI_OFFSET) per region. Candidate words are assumed in range and at
    most 32 a frame, as the generator makes them.
    """
    rows = []
    for region, (_, words) in enumerate(frames):
        eta_offset, phi_offset = offsets[region]
        position = 0
        for word in words:
            if position >= config.kept:
                break
            pt = word & 0xFFFF
            kind = (word >> 44) & 0x7
            if not (config.type_mask >> kind) & 1 or pt < config.candidate_pt_min:
                continue
            eta_step = local(word >> 16) + eta_offset
            phi_step = (local(word >> 26) + phi_offset) % 1440
            rows.append((pt, eta_step, phi_step, region, position))
            position += 1
    rows.sort(key=lambda row: (-row[0], row[3], row[4]))
    table = np.array(rows, dtype=np.int64).reshape(-1, 5)
    return Kept(pt=table[:, 0] * PT_LSB_GEV, eta=table[:, 1] * ANGLE_LSB, phi=table[:, 2] * ANGLE_LSB,
                eta_step=table[:, 1], phi_step=table[:, 2], region=table[:, 3], position=table[:, 4])


# Distances are taken in angle steps. Every coordinate is a whole number of
# steps, so a candidate exactly on the cone edge is decided exactly, which a
# difference of radians rounded twice does not ensure.
def delta_r2(kept, seed):
    delta_eta = (kept.eta_step - kept.eta_step[seed]).astype(float)
    delta_phi = np.mod(kept.phi_step - kept.phi_step[seed] + 720, 1440).astype(float) - 720.0
    return delta_eta ** 2 + delta_phi ** 2


def iterative_cone(kept, config):
    """Jets of the iterative seeded cone as dictionaries, in the order they are made."""
    radius2 = float(config.cone_r2)
    seed_min = config.seed_pt_min * PT_LSB_GEV
    remaining = np.ones(kept.pt.size, dtype=bool)
    jets = []
    while len(jets) < JETS:
        eligible = np.flatnonzero(remaining & (kept.pt >= seed_min))
        if eligible.size == 0:
            break
        seed = int(eligible[0])
        members = np.flatnonzero(remaining & (delta_r2(kept, seed) < radius2))
        remaining[members] = False
        jets.append({
            "seed": len(jets),
            "pt": float(kept.pt[members].sum()),
            "eta": float(kept.eta[seed]),
            "phi": float(kept.phi[seed]),
            "eta_step": int(kept.eta_step[seed]),
            "phi_step": int(kept.phi_step[seed]),
            "constituents": int(members.size),
        })
    return jets


def missing(pt, phi):
    """Magnitude in GeV and angle in degrees (0 to 360) of the negative vector sum."""
    x = -float(np.sum(pt * np.cos(phi)))
    y = -float(np.sum(pt * np.sin(phi)))
    magnitude = math.hypot(x, y)
    angle = math.degrees(math.atan2(y, x)) % 360.0 if magnitude > 0.0 else 0.0
    return magnitude, angle


@dataclass
class FloatResult:
    jets: list
    met: float
    met_angle: float
    mht: float
    mht_angle: float
    scalar_sum: float
    ht: float
    kept: int


def event_sums(frames, offsets, config):
    kept = kept_candidates(frames, offsets, config)
    jets = iterative_cone(kept, config)
    selected = [jet for jet in jets
                if jet["pt"] >= config.ht_jet_pt_min * PT_LSB_GEV and abs(jet["eta"]) <= config.ht_eta_max * ANGLE_LSB]
    met, met_angle = missing(kept.pt, kept.phi)
    mht, mht_angle = missing(np.array([jet["pt"] for jet in selected]), np.array([jet["phi"] for jet in selected]))
    return FloatResult(jets=jets, met=met, met_angle=met_angle, mht=mht, mht_angle=mht_angle,
                       scalar_sum=float(kept.pt.sum()), ht=float(sum(jet["pt"] for jet in selected)),
                       kept=int(kept.pt.size))


def within(integer_gev, float_gev):
    """MET and MHT tolerance: 1 GeV or 1%, the larger."""
    return abs(integer_gev - float_gev) <= max(1.0, 0.01 * float_gev)


def angle_difference(first, second):
    return abs((first - second + 180.0) % 360.0 - 180.0)
