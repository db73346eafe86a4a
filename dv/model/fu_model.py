# =============================================================================
# fu_model.py
# Bit-exact transaction-level model of Fusilier-PF
# =============================================================================

import heapq
from dataclasses import dataclass, field

from fu_block_model import id_older, signed  # noqa: F401

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------

LATENCY                 = 296
EVENT_SPACING           = 63
LATCH_DELAY             = 3
RECIPROCAL_SHIFT        = 11
EM_BASE                 = 20
FORWARD_REFERENCE_LIMIT = 30
TRACK_SUM_MAX           = 262143
PUPPI_SUM_MAX           = 16777215
DR2_DELTA_MAX           = 127
CHARGED_WEIGHT          = 255
DROPS_MAX               = 255
RESET_STAGES            = 2

LINKS = ("track", "hadronic", "em", "muon", "vertex")

BARREL   = 0
ENDCAP   = 1
FORWARD  = 2
RESERVED = 3

MODE_LINKS = {
    BARREL:   ("track", "hadronic", "em", "muon", "vertex"),
    ENDCAP:   ("track", "hadronic", "vertex"),
    FORWARD:  ("hadronic", "em", "vertex"),
    RESERVED: ("vertex",),
}

CHARGED_HADRON = 0
ELECTRON       = 1
MUON           = 2
PHOTON         = 3
NEUTRAL_HADRON = 4

FLAG_CAPACITY        = 0
FLAG_RANGE           = 1
FLAG_FRAMING         = 2
FLAG_MODE            = 3
FLAG_DISCARD         = 4
FLAG_NO_VERTEX       = 5
FLAG_NEUTRAL_TRUNC   = 6
FLAG_CANDIDATE_TRUNC = 7
FLAG_PUPPI_SATURATE  = 8
FLAG_OUTPUT_DROP     = 9
FLAG_OUTPUT_STALL    = 10
STICKY_BITS          = 11
HEADER_FLAG_MASK     = 0x1FF

FLAG_NAMES = ("CAPACITY", "RANGE", "FRAMING", "MODE", "DISCARD", "NO_VERTEX",
              "NEUTRAL_TRUNC", "CANDIDATE_TRUNC", "PUPPI_SATURATE",
              "OUTPUT_DROP", "OUTPUT_STALL")

# An input word is range-checked with the bank active this many cycles later
CONVERSION_DELAY     = 2

# A sticky bit rises at the edge that ends its cause cycle plus these
STICKY_DELAY_FRAMING = 3
STICKY_DELAY_OBJECT  = 4
STICKY_DELAY_CLOSE   = 3
STICKY_DELAY_OUTPUT  = 1
STICKY_DELAY_EVENT   = {
    FLAG_NO_VERTEX:       45,
    FLAG_NEUTRAL_TRUNC:   120,
    FLAG_CANDIDATE_TRUNC: 244,
}

# PUPPI_SATURATE rises with the last neutral weight, at this plus PAIR_UNITS
STICKY_DELAY_PUPPI   = 205

LOG2_TABLE = (
    0, 1, 3, 4, 6, 7, 8, 10, 11, 12, 13, 15, 16, 17, 18, 19,
    21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 34, 35, 35, 36,
    37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, 47, 48, 49, 50, 51,
    52, 52, 53, 54, 55, 56, 56, 57, 58, 59, 60, 60, 61, 62, 63, 63,
)

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------

CONTROL       = 0x0000
STATUS        = 0x0004
STICKY        = 0x0008
IRQ_ENABLE    = 0x000C
EVENT_COUNT   = 0x0010
DROP_COUNT    = 0x0014
DISCARD_COUNT = 0x0018
CONFIG_ID     = 0x001C

BANK_BASE     = (0x4000, 0x8000)
BANK_SPAN     = 0x4000

TRACK_OFFSET    = 0x000
HADRONIC_OFFSET = 0x004
EM_OFFSET       = 0x008
MUON_OFFSET     = 0x00C
ETA_GEOMETRY    = 0x010
PHI_GEOMETRY    = 0x014
SLACK           = 0x018

MODE_BLOCK_BASE   = 0x100
MODE_BLOCK_STRIDE = 0x40
LINK_CUT          = 0x00
TRACK_SELECT      = 0x04
RESOLUTION        = 0x08
ETA_BAND          = 0x0C
Z0_CUT_LOW        = 0x10
Z0_CUT_HIGH       = 0x14
PUPPI_CONE        = 0x18
LOGISTIC_INDEX    = 0x1C
WEIGHTED_PT_MIN   = 0x20

GAIN_BASE        = 0x0400
GAIN_ENTRIES     = 64
GAIN_MASK        = 0x3FF
GAIN_STROBES     = 0x3
LOGISTIC_BASE    = 0x1000
LOGISTIC_ENTRIES = 1024
LOGISTIC_MASK    = 0xFF
LOGISTIC_STROBES = 0x1

BANK_REGISTER_MASKS = {
    TRACK_OFFSET:    0x07FF07FF,
    HADRONIC_OFFSET: 0x07FF07FF,
    EM_OFFSET:       0x07FF07FF,
    MUON_OFFSET:     0x07FF07FF,
    ETA_GEOMETRY:    0x01FF01FF,
    PHI_GEOMETRY:    0x01FF01FF,
    SLACK:           0x0000003F,
}

MODE_REGISTER_MASKS = {
    LINK_CUT:        0x3FFF3FFF,
    TRACK_SELECT:    0x0000010F,
    RESOLUTION:      0xFFFFFFFF,
    ETA_BAND:        0x03FF03FF,
    Z0_CUT_LOW:      0x03FF03FF,
    Z0_CUT_HIGH:     0x000003FF,
    PUPPI_CONE:      0x00003FFF,
    LOGISTIC_INDEX:  0x000307FF,
    WEIGHTED_PT_MIN: 0x0000FFFF,
}

for _mode in range(3):
    for _offset, _mask in MODE_REGISTER_MASKS.items():
        BANK_REGISTER_MASKS[MODE_BLOCK_BASE + MODE_BLOCK_STRIDE * _mode + _offset] = _mask

LINK_OFFSET_REGISTER = {
    "track":    TRACK_OFFSET,
    "hadronic": HADRONIC_OFFSET,
    "em":       EM_OFFSET,
    "muon":     MUON_OFFSET,
}

RESERVED_MASKS = {
    "track":    ((1 << 63) - 1) & ~((1 << 50) - 1),
    "hadronic": ((1 << 63) - 1) & ~((1 << 37) - 1),
    "em":       ((1 << 63) - 1) & ~((1 << 36) - 1),
    "muon":     ((1 << 63) - 1) & ~((1 << 37) - 1),
    "vertex":   ((1 << 63) - 1) & ~((1 << 27) - 1),
}


# -----------------------------------------------------------------------------
# Arithmetic helpers
# -----------------------------------------------------------------------------

def msb(value):
    """Index of the highest set bit of a positive integer."""
    return value.bit_length() - 1


def saturate_delta(value):
    return max(-DR2_DELTA_MAX, min(DR2_DELTA_MAX, value))


def delta_r2(eta_a, phi_a, eta_b, phi_b):
    """dR2 of two region-local positions with deltas clamped to +-127."""
    delta_eta = saturate_delta(eta_a - eta_b)
    delta_phi = saturate_delta(phi_a - phi_b)
    return delta_eta * delta_eta + delta_phi * delta_phi


def wrap_phi(value):
    """Single phi wrap of a converted coordinate into [-720, 720)."""
    if value >= 720:
        return value - 1440
    if value < -720:
        return value + 1440
    return value


class UnknownTableEntry(Exception):
    """The datapath read a table entry that was never written since power-up."""


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------

@dataclass
class ModeConfig:
    cluster_cut: int = 0
    muon_cut: int = 0
    quality_min: int = 0
    vertex_select: int = 0
    res_hadronic: int = 0
    res_em: int = 0
    eta_edge0: int = 0
    eta_edge1: int = 0
    z0_cut: tuple = (0, 0, 0)
    cone: int = 0
    logistic_base: int = 0
    logistic_shift: int = 0
    weighted_pt_min: int = 0


@dataclass
class EventConfig:
    """Decoded view of one configuration bank, as the datapath reads it."""
    offsets: dict = field(default_factory=lambda: {link: (0, 0) for link in LINK_OFFSET_REGISTER})
    eta_core: int = 0
    eta_margin: int = 0
    phi_core: int = 0
    phi_margin: int = 0
    slack: int = 0
    modes: list = field(default_factory=lambda: [ModeConfig() for _ in range(3)])
    gain: list = field(default_factory=lambda: [None] * GAIN_ENTRIES)
    logistic: list = field(default_factory=lambda: [None] * LOGISTIC_ENTRIES)

    @classmethod
    def from_bank(cls, registers, gain, logistic):
        config = cls()
        for link, offset in LINK_OFFSET_REGISTER.items():
            value = registers[offset]
            config.offsets[link] = (signed(value, 11), signed(value >> 16, 11))
        config.eta_core = registers[ETA_GEOMETRY] & 0x1FF
        config.eta_margin = (registers[ETA_GEOMETRY] >> 16) & 0x1FF
        config.phi_core = registers[PHI_GEOMETRY] & 0x1FF
        config.phi_margin = (registers[PHI_GEOMETRY] >> 16) & 0x1FF
        config.slack = registers[SLACK] & 0x3F
        for mode in range(3):
            base = MODE_BLOCK_BASE + MODE_BLOCK_STRIDE * mode

            def reg(offset):
                return registers[base + offset]

            config.modes[mode] = ModeConfig(
                cluster_cut=reg(LINK_CUT) & 0x3FFF,
                muon_cut=(reg(LINK_CUT) >> 16) & 0x3FFF,
                quality_min=reg(TRACK_SELECT) & 0xF,
                vertex_select=(reg(TRACK_SELECT) >> 8) & 1,
                res_hadronic=reg(RESOLUTION) & 0xFFFF,
                res_em=(reg(RESOLUTION) >> 16) & 0xFFFF,
                eta_edge0=signed(reg(ETA_BAND), 10),
                eta_edge1=signed(reg(ETA_BAND) >> 16, 10),
                z0_cut=(reg(Z0_CUT_LOW) & 0x3FF, (reg(Z0_CUT_LOW) >> 16) & 0x3FF, reg(Z0_CUT_HIGH) & 0x3FF),
                cone=reg(PUPPI_CONE) & 0x3FFF,
                logistic_base=reg(LOGISTIC_INDEX) & 0x7FF,
                logistic_shift=(reg(LOGISTIC_INDEX) >> 16) & 0x3,
                weighted_pt_min=reg(WEIGHTED_PT_MIN) & 0xFFFF,
            )
        config.gain = list(gain)
        config.logistic = list(logistic)
        return config


class Bank:
    """One configuration bank: registers reset to zero, tables kept over reset."""

    def __init__(self):
        self.registers = {}
        self.gain = [None] * GAIN_ENTRIES
        self.logistic = [None] * LOGISTIC_ENTRIES
        self.cached = None
        self.reset_registers()

    def reset_registers(self):
        self.registers = {offset: 0 for offset in BANK_REGISTER_MASKS}
        self.cached = None

    def write_register(self, offset, value):
        self.registers[offset] = value & BANK_REGISTER_MASKS[offset]
        self.cached = None

    def write_table(self, table, entry, value):
        getattr(self, table)[entry] = value
        self.cached = None

    def config(self):
        if self.cached is None:
            self.cached = EventConfig.from_bank(self.registers, self.gain, self.logistic)
        return self.cached


# -----------------------------------------------------------------------------
# Object words
# -----------------------------------------------------------------------------

@dataclass
class Object:
    link: str
    index: int = 0
    pt: int = 0
    eta: int = 0
    phi: int = 0
    overlap: bool = False
    z0: int = 0
    quality: int = 0
    em_flag: int = 0


@dataclass
class Vertex:
    z0: tuple = (0, 0)
    valid: tuple = (0, 0)


def in_span(value, core, margin):
    span = min(core + margin, 512)
    return -span <= value < span


def in_core(value, core):
    return -core <= value < core


def check_object(link, word, config):
    """Range-check and convert one object word.

    Returns (status, object) where status is "ok" or "range". A vertex word
    gives a Vertex, any other link an Object in region-local coordinates.
    """
    if word & RESERVED_MASKS[link]:
        return "range", None
    if link == "vertex":
        return "ok", Vertex(z0=(signed(word, 10), signed(word >> 16, 10)),
                            valid=((word >> 10) & 1, (word >> 26) & 1))
    pt = word & 0xFFFF
    raw_eta = (word >> 16) & 0x3FF
    raw_phi = (word >> 26) & 0x3FF
    if raw_eta == 0x200 or raw_phi == 0x200:
        return "range", None
    z0 = signed(word >> 36, 10)
    if link == "track" and ((word >> 36) & 0x3FF) == 0x200:
        return "range", None
    eta_offset, phi_offset = config.offsets[link]
    eta = signed(raw_eta, 10) + eta_offset
    phi = wrap_phi(signed(raw_phi, 10) + phi_offset)
    if not in_span(eta, config.eta_core, config.eta_margin):
        return "range", None
    if not in_span(phi, config.phi_core, config.phi_margin):
        return "range", None
    overlap = not (in_core(eta, config.eta_core) and in_core(phi, config.phi_core))
    obj = Object(link=link, pt=pt, eta=eta, phi=phi, overlap=overlap)
    if link == "track":
        obj.z0 = z0
        obj.quality = (word >> 46) & 0xF
    if link == "hadronic":
        obj.em_flag = (word >> 36) & 1
    return "ok", obj


def build_frame(link, words, config, capacity):
    """Objects kept from a frame's object words, and the CAPACITY/RANGE flags."""
    kept = []
    flags = 0
    for word in words:
        status, obj = check_object(link, word, config)
        if status == "range":
            flags |= 1 << FLAG_RANGE
        elif len(kept) >= capacity:
            flags |= 1 << FLAG_CAPACITY
        else:
            if isinstance(obj, Object):
                obj.index = len(kept)
            kept.append(obj)
    return kept, flags


# -----------------------------------------------------------------------------
# Linking
# -----------------------------------------------------------------------------

@dataclass
class TrackLink:
    cluster: int = None
    cluster_em: bool = False
    muon: int = None


def link_event(tracks, clusters, muons, cluster_cut, muon_cut):
    """Link tracks to clusters and muons to tracks.

    tracks:   list of (track_index, eta, phi) of the tracks that passed QUALITY_MIN
    clusters: list of (cluster_index, eta, phi, is_em) of the clusters the mode links to
    muons:    list of (muon_index, eta, phi), empty outside barrel mode
    Returns {track_index: TrackLink}. Each track takes the cluster of smallest
    dR2 within cluster_cut, lower cluster index on ties. Each muon takes the
    track of smallest dR2 within muon_cut, lower track index on ties. Muons
    that take one track are arbitrated by smallest dR2, then lower muon index.
    """
    result = {}
    for track_index, track_eta, track_phi in tracks:
        best = None
        for cluster_index, eta, phi, is_em in clusters:
            distance = delta_r2(track_eta, track_phi, eta, phi)
            if distance > cluster_cut:
                continue
            key = (distance, cluster_index)
            if best is None or key < best[0]:
                best = (key, cluster_index, is_em)
        link = TrackLink()
        if best is not None:
            link.cluster = best[1]
            link.cluster_em = bool(best[2])
        result[track_index] = link

    claims = {}
    for muon_index, muon_eta, muon_phi in muons:
        best = None
        for track_index, track_eta, track_phi in tracks:
            distance = delta_r2(track_eta, track_phi, muon_eta, muon_phi)
            if distance > muon_cut:
                continue
            key = (distance, track_index)
            if best is None or key < best:
                best = key
        if best is None:
            continue
        distance, track_index = best
        claim = (distance, muon_index)
        if track_index not in claims or claim < claims[track_index]:
            claims[track_index] = claim
    for track_index, (_, muon_index) in claims.items():
        result[track_index].muon = muon_index
    return result


# -----------------------------------------------------------------------------
# Calibration and neutrals
# -----------------------------------------------------------------------------

def cluster_track_sums(tracks, links):
    """Saturating pT sum per cluster index of the linked tracks that are not muon-linked.

    tracks: list of (track_index, pt); links: {track_index: TrackLink} from link_event.
    """
    sums = {}
    for track_index, pt in tracks:
        link = links[track_index]
        if link.cluster is None or link.muon is not None:
            continue
        sums[link.cluster] = min(TRACK_SUM_MAX, sums.get(link.cluster, 0) + pt)
    return sums


def gain_bin(raw):
    if raw < 16:
        return 0
    return min(7, msb(raw) - 3)


@dataclass
class Neutral:
    position: int
    pt: int
    eta: int
    phi: int
    overlap: bool
    is_em: bool
    number: int = 0


def neutral_rank_key(neutral):
    """Sort key, highest rank first: owned, then higher pT, then lower position."""
    return (1 if neutral.overlap else 0, -neutral.pt, neutral.position)


# -----------------------------------------------------------------------------
# PUPPI arithmetic
# -----------------------------------------------------------------------------

def reciprocal(distance):
    """2^20 over the centre of the bucket of max(dR2, 32), rounded."""
    d = max(distance, 32)
    exponent = msb(d)
    shift = exponent - 5
    mantissa = (d >> shift) & 31
    low = (32 + mantissa) << shift
    width = 1 << shift
    centre2 = 2 * low + width - 1
    return ((1 << 22) + centre2) // (2 * centre2)


def pair_term(reference_pt, distance):
    pt = min(reference_pt, 255)
    return (pt * pt * reciprocal(distance)) >> RECIPROCAL_SHIFT


def log2_fixed(total):
    """64 * log2 of a PUPPI sum with the six-bit mantissa table, 0 for 0."""
    if total == 0:
        return None
    exponent = msb(total)
    if exponent >= 6:
        mantissa = (total >> (exponent - 6)) & 63
    else:
        mantissa = (total << (6 - exponent)) & 63
    return 64 * exponent + LOG2_TABLE[mantissa]


def logistic_index(total, base, shift):
    value = log2_fixed(total)
    if value is None:
        return 0
    x = value - base
    if x < 0:
        return 0
    half = (1 << shift) >> 1
    return min((x + half) >> shift, 255)


@dataclass
class PuppiResult:
    total: int
    saturated: bool
    index: int
    weight: int


def puppi_weights(neutrals, references, cone, base, shift, logistic):
    """PUPPI weight of each neutral.

    neutrals:   list of (identity, eta, phi)
    references: list of (identity, pt, eta, phi); a reference never pairs with
                the neutral of the same identity (forward mode), use None for tracks
    cone:       CONE in dR2 units; base, shift: LOGISTIC_BASE and LOGISTIC_SHIFT
    logistic:   the 256 LOGISTIC entries of the event's mode (None where unwritten)
    Returns a list of PuppiResult in neutral order.
    """
    results = []
    for identity, eta, phi in neutrals:
        total = 0
        for reference_identity, reference_pt, reference_eta, reference_phi in references:
            if reference_identity is not None and reference_identity == identity:
                continue
            distance = delta_r2(eta, phi, reference_eta, reference_phi)
            if distance > cone:
                continue
            total += pair_term(reference_pt, distance)
        saturated = total > PUPPI_SUM_MAX
        total = min(total, PUPPI_SUM_MAX)
        index = logistic_index(total, base, shift)
        weight = logistic[index]
        if weight is None:
            raise UnknownTableEntry("LOGISTIC entry %d never written" % index)
        results.append(PuppiResult(total, saturated, index, weight))
    return results


# -----------------------------------------------------------------------------
# Candidates and output words
# -----------------------------------------------------------------------------

@dataclass
class Candidate:
    key: int
    index: int
    kind: int
    weight: int
    eta: int
    phi: int


def sort_keys(candidates, limit=32):
    """Candidates sorted by key descending, equal keys to the lower index.

    candidates: list of objects with `key` and `index` attributes (or (key, index)
    tuples). Returns (first `limit` in emission order, truncated flag).
    """
    def order(candidate):
        if isinstance(candidate, tuple):
            return (-candidate[0], candidate[1])
        return (-candidate.key, candidate.index)

    ordered = sorted(candidates, key=order)
    return ordered[:limit], len(ordered) > limit


def header_word(event_id, mode, bank, count, flags, drops):
    return ((1 << 63)
            | (min(drops, DROPS_MAX) << 34)
            | ((flags & HEADER_FLAG_MASK) << 25)
            | (count << 19)
            | (bank << 18)
            | (mode << 16)
            | (event_id & 0xFFFF))


def candidate_word(candidate):
    return ((candidate.index << 47)
            | (candidate.kind << 44)
            | (candidate.weight << 36)
            | ((candidate.phi & 0x3FF) << 26)
            | ((candidate.eta & 0x3FF) << 16)
            | (candidate.key & 0xFFFF))


# -----------------------------------------------------------------------------
# Event computation
# -----------------------------------------------------------------------------

@dataclass
class Sizes:
    tracks: int = 30
    hadronic: int = 20
    em: int = 15
    muons: int = 4
    pair_units: int = 16
    # Linker lanes change timing inside the slot, never a result
    link_lanes: int = 20
    candidates: int = 32

    @property
    def neutral_limit(self):
        """Kept neutrals, one per pair unit in each of the two PUPPI passes."""
        return 2 * self.pair_units

    def event_sticky_delays(self):
        """Close-to-rise delay of each event error at this build."""
        delays = dict(STICKY_DELAY_EVENT)
        delays[FLAG_PUPPI_SATURATE] = STICKY_DELAY_PUPPI + self.pair_units
        return delays

    def capacity(self, link):
        return {"track": self.tracks, "hadronic": self.hadronic, "em": self.em,
                "muon": self.muons, "vertex": 1}[link]


@dataclass
class EventResult:
    event_id: int
    mode: int
    bank: int
    flags: int
    candidates: list
    words: list = field(default_factory=list)
    neutrals: list = field(default_factory=list)
    weights: list = field(default_factory=list)

    @property
    def count(self):
        return len(self.candidates)

    def output_words(self, drops):
        """Header plus candidate words with the drops field filled in."""
        words = [header_word(self.event_id, self.mode, self.bank, self.count, self.flags, drops)]
        words.extend(candidate_word(candidate) for candidate in self.candidates)
        return words


def compute_event(event_id, mode, frames, config, sizes, bank=0, carried_flags=0):
    """Output of one accepted event.

    frames: {link: list of raw object words} of the five closed frames
    config: EventConfig of the event's bank; sizes: Sizes of the build
    carried_flags: FRAMING and DISCARD flags carried to this event
    """
    flags = carried_flags
    objects = {}
    for link in LINKS:
        kept, frame_flags = build_frame(link, frames.get(link, []), config, sizes.capacity(link))
        objects[link] = kept
        flags |= frame_flags
    if mode == RESERVED:
        flags |= 1 << FLAG_MODE
        vertex = objects["vertex"][0] if objects["vertex"] else Vertex()
        if not any(vertex.valid):
            flags |= 1 << FLAG_NO_VERTEX
        return EventResult(event_id, mode, bank, flags, [])

    used = MODE_LINKS[mode]
    mode_config = config.modes[mode]
    tracks = objects["track"] if "track" in used else []
    hadronic = objects["hadronic"]
    em = objects["em"] if "em" in used else []
    muons = objects["muon"] if "muon" in used else []
    vertex = objects["vertex"][0] if objects["vertex"] else Vertex()

    tracks = [track for track in tracks if track.quality >= mode_config.quality_min]

    clusters = []
    for obj in hadronic:
        is_em = mode == ENDCAP and obj.em_flag == 1
        clusters.append((obj.index, obj, is_em))
    for obj in em:
        clusters.append((EM_BASE + obj.index, obj, True))

    # Linking
    if mode in (BARREL, ENDCAP):
        links = link_event([(t.index, t.eta, t.phi) for t in tracks],
                           [(index, obj.eta, obj.phi, is_em) for index, obj, is_em in clusters],
                           [(m.index, m.eta, m.phi) for m in muons],
                           mode_config.cluster_cut, mode_config.muon_cut)
    else:
        links = {}

    # Cluster sums
    sums = cluster_track_sums([(t.index, t.pt) for t in tracks], links)

    # Neutrals
    neutral_list = []
    for cluster_index, obj, is_em in clusters:
        raw = obj.pt
        entry = mode * 16 + (8 if is_em else 0) + gain_bin(raw)
        gain = config.gain[entry]
        if gain is None:
            raise UnknownTableEntry("GAIN entry %d never written" % entry)
        calibrated = (raw * gain) >> 8
        resolution = mode_config.res_em if is_em else mode_config.res_hadronic
        track_sum = sums.get(cluster_index, 0)
        if calibrated > track_sum + resolution:
            neutral_list.append(Neutral(position=len(neutral_list),
                                        pt=min(calibrated - track_sum, raw),
                                        eta=obj.eta, phi=obj.phi,
                                        overlap=obj.overlap, is_em=is_em))
    if len(neutral_list) > sizes.neutral_limit:
        flags |= 1 << FLAG_NEUTRAL_TRUNC
        keep = set(n.position for n in sorted(neutral_list, key=neutral_rank_key)[:sizes.neutral_limit])
        neutral_list = [n for n in neutral_list if n.position in keep]
    for number, neutral in enumerate(neutral_list):
        neutral.number = number

    # Vertex association
    primary = {}
    chosen = None
    select = mode_config.vertex_select
    if vertex.valid[select]:
        chosen = vertex.z0[select]
    elif vertex.valid[1 - select]:
        chosen = vertex.z0[1 - select]
    if chosen is None:
        flags |= 1 << FLAG_NO_VERTEX
    for track in tracks:
        if chosen is None:
            primary[track.index] = True
            continue
        if track.eta < mode_config.eta_edge0:
            band = 0
        elif track.eta < mode_config.eta_edge1:
            band = 1
        else:
            band = 2
        primary[track.index] = abs(track.z0 - chosen) <= mode_config.z0_cut[band]

    # PUPPI
    if mode == FORWARD:
        ranked = sorted(neutral_list, key=neutral_rank_key)
        excluded = max(0, len(neutral_list) - FORWARD_REFERENCE_LIMIT)
        keep = set(n.number for n in ranked[:len(ranked) - excluded])
        references = [(n.number, n.pt, n.eta, n.phi) for n in neutral_list if n.number in keep]
    else:
        references = [(None, t.pt, t.eta, t.phi) for t in tracks if primary[t.index]]
    logistic = config.logistic[mode * 256:(mode + 1) * 256]
    weights = puppi_weights([(n.number, n.eta, n.phi) for n in neutral_list], references,
                            mode_config.cone, mode_config.logistic_base,
                            mode_config.logistic_shift, logistic)
    if any(result.saturated for result in weights):
        flags |= 1 << FLAG_PUPPI_SATURATE

    # Candidates
    candidates = []
    for track in tracks:
        if not primary[track.index] or track.overlap:
            continue
        link = links[track.index]
        if link.muon is not None:
            kind = MUON
        elif link.cluster is not None and link.cluster_em:
            kind = ELECTRON
        else:
            kind = CHARGED_HADRON
        candidates.append(Candidate(track.pt, track.index, kind, CHARGED_WEIGHT, track.eta, track.phi))
    for neutral, result in zip(neutral_list, weights):
        if neutral.overlap:
            continue
        weighted = (neutral.pt * result.weight) >> 8
        if weighted < mode_config.weighted_pt_min:
            continue
        kind = PHOTON if neutral.is_em else NEUTRAL_HADRON
        candidates.append(Candidate(weighted, 32 + neutral.number, kind, result.weight, neutral.eta, neutral.phi))
    emitted, truncated = sort_keys(candidates, sizes.candidates)
    if truncated:
        flags |= 1 << FLAG_CANDIDATE_TRUNC
    return EventResult(event_id, mode, bank, flags, emitted, neutrals=neutral_list, weights=weights)


# -----------------------------------------------------------------------------
# Cycle model
# -----------------------------------------------------------------------------

@dataclass
class Frame:
    link: str
    event_id: int
    mode: int
    start: int
    words: list = field(default_factory=list)
    kept_at_arrival: int = 0


@dataclass
class EventRecord:
    """One close seen by the model and what became of it."""
    event_id: int
    close: int
    fate: str = "pending"
    mode: int = 0
    bank: int = 0
    result: EventResult = None
    error: str = None
    schedule: int = 0
    slack: int = 0
    words: list = None
    pointer: int = 0
    stall: int = 0
    present: int = None
    handshakes: list = field(default_factory=list)
    end: int = None


@dataclass
class ApbExpect:
    """Expected completion of one APB transfer."""
    write: bool
    address: int
    data: int = 0
    dont_care: int = 0
    error: int = 0
    observe: object = None


class LinkTracker:
    SYNC = 0
    IDLE = 1
    OPEN = 2

    def __init__(self):
        self.state = LinkTracker.SYNC
        self.open = None
        self.pending = None


class FuModel:
    """Cycle-aware model of fu_top, stepped one clock edge at a time."""

    def __init__(self, sizes=None):
        self.sizes = sizes or Sizes()
        self.banks = [Bank(), Bank()]
        self.events = []
        self.tready = 0
        self.rst_n = 0
        self.rst_n_changes = []
        self.in_reset = True
        self.wakes = []
        self.last_tvalid_edge = None
        self.reset_state(0)

    # Reset
    def reset_state(self, cycle):
        for bank in self.banks:
            bank.reset_registers()
        for record in getattr(self, "in_flight", []):
            if record.fate == "pending":
                record.fate = "reset"
                record.end = cycle
        for _, record, _, _, _ in getattr(self, "latches", []):
            if record.fate == "pending":
                record.fate = "reset"
                record.end = cycle
        self.enable = 0
        self.swap_pending = 0
        self.active_bank = 0
        self.irq_enable = 0
        self.event_count = 0
        self.drop_count = 0
        self.discard_count = 0
        self.sticky = 0
        self.sticky_sets = {}
        self.arrivals = []
        self.links = {link: LinkTracker() for link in LINKS}
        self.carried_flags = 0
        self.last_close = None
        self.in_flight = []
        self.retiring = []
        self.latches = []
        self.queue = []
        self.current = None
        self.drops = 0
        self.last_tvalid_edge = None

    def set_rst_n(self, cycle, value):
        """rst_n as sampled at edge `cycle`, low before the first sample."""
        if value == self.rst_n:
            return
        self.rst_n = value
        self.rst_n_changes.append((cycle, value))
        for stage in range(1, RESET_STAGES + 1):
            self.wake(cycle + stage)

    def rst_n_at(self, cycle):
        value = 0
        for change, level in self.rst_n_changes:
            if change > cycle:
                break
            value = level
        return value

    def working_edge(self, cycle):
        """True when the state after edge `cycle` is not the reset state.

        Both edges of rst_n pass the synchronizer's stages, so the flops leave
        reset at the first edge whose two previous edges sampled rst_n high,
        and are cleared with the edge after the first one that samples it low.
        """
        return all(self.rst_n_at(cycle - stage) for stage in range(1, RESET_STAGES + 1))

    # Scheduling of check points
    def wake(self, cycle):
        heapq.heappush(self.wakes, cycle)

    def next_wake(self, cycle):
        """First cycle after `cycle` at which the model must be stepped."""
        candidates = []
        while self.wakes and self.wakes[0] <= cycle:
            heapq.heappop(self.wakes)
        if self.wakes:
            candidates.append(self.wakes[0])
        if not self.in_reset:
            if self.current is not None:
                candidates.append(cycle + 1)
            for record in self.queue:
                candidates.append(max(cycle + 1, record.schedule))
                candidates.append(max(cycle + 1, record.schedule + record.slack))
        return min(candidates) if candidates else None

    # Sticky bits and interrupt
    def set_sticky(self, bit, edge):
        """The sticky bit rises at the clock edge that ends cycle `edge`."""
        self.sticky_sets[edge] = self.sticky_sets.get(edge, 0) | (1 << bit)
        self.wake(edge)
        self.wake(edge + 1)

    def sticky_rise(self, last_edge):
        """Takes every set due at edges up to `last_edge` into STICKY."""
        for edge in [edge for edge in self.sticky_sets if edge <= last_edge]:
            self.sticky |= self.sticky_sets.pop(edge)

    def sticky_value(self, cycle):
        """STICKY as sampled by a read decided in `cycle`."""
        self.sticky_rise(cycle - 1)
        return self.sticky

    def irq_value(self, cycle):
        """irq as sampled at the edge that ends `cycle`."""
        return int(self.sticky_value(cycle) & self.irq_enable != 0)

    # Bank state
    def busy(self, bank):
        return any(record.bank == bank for record in self.in_flight)

    def idle(self):
        """Disabled, no event in flight and no accepted close waiting for its latch."""
        closing = any(not discarded for _, _, _, _, discarded in self.latches)
        return not self.enable and not self.in_flight and not closing

    def writable(self, bank):
        if self.idle():
            return True
        return bank != self.active_bank and not self.busy(bank) and not self.swap_pending

    def status_value(self):
        return (self.active_bank
                | (self.swap_pending << 1)
                | (int(self.busy(0)) << 2)
                | (int(self.busy(1)) << 3)
                | (int(not self.in_flight) << 4))

    # APB
    def apb_access(self, cycle, write, address, data, strobes):
        """Expected response of an APB transfer decided in `cycle`, and its write."""
        expect = ApbExpect(write=write, address=address)
        action = None
        if address & 3:
            expect.error = 1
            return expect, None
        if address < 0x20:
            if write:
                action = ("control", address, data, strobes, self.idle())
            elif address == CONTROL:
                expect.data = self.enable | (self.swap_pending << 1)
            elif address == STATUS:
                expect.data = self.status_value()
            elif address == STICKY:
                expect.data = self.sticky_value(cycle)
            elif address == IRQ_ENABLE:
                expect.data = self.irq_enable
            elif address == EVENT_COUNT:
                expect.data = self.event_count
            elif address == DROP_COUNT:
                expect.data = self.drop_count
            elif address == DISCARD_COUNT:
                expect.data = self.discard_count
            elif address == CONFIG_ID:
                expect.data = (self.sizes.tracks | (self.sizes.hadronic << 8)
                               | (self.sizes.em << 16) | (self.sizes.muons << 24))
            return expect, action
        for bank_number, base in enumerate(BANK_BASE):
            if base <= address < base + BANK_SPAN:
                return self.bank_access(cycle, bank_number, address - base, write, data, strobes, expect)
        expect.error = 1
        return expect, None

    def bank_access(self, cycle, bank_number, offset, write, data, strobes, expect):
        bank = self.banks[bank_number]
        if offset in BANK_REGISTER_MASKS:
            if not write:
                expect.data = bank.registers[offset]
                return expect, None
            if not self.writable(bank_number):
                expect.error = 1
                return expect, None
            return expect, ("bank", bank_number, offset, data, strobes)
        for base, entries, mask, needed, table in ((GAIN_BASE, GAIN_ENTRIES, GAIN_MASK, GAIN_STROBES, "gain"),
                                                    (LOGISTIC_BASE, LOGISTIC_ENTRIES, LOGISTIC_MASK,
                                                     LOGISTIC_STROBES, "logistic")):
            if base <= offset < base + 4 * entries:
                entry = (offset - base) >> 2
                contents = getattr(bank, table)
                if not write:
                    if self.busy(bank_number):
                        expect.error = 1
                        return expect, None
                    if contents[entry] is None:
                        expect.dont_care = 0xFFFFFFFF

                        def learn(value, bank=bank, table=table, entry=entry, mask=mask):
                            if value & ~mask:
                                return
                            bank.write_table(table, entry, value)
                        expect.observe = learn
                    else:
                        expect.data = contents[entry]
                    return expect, None
                if not self.writable(bank_number) or (strobes & needed) != needed:
                    expect.error = 1
                    return expect, None
                return expect, ("table", bank_number, table, entry, data & mask)
        expect.error = 1
        return expect, None

    def apply_write(self, cycle, action):
        kind = action[0]
        if kind == "control":
            _, address, data, strobes, was_idle = action
            byte_mask = 0
            for byte in range(4):
                if (strobes >> byte) & 1:
                    byte_mask |= 0xFF << (8 * byte)
            data &= byte_mask
            if address == CONTROL and strobes & 1:
                if data & 2:
                    if was_idle:
                        self.active_bank ^= 1
                    else:
                        self.swap_pending = 1
                enable = data & 1
                if enable and not self.enable:
                    for tracker in self.links.values():
                        tracker.state = LinkTracker.SYNC
                        tracker.open = None
                        tracker.pending = None
                self.enable = enable
            elif address == STICKY:
                self.sticky_rise(cycle - 1)
                self.sticky &= ~data & ((1 << STICKY_BITS) - 1)
                self.wake(cycle + 1)
            elif address == IRQ_ENABLE:
                self.irq_enable = (self.irq_enable & ~byte_mask & 0x7FF) | (data & 0x7FF)
                self.wake(cycle + 1)
        elif kind == "bank":
            _, bank_number, offset, data, strobes = action
            registers = self.banks[bank_number].registers
            value = registers[offset]
            for byte in range(4):
                if (strobes >> byte) & 1:
                    value = (value & ~(0xFF << (8 * byte))) | (data & (0xFF << (8 * byte)))
            self.banks[bank_number].write_register(offset, value)
        elif kind == "table":
            _, bank_number, table, entry, value = action
            self.banks[bank_number].write_table(table, entry, value)

    # Output
    def retire(self, record, cycle, fate):
        """An event retires with the edge after its last word or its drop."""
        record.fate = fate
        record.end = cycle
        self.retiring.append((cycle + 1, record, fate))
        self.wake(cycle + 1)

    def retire_edge(self, cycle):
        due = [entry for entry in self.retiring if entry[0] == cycle]
        self.retiring = [entry for entry in self.retiring if entry[0] != cycle]
        for _, record, fate in due:
            if record in self.in_flight:
                self.in_flight.remove(record)
            if fate == "emitted":
                self.event_count = (self.event_count + 1) & 0xFFFFFFFF
            else:
                self.drop_count = (self.drop_count + 1) & 0xFFFFFFFF

    def output_edge(self, cycle):
        handshake = None
        present = None
        tvalid = False
        if self.current is None and self.queue and self.queue[0].schedule <= cycle:
            record = self.queue.pop(0)
            record.words = record.result.output_words(self.drops)
            self.drops = 0
            record.present = cycle
            self.current = record
            if self.last_tvalid_edge != cycle - 1:
                present = record.words[0]
        record = self.current
        if record is not None:
            tvalid = True
            self.last_tvalid_edge = cycle
            if self.tready:
                last = record.pointer == len(record.words) - 1
                handshake = (record.words[record.pointer], int(last), record)
                record.handshakes.append(cycle)
                record.pointer += 1
                if last:
                    self.current = None
                    self.retire(record, cycle, "emitted")
            else:
                record.stall += 1
                if record.stall == record.slack + 1:
                    self.set_sticky(FLAG_OUTPUT_STALL, cycle + STICKY_DELAY_OUTPUT)
        # Events resolve in close order, so only the oldest waiting one can drop.
        # The drop is taken at the edge that ends S + SLACK - 1 while the link
        # is still held, because the event can then no longer be presented by
        # S + SLACK.
        while (self.queue and self.current is not None
               and cycle >= self.queue[0].schedule + self.queue[0].slack - 1):
            waiting = self.queue.pop(0)
            self.drops += 1
            self.set_sticky(FLAG_OUTPUT_DROP, cycle + STICKY_DELAY_OUTPUT)
            self.retire(waiting, cycle, "dropped")
        return handshake, tvalid, present

    # Input framing
    def arrival_check(self, cycle, link, frame, word):
        self.arrivals.append((cycle, link, frame, word))
        self.wake(cycle + CONVERSION_DELAY)

    def arrival_edge(self, cycle):
        """Checks of the words of cycle - 2, with the bank active in this cycle.

        These checks set CAPACITY and RANGE only. The flags of an accepted
        event are computed again from its frames with the event's bank.
        """
        config = self.banks[self.active_bank].config()
        due = [entry for entry in self.arrivals if entry[0] + CONVERSION_DELAY <= cycle]
        self.arrivals = [entry for entry in self.arrivals if entry[0] + CONVERSION_DELAY > cycle]
        for word_cycle, link, frame, word in due:
            status, _ = check_object(link, word, config)
            if status == "range":
                self.set_sticky(FLAG_RANGE, word_cycle + STICKY_DELAY_OBJECT)
            elif frame.kept_at_arrival >= self.sizes.capacity(link):
                self.set_sticky(FLAG_CAPACITY, word_cycle + STICKY_DELAY_OBJECT)
            else:
                frame.kept_at_arrival += 1

    def framing_error(self, cycle):
        self.set_sticky(FLAG_FRAMING, cycle + STICKY_DELAY_FRAMING)
        return 1 << FLAG_FRAMING

    def input_edge(self, cycle, words, enable):
        new_flags = 0
        effective = {}
        actions = {}
        for link in LINKS:
            tracker = self.links[link]
            effective[link] = tracker.pending
            if link not in words:
                continue
            tdata, tlast = words[link]
            if tdata >> 63:
                frame = Frame(link, tdata & 0xFFFF, (tdata >> 16) & 3, cycle)
                lost = tracker.state == LinkTracker.OPEN
                # A header replaces the link's pending frame in the same cycle,
                # so the replaced frame cannot complete a close.
                effective[link] = frame if tlast else None
                actions[link] = ("header", frame, tlast, lost)
            elif tracker.state == LinkTracker.OPEN:
                frame = tracker.open
                frame.words.append(tdata)
                self.arrival_check(cycle, link, frame, tdata)
                if tlast:
                    effective[link] = frame
                    actions[link] = ("complete", frame)

        close = False
        if enable and all(effective[link] is not None for link in LINKS):
            identities = set(effective[link].event_id for link in LINKS)
            close = len(identities) == 1

        for link in LINKS:
            tracker = self.links[link]
            action = actions.get(link)
            consumed = close and effective[link] is tracker.pending and tracker.pending is not None
            if consumed:
                tracker.pending = None
            if action is None:
                continue
            if action[0] == "complete":
                tracker.open = None
                tracker.state = LinkTracker.IDLE
                if not close:
                    if tracker.pending is not None:
                        new_flags |= self.framing_error(cycle)
                    tracker.pending = action[1]
                continue
            _, frame, tlast, lost = action
            if lost:
                new_flags |= self.framing_error(cycle)
                tracker.open = None
            if close and effective[link] is frame:
                tracker.state = LinkTracker.IDLE
                continue
            if tracker.pending is not None:
                new_flags |= self.framing_error(cycle)
                tracker.pending = None
            if tlast:
                tracker.pending = frame
                tracker.state = LinkTracker.IDLE
                tracker.open = None
            else:
                tracker.open = frame
                tracker.state = LinkTracker.OPEN

        if close:
            self.close_event(cycle, effective)

        pending = [self.links[link].pending for link in LINKS if self.links[link].pending is not None]
        for link in LINKS:
            frame = self.links[link].pending
            if frame is None:
                continue
            if any(id_older(frame.event_id, other.event_id) for other in pending):
                self.links[link].pending = None
                new_flags |= self.framing_error(cycle)
        self.carried_flags |= new_flags

    def close_event(self, cycle, frames):
        event_id = frames["vertex"].event_id
        record = EventRecord(event_id=event_id, close=cycle, mode=frames["vertex"].mode)
        self.events.append(record)
        raw = {link: frames[link].words for link in LINKS}
        if self.last_close is not None and cycle - self.last_close < EVENT_SPACING:
            record.fate = "discarded"
            record.end = cycle
            self.carried_flags |= 1 << FLAG_DISCARD
            self.set_sticky(FLAG_DISCARD, cycle + STICKY_DELAY_CLOSE)
            self.latches.append((cycle + LATCH_DELAY, record, raw, 0, True))
            self.wake(cycle + LATCH_DELAY)
            return
        self.last_close = cycle
        carried = self.carried_flags
        self.carried_flags = 0
        self.latches.append((cycle + LATCH_DELAY, record, raw, carried, False))
        self.wake(cycle + LATCH_DELAY)

    def bank_latch(self, cycle):
        """Close effects on the banks, taken at the edge that ends cycle C + 3."""
        due = [entry for entry in self.latches if entry[0] == cycle]
        self.latches = [entry for entry in self.latches if entry[0] != cycle]
        for _, record, raw, carried, discarded in due:
            if discarded:
                self.discard_count = (self.discard_count + 1) & 0xFFFFFFFF
                continue
            record.bank = self.active_bank
            config = self.banks[record.bank].config()
            try:
                record.result = compute_event(record.event_id, record.mode, raw, config,
                                              self.sizes, record.bank, carried)
            except UnknownTableEntry as error:
                record.error = str(error)
                record.fate = "unpredictable"
                record.end = cycle
            if record.result is not None:
                record.schedule = record.close + LATENCY - record.result.count
                record.slack = config.slack
                self.in_flight.append(record)
                self.queue.append(record)
                if (record.result.flags >> FLAG_MODE) & 1:
                    self.set_sticky(FLAG_MODE, record.close + STICKY_DELAY_CLOSE)
                for bit, delay in self.sizes.event_sticky_delays().items():
                    if (record.result.flags >> bit) & 1:
                        self.set_sticky(bit, record.close + delay)
            if self.swap_pending:
                self.active_bank ^= 1
                self.swap_pending = 0

    # One clock edge
    def edge(self, cycle, words, apb=None):
        """Step the model over clock edge `cycle`.

        words: {link: (tdata, tlast)} sampled with tvalid at this edge
        apb:   (write, address, data, strobes) of a transfer decided here, or None
        Returns (handshake, tvalid, present, apb_expect); handshake is
        (tdata, tlast, record) or None, apb_expect is None when in reset.
        """
        working = self.working_edge(cycle)
        if self.in_reset:
            if not working:
                return None, False, None, None
            self.in_reset = False
        expect = None
        action = None
        self.sticky_rise(cycle - 1)
        self.arrival_edge(cycle)
        if apb is not None:
            expect, action = self.apb_access(cycle, *apb)
        self.retire_edge(cycle)
        enable = self.enable
        handshake, tvalid, present = self.output_edge(cycle)
        self.bank_latch(cycle)
        self.input_edge(cycle, words, enable)
        if action is not None:
            self.apply_write(cycle, action)
        self.sticky_rise(cycle)
        if not working:
            # The outputs of this cycle come from the state before the edge, so
            # they are normal, but a transfer decided here cannot complete.
            self.reset_state(cycle)
            self.in_reset = True
            expect = None
        return handshake, tvalid, present, expect
