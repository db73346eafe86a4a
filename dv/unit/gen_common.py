# =============================================================================
# gen_common.py
# Shared packing helpers for the unit test generators
# =============================================================================

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import fu_model  # noqa: E402

# -----------------------------------------------------------------------------
# Sizes and layouts
# -----------------------------------------------------------------------------

TRACKS       = 30
HADRONIC     = 20
EM           = 15
MUONS        = 4
NEUTRALS     = HADRONIC + EM
PAIR_SLOTS   = 32
CANDIDATES   = 32
TRACK_STORE  = 32
EM_BASE      = 20

BARREL   = fu_model.BARREL
ENDCAP   = fu_model.ENDCAP
FORWARD  = fu_model.FORWARD
RESERVED = fu_model.RESERVED

CFG_WIDTH        = 604
CFG_MODE_LSB     = 130
CFG_MODE_WIDTH   = 158

MODE_FIELDS = {
    "cluster_cut":     (0, 14),
    "muon_cut":        (14, 14),
    "quality_min":     (28, 4),
    "vertex_select":   (32, 1),
    "res_hadronic":    (33, 16),
    "res_em":          (49, 16),
    "eta_edge0":       (65, 10),
    "eta_edge1":       (75, 10),
    "z0_cut0":         (85, 10),
    "z0_cut1":         (95, 10),
    "z0_cut2":         (105, 10),
    "cone":            (115, 14),
    "logistic_base":   (129, 11),
    "logistic_shift":  (140, 2),
    "weighted_pt_min": (142, 16),
}

DESC_FIELDS = {
    "event_id":       (0, 16),
    "mode":           (16, 2),
    "bank":           (18, 1),
    "slot4":          (19, 2),
    "slot3":          (21, 2),
    "vertex0_z":      (23, 10),
    "vertex0_valid":  (33, 1),
    "vertex1_z":      (34, 10),
    "vertex1_valid":  (44, 1),
    "track_count":    (45, 5),
    "hadronic_count": (50, 5),
    "em_count":       (55, 4),
    "muon_count":     (59, 3),
    "flags":          (62, 9),
}
DESC_WIDTH = 71

FLAG_NEUTRAL_TRUNC   = fu_model.FLAG_NEUTRAL_TRUNC
FLAG_CANDIDATE_TRUNC = fu_model.FLAG_CANDIDATE_TRUNC
FLAG_PUPPI_SATURATE  = fu_model.FLAG_PUPPI_SATURATE


def put(value, lsb, width, field_value):
    mask = ((1 << width) - 1) << lsb
    return (value & ~mask) | ((field_value & ((1 << width) - 1)) << lsb)


def pack_fields(layout, values, base=0):
    word = base
    for name, field_value in values.items():
        lsb, width = layout[name]
        word = put(word, lsb, width, field_value)
    return word


# -----------------------------------------------------------------------------
# Sizes from the command line
# -----------------------------------------------------------------------------

def add_sizes_argument(parser, names):
    parser.add_argument("--sizes", default="",
                        help="name and value pairs of %s, as in syn/reduced.mk" % ", ".join(names))


def parse_sizes(parser, text, names):
    """Values of the named parameters, other names left out."""
    words = text.split()
    if len(words) % 2:
        parser.error("--sizes needs name and value pairs")
    sizes = {}
    for name, value in zip(words[0::2], words[1::2]):
        if name not in names:
            continue
        if not value.isdigit():
            parser.error("--sizes: %s %s is not a whole number" % (name, value))
        sizes[name] = int(value)
    return sizes


# -----------------------------------------------------------------------------
# Configuration vector
# -----------------------------------------------------------------------------

def config_vector(rng, modes):
    """Random bank vector with the given per-mode fields written over it.

    modes: list of three dicts of MODE_FIELDS values
    """
    vector = rng.getrandbits(CFG_WIDTH)
    for mode, fields in enumerate(modes):
        lsb = CFG_MODE_LSB + CFG_MODE_WIDTH * mode
        block = (vector >> lsb) & ((1 << CFG_MODE_WIDTH) - 1)
        block = pack_fields(MODE_FIELDS, fields, block)
        vector = put(vector, lsb, CFG_MODE_WIDTH, block)
    return vector


def bank_configs(rng, bank_modes):
    """Configuration vectors of both banks, bank_modes[bank] as for config_vector."""
    return [config_vector(rng, bank_modes[bank]) for bank in range(2)]


# -----------------------------------------------------------------------------
# Descriptor
# -----------------------------------------------------------------------------

class SlotCounter:
    """SLOT4 and SLOT3 values of consecutive accepted events."""

    def __init__(self, rng):
        self.count = rng.randrange(12)

    def next(self):
        slots = (self.count % 4, self.count % 3)
        self.count += 1
        return slots


def descriptor(rng, slots, mode, bank, counts, flags=None):
    track_count, hadronic_count, em_count, muon_count = counts
    if flags is None:
        flags = rng.getrandbits(9) & ~((1 << FLAG_NEUTRAL_TRUNC) | (1 << FLAG_CANDIDATE_TRUNC)
                                       | (1 << FLAG_PUPPI_SATURATE))
    return pack_fields(DESC_FIELDS, {
        "event_id": rng.getrandbits(16),
        "mode": mode,
        "bank": bank,
        "slot4": slots[0],
        "slot3": slots[1],
        "vertex0_z": rng.getrandbits(10),
        "vertex0_valid": rng.getrandbits(1),
        "vertex1_z": rng.getrandbits(10),
        "vertex1_valid": rng.getrandbits(1),
        "track_count": track_count,
        "hadronic_count": hadronic_count,
        "em_count": em_count,
        "muon_count": muon_count,
        "flags": flags,
    })


def field(word, layout, name):
    lsb, width = layout[name]
    return (word >> lsb) & ((1 << width) - 1)


# -----------------------------------------------------------------------------
# Coordinates
# -----------------------------------------------------------------------------

ETA_LOW, ETA_HIGH = -512, 511
PHI_LOW, PHI_HIGH = -360, 359


def clamp(value, low, high):
    return max(low, min(high, value))


def near(rng, centre, spread, low, high):
    return clamp(centre + rng.randint(-spread, spread), low, high)


def coord_bits(value):
    return value & 0x3FF


# -----------------------------------------------------------------------------
# Case file writer
# -----------------------------------------------------------------------------

class CaseWriter:
    """Whitespace-separated hex tokens read by the testbench with %h."""

    def __init__(self, path):
        self.path = path
        self.tokens = []

    def value(self, *values):
        for item in values:
            self.tokens.append("%x" % item)

    def newline(self):
        self.tokens.append("\n")

    def close(self):
        directory = os.path.dirname(self.path)
        if directory:
            os.makedirs(directory, exist_ok=True)
        text = " ".join(self.tokens).replace(" \n ", "\n").replace(" \n", "\n")
        with open(self.path, "w") as handle:
            handle.write(text)
            if not text.endswith("\n"):
                handle.write("\n")


def seeded(seed):
    return random.Random(seed)
