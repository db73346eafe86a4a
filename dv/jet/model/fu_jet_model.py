# =============================================================================
# fu_jet_model.py
# Bit-exact cycle model of the jet engine
# =============================================================================

import math
import os
import sys
from dataclasses import dataclass, field

sys.path.append(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

# Shared rules, also exported under the block model's name
from fu_block_model import (ACCEPT_OFFSET, CLOSE_TAKE_OFFSET, CONFIG_ID, CONTROL,  # noqa: E402,F401
                            CONTROL_COMMIT, CONTROL_ENABLE, DISCARD_COUNT, EVENT_COUNT, EVENT_SPACING,
                            FLAG_CAPACITY, FLAG_DISCARD, FLAG_FRAMING, FLAG_RANGE, IRQ_ENABLE, LAST_EVENT,
                            RESET_RELEASE_EDGES, STATUS, STICKY, ApbExpect, BlockModel, id_older,
                            newest_pending_id, signed, strobe_mask)

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------

LATENCY      = 196
STORE_OFFSET = 3

JETS             = 10
SEED_EXAMINE     = 48
FRAME_CAPACITY   = 32
BANKS            = 4
TYPES            = 5
PT_MAXIMUM       = 65535
COORD_RESERVED   = 0x200
RESERVED_MASK    = ((1 << 10) - 1) << 53
PHI_STEPS        = 1440
PHI_HALF_TURN    = 720
PHI_QUADRANT     = 360
DELTA_LIMIT      = 128
CONE_R2_MINIMUM  = 1
CONE_R2_MAXIMUM  = 16129
PHI_OFFSET_MAX   = 1439

TRIG_ENTRIES     = 361
TRIG_ONE         = 32768
VECTOR_SHIFT     = 11
VECTOR_MINIMUM   = -(1 << 21)
VECTOR_MAXIMUM   = (1 << 21) - 1
CORDIC_STEPS     = 12
CORDIC_GAIN      = 39797
CORDIC_SHIFT     = 20
ANGLE_FRACTION   = 6

FLAG_ORDER       = 4
FLAG_REGION_FLAG = 5
FLAG_SEED_LIMIT  = 6
FLAG_SATURATE    = 7
FLAG_BITS        = 8
FLAG_MASK        = (1 << FLAG_BITS) - 1

FLAG_NAMES = ("CAPACITY", "RANGE", "FRAMING", "DISCARD", "ORDER", "REGION_FLAG", "SEED_LIMIT", "SATURATE")

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------

LAST_MET         = 0x024
LAST_HT          = 0x028
TYPE_MASK        = 0x040
CANDIDATE_PT_MIN = 0x044
SEED_PT_MIN      = 0x048
CONE_R2          = 0x04C
HT_JET_PT_MIN    = 0x050
HT_ETA_MAX       = 0x054
REGION_ENABLE    = 0x058
REGION_FLAG_MASK = 0x05C
REGION_OFFSET    = 0x080
ACTIVE_OFFSET    = 0x100

FIELD_RESET = {
    TYPE_MASK:        0x1F,
    CANDIDATE_PT_MIN: 0,
    SEED_PT_MIN:      0x14,
    CONE_R2:          8403,
    HT_JET_PT_MIN:    0x78,
    HT_ETA_MAX:       0x800,
    REGION_FLAG_MASK: 0x017,
}

FIELD_MASK = {
    TYPE_MASK:        0x1F,
    CANDIDATE_PT_MIN: 0xFFFF,
    SEED_PT_MIN:      0xFFFF,
    CONE_R2:          0x3FFF,
    HT_JET_PT_MIN:    0xFFFF,
    HT_ETA_MAX:       0xFFF,
    REGION_FLAG_MASK: 0x1FF,
}

OFFSET_MASK = 0xFFF | 0x7FF << 16

REGISTER_NAMES = {
    CONTROL: "CONTROL", STATUS: "STATUS", STICKY: "STICKY", IRQ_ENABLE: "IRQ_ENABLE",
    EVENT_COUNT: "EVENT_COUNT", DISCARD_COUNT: "DISCARD_COUNT", CONFIG_ID: "CONFIG_ID",
    LAST_EVENT: "LAST_EVENT", LAST_MET: "LAST_MET", LAST_HT: "LAST_HT",
    TYPE_MASK: "TYPE_MASK", CANDIDATE_PT_MIN: "CANDIDATE_PT_MIN", SEED_PT_MIN: "SEED_PT_MIN",
    CONE_R2: "CONE_R2", HT_JET_PT_MIN: "HT_JET_PT_MIN", HT_ETA_MAX: "HT_ETA_MAX",
    REGION_ENABLE: "REGION_ENABLE", REGION_FLAG_MASK: "REGION_FLAG_MASK",
    TYPE_MASK + ACTIVE_OFFSET: "ACTIVE_TYPE_MASK", CANDIDATE_PT_MIN + ACTIVE_OFFSET: "ACTIVE_CAND_PT_MIN",
    SEED_PT_MIN + ACTIVE_OFFSET: "ACTIVE_SEED_PT_MIN", CONE_R2 + ACTIVE_OFFSET: "ACTIVE_CONE_R2",
    HT_JET_PT_MIN + ACTIVE_OFFSET: "ACTIVE_HT_JET_PT_MIN", HT_ETA_MAX + ACTIVE_OFFSET: "ACTIVE_HT_ETA_MAX",
    REGION_ENABLE + ACTIVE_OFFSET: "ACTIVE_REGION_ENABLE", REGION_FLAG_MASK + ACTIVE_OFFSET: "ACTIVE_FLAG_MASK",
}


def register_name(address):
    if address in REGISTER_NAMES:
        return REGISTER_NAMES[address]
    for base, name in ((REGION_OFFSET, "REGION_OFFSET"), (REGION_OFFSET + ACTIVE_OFFSET, "ACTIVE_OFFSET")):
        if base <= address < base + 0x80 and address % 4 == 0:
            return "%s[%d]" % (name, (address - base) // 4)
    return "%04x" % address


# -----------------------------------------------------------------------------
# Sizes and configuration
# -----------------------------------------------------------------------------

@dataclass
class Sizes:
    regions: int = 18
    kept: int = 8


class Config:
    """One copy of the configuration fields, held as register values."""

    def __init__(self, regions, registers=None):
        self.regions = regions
        if registers is None:
            registers = dict(FIELD_RESET)
            registers[REGION_ENABLE] = (1 << regions) - 1
            for region in range(regions):
                registers[REGION_OFFSET + 4 * region] = 0
        self.registers = registers

    def copy(self):
        return Config(self.regions, dict(self.registers))

    def mask(self, address):
        if address == REGION_ENABLE:
            return (1 << self.regions) - 1
        if address in FIELD_MASK:
            return FIELD_MASK[address]
        return OFFSET_MASK

    @property
    def type_mask(self):
        return self.registers[TYPE_MASK]

    @property
    def candidate_pt_min(self):
        return self.registers[CANDIDATE_PT_MIN]

    @property
    def seed_pt_min(self):
        return self.registers[SEED_PT_MIN]

    @property
    def cone_r2(self):
        return self.registers[CONE_R2]

    @property
    def ht_jet_pt_min(self):
        return self.registers[HT_JET_PT_MIN]

    @property
    def ht_eta_max(self):
        return self.registers[HT_ETA_MAX]

    @property
    def region_enable(self):
        return self.registers[REGION_ENABLE]

    @property
    def region_flag_mask(self):
        return self.registers[REGION_FLAG_MASK]

    def eta_offset(self, region):
        return signed(self.registers[REGION_OFFSET + 4 * region], 12)

    def phi_offset(self, region):
        return (self.registers[REGION_OFFSET + 4 * region] >> 16) & 0x7FF

    def parameters(self):
        return EventParameters(self.seed_pt_min, self.cone_r2, self.ht_jet_pt_min, self.ht_eta_max)


@dataclass
class EventParameters:
    """The back-end fields that an event captures at its accept edge."""
    seed_pt_min: int = FIELD_RESET[SEED_PT_MIN]
    cone_r2: int = FIELD_RESET[CONE_R2]
    ht_jet_pt_min: int = FIELD_RESET[HT_JET_PT_MIN]
    ht_eta_max: int = FIELD_RESET[HT_ETA_MAX]


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------

def round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def trig_entry(index):
    return round_half_away(TRIG_ONE * math.cos(index * math.pi / PHI_HALF_TURN))


TRIG = tuple(trig_entry(index) for index in range(TRIG_ENTRIES))

CORDIC_ANGLES = tuple(round_half_away(math.atan(2.0 ** -step) * PHI_HALF_TURN / math.pi * 64)
                      for step in range(CORDIC_STEPS))


def cos_sin(phi):
    """Signed cosine and sine of a global phi from the quadrant table."""
    quadrant = phi // PHI_QUADRANT
    index = phi - PHI_QUADRANT * quadrant
    if quadrant == 0:
        return TRIG[index], TRIG[PHI_QUADRANT - index]
    if quadrant == 1:
        return -TRIG[PHI_QUADRANT - index], TRIG[index]
    if quadrant == 2:
        return -TRIG[index], -TRIG[PHI_QUADRANT - index]
    return TRIG[PHI_QUADRANT - index], -TRIG[index]


def in_cone(candidate_eta, candidate_phi, seed_eta, seed_phi, cone_r2):
    delta_eta = candidate_eta - seed_eta
    delta_phi = candidate_phi - seed_phi
    if delta_phi >= PHI_HALF_TURN:
        delta_phi -= PHI_STEPS
    elif delta_phi < -PHI_HALF_TURN:
        delta_phi += PHI_STEPS
    if abs(delta_eta) >= DELTA_LIMIT or abs(delta_phi) >= DELTA_LIMIT:
        return False
    return delta_eta * delta_eta + delta_phi * delta_phi < cone_r2


def missing_vector(objects):
    """Clamped X and Y of (pt, phi) pairs, and whether a component was clamped."""
    sum_x = sum_y = 0
    for pt, phi in objects:
        cosine, sine = cos_sin(phi)
        sum_x += pt * cosine
        sum_y += pt * sine
    components = []
    clamped = False
    for total in (sum_x, sum_y):
        value = (-total) >> VECTOR_SHIFT
        if value < VECTOR_MINIMUM or value > VECTOR_MAXIMUM:
            clamped = True
            value = max(VECTOR_MINIMUM, min(VECTOR_MAXIMUM, value))
        components.append(value)
    return components[0], components[1], clamped


def cordic(vector_x, vector_y):
    """Magnitude, angle and magnitude saturation of (X, Y) by the datasheet's CORDIC."""
    if vector_x == 0 and vector_y == 0:
        return 0, 0, False
    x, y, z = abs(vector_x), abs(vector_y), 0
    for step in range(CORDIC_STEPS):
        if y >= 0:
            x, y, z = x + (y >> step), y - (x >> step), z + CORDIC_ANGLES[step]
        else:
            x, y, z = x - (y >> step), y + (x >> step), z - CORDIC_ANGLES[step]
    magnitude = (x * CORDIC_GAIN + (1 << (CORDIC_SHIFT - 1))) >> CORDIC_SHIFT
    saturated = magnitude > PT_MAXIMUM
    magnitude = min(magnitude, PT_MAXIMUM)
    first = max(0, min(PHI_QUADRANT, (z + (1 << (ANGLE_FRACTION - 1))) >> ANGLE_FRACTION))
    if vector_x >= 0 and vector_y >= 0:
        angle = first
    elif vector_x < 0 and vector_y >= 0:
        angle = PHI_HALF_TURN - first
    elif vector_x < 0:
        angle = PHI_HALF_TURN + first
    else:
        angle = PHI_STEPS - first
    return magnitude, angle % PHI_STEPS, saturated


# -----------------------------------------------------------------------------
# Candidate words
# -----------------------------------------------------------------------------

@dataclass
class Candidate:
    pt: int
    eta: int
    phi: int
    kind: int
    region: int = 0
    position: int = 0


def out_of_range(word):
    return (word & RESERVED_MASK != 0 or ((word >> 44) & 0x7) >= TYPES
            or ((word >> 16) & 0x3FF) == COORD_RESERVED or ((word >> 26) & 0x3FF) == COORD_RESERVED)


def keep_candidate(word, region, position, config):
    """The kept candidate of an accepted word under config, or None when the keeping rule drops it."""
    pt = word & 0xFFFF
    kind = (word >> 44) & 0x7
    if not (config.type_mask >> kind) & 1 or pt < config.candidate_pt_min:
        return None
    eta = signed(signed((word >> 16) & 0x3FF, 10) + config.eta_offset(region), 12)
    phi = (signed((word >> 26) & 0x3FF, 10) + config.phi_offset(region)) % PHI_STEPS
    return Candidate(pt, eta, phi, kind, region, position)


# -----------------------------------------------------------------------------
# Event result
# -----------------------------------------------------------------------------

@dataclass
class Jet:
    seed: int
    pt: int
    exact_pt: int
    eta: int
    phi: int
    constituents: int
    members: list = field(default_factory=list)


@dataclass
class EventResult:
    kept: int = 0
    order: list = field(default_factory=list)
    seeds: list = field(default_factory=list)
    examined: int = 0
    seed_limit: bool = False
    jets: list = field(default_factory=list)
    sorted_jets: list = field(default_factory=list)
    met: tuple = (0, 0, 0, 0)
    mht: tuple = (0, 0, 0, 0)
    scalar_sum: int = 0
    ht: int = 0
    saturate: bool = False
    flags: int = 0


def examination_order(kept_by_region):
    """Head rule: the highest pT among the next candidates of every region, lowest region on a tie."""
    heads = [0] * len(kept_by_region)
    order = []
    total = sum(len(candidates) for candidates in kept_by_region)
    while len(order) < total:
        best = None
        for region, candidates in enumerate(kept_by_region):
            if heads[region] < len(candidates):
                if best is None or candidates[heads[region]].pt > kept_by_region[best][heads[best]].pt:
                    best = region
        order.append(kept_by_region[best][heads[best]])
        heads[best] += 1
    return order


def choose_seeds(order, parameters):
    """Seed indices into order, candidates examined and the SEED_LIMIT finding."""
    seeds = []
    examined = 0
    for index, candidate in enumerate(order[:SEED_EXAMINE]):
        if candidate.pt < parameters.seed_pt_min:
            break
        examined += 1
        if len(seeds) >= JETS:
            continue
        if not any(in_cone(candidate.eta, candidate.phi, order[seed].eta, order[seed].phi, parameters.cone_r2)
                   for seed in seeds):
            seeds.append(index)
    seed_limit = (examined == SEED_EXAMINE and len(seeds) < JETS and len(order) > SEED_EXAMINE
                  and order[SEED_EXAMINE].pt >= parameters.seed_pt_min)
    return seeds, examined, seed_limit


def cluster(order, seeds, parameters):
    jets = [Jet(number, 0, 0, order[index].eta, order[index].phi, 0) for number, index in enumerate(seeds)]
    for candidate in order:
        for jet in jets:
            if in_cone(candidate.eta, candidate.phi, jet.eta, jet.phi, parameters.cone_r2):
                jet.exact_pt += candidate.pt
                jet.constituents += 1
                jet.members.append(candidate)
                break
    for jet in jets:
        jet.pt = min(jet.exact_pt, PT_MAXIMUM)
    return jets


def ht_selected(jet, parameters):
    return jet.pt >= parameters.ht_jet_pt_min and abs(jet.eta) <= parameters.ht_eta_max


def event_result(kept_by_region, parameters):
    """Jets, sums and the SEED_LIMIT and SATURATE flags of one event's kept candidates.

    kept_by_region holds the kept candidates of each enabled region in
    position order, and an empty list for a disabled region.
    """
    result = EventResult()
    order = examination_order(kept_by_region)
    result.order = order
    result.kept = len(order)
    result.seeds, result.examined, result.seed_limit = choose_seeds(order, parameters)
    result.jets = cluster(order, result.seeds, parameters)
    result.sorted_jets = sorted(result.jets, key=lambda jet: (-jet.pt, jet.seed))
    saturate = any(jet.exact_pt > PT_MAXIMUM for jet in result.jets)

    met_x, met_y, clamped = missing_vector((candidate.pt, candidate.phi) for candidate in order)
    magnitude, angle, overflow = cordic(met_x, met_y)
    result.met = (met_x, met_y, magnitude, angle)
    saturate |= clamped or overflow

    selected = [jet for jet in result.jets if ht_selected(jet, parameters)]
    mht_x, mht_y, clamped = missing_vector((jet.pt, jet.phi) for jet in selected)
    magnitude, angle, overflow = cordic(mht_x, mht_y)
    result.mht = (mht_x, mht_y, magnitude, angle)
    saturate |= clamped or overflow

    scalar = sum(candidate.pt for candidate in order)
    ht = sum(jet.pt for jet in selected)
    saturate |= scalar > PT_MAXIMUM or ht > PT_MAXIMUM
    result.scalar_sum = min(scalar, PT_MAXIMUM)
    result.ht = min(ht, PT_MAXIMUM)
    result.saturate = saturate
    result.flags = (int(result.seed_limit) << FLAG_SEED_LIMIT) | (int(saturate) << FLAG_SATURATE)
    return result


# -----------------------------------------------------------------------------
# Result words
# -----------------------------------------------------------------------------

def header_word(event_id, flags, jets, kept):
    return (1 << 63) | ((kept & 0xFF) << 28) | ((flags & FLAG_MASK) << 20) | ((jets & 0xF) << 16) | (event_id & 0xFFFF)


def sums_word(magnitude, angle, scalar):
    return (magnitude & 0xFFFF) | ((angle & 0x7FF) << 16) | ((scalar & 0xFFFF) << 32)


def jet_word(jet):
    return ((jet.pt & 0xFFFF) | ((jet.eta & 0xFFF) << 16) | ((jet.phi & 0x7FF) << 28)
            | ((jet.constituents & 0xFF) << 39) | ((jet.seed & 0xF) << 47))


def frame_words(event_id, flags, result):
    words = [header_word(event_id, flags, len(result.jets), result.kept),
             sums_word(result.met[2], result.met[3], result.scalar_sum),
             sums_word(result.mht[2], result.mht[3], result.ht)]
    words += [jet_word(jet) for jet in result.sorted_jets]
    return words


# -----------------------------------------------------------------------------
# Frames and events
# -----------------------------------------------------------------------------

class Frame:
    """One link's frame, open or pending, with its findings and kept candidates."""

    def __init__(self, link, event_id, count):
        self.link = link
        self.event_id = event_id
        self.count = count
        self.open = True
        self.received = 0
        self.accepted = 0
        self.previous_pt = None
        self.flags = 0
        self.kept = []


@dataclass
class EventRecord:
    event_id: int
    close: int
    fate: str = "pending"
    flags: int = 0
    mask: int = 0
    parameters: EventParameters = None
    kept_by_region: list = None
    result: EventResult = None
    words: list = None
    end: int = None


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------

class JetModel(BlockModel):
    """Cycle model of fu_jet_top, stepped once per clock cycle.

    step(cycle, rst_n, words, apb) takes the port values of one cycle and
    returns what the outputs show in that cycle and the expected response
    of an APB transfer sampled in it, then applies the edge that ends the cycle.
    The output is (tdata, tlast, record) of the result link, or None.
    """

    latency   = LATENCY
    banks     = BANKS
    flag_mask = FLAG_MASK

    def __init__(self, sizes=None):
        BlockModel.__init__(self, sizes or Sizes())

    # Reset
    def reset_block(self):
        regions = self.sizes.regions
        self.staging = Config(regions)
        self.active = Config(regions)
        self.last_met = 0
        self.last_ht = 0
        self.store_queue = {}

    def link_count(self):
        return self.sizes.regions

    def link_present(self, link):
        return self.enabled(link)

    def no_output(self):
        return None

    # Registers as read
    def config_id(self):
        return self.sizes.regions | (self.sizes.kept << 8) | (JETS << 16) | (SEED_EXAMINE << 24)

    def region_address(self, address):
        """Region of a REGION_OFFSET or ACTIVE_OFFSET address, or None."""
        for base in (REGION_OFFSET, REGION_OFFSET + ACTIVE_OFFSET):
            if base <= address < base + 0x80:
                return (address - base) // 4
        return None

    def read_value(self, cycle, address):
        """Register value of the current cycle, or None for an address that returns PSLVERR."""
        if address & 3:
            return None
        if address == CONTROL:
            return self.enable | (self.commit_pending << 1)
        if address == STATUS:
            return self.status_value(cycle)
        simple = {STICKY: self.sticky, IRQ_ENABLE: self.irq_enable, EVENT_COUNT: self.event_count,
                  DISCARD_COUNT: self.discard_count, CONFIG_ID: self.config_id(), LAST_EVENT: self.last_event,
                  LAST_MET: self.last_met, LAST_HT: self.last_ht}
        if address in simple:
            return simple[address]
        if address in self.staging.registers:
            return self.staging.registers[address]
        if address - ACTIVE_OFFSET in self.active.registers:
            return self.active.registers[address - ACTIVE_OFFSET]
        return None

    # APB
    def unmapped_note(self, address):
        return "unmapped" if self.region_address(address) is None or address & 3 else "region"

    def is_staging(self, address):
        return address in self.staging.registers

    def value_note(self, address, data, strobes):
        merged = self.merged(address, data, strobes)
        if address == CONE_R2 and strobes & 0x3 and not CONE_R2_MINIMUM <= merged <= CONE_R2_MAXIMUM:
            return "CONE_R2 value"
        if (self.region_address(address) is not None and strobes & 0xC
                and (merged >> 16) & 0x7FF > PHI_OFFSET_MAX):
            return "PHI_OFFSET value"
        return None

    def merged(self, address, data, strobes):
        mask = strobe_mask(strobes)
        keep = self.staging.registers[address]
        return ((keep & ~mask) | (data & mask)) & self.staging.mask(address)

    def write_staging(self, address, data, strobes):
        self.staging.registers[address] = self.merged(address, data, strobes)

    # Framing, applied with the edge ending cycle
    def enabled(self, link):
        return (self.active.region_enable >> link) & 1

    def take_close(self, cycle):
        mask = self.active.region_enable
        if mask == 0 or not self.enable_history[-2]:
            return False
        enabled = [self.links[link] for link in range(self.sizes.regions) if (mask >> link) & 1]
        if not all(frame is not None and not frame.open for frame in enabled):
            return False
        identities = set(frame.event_id for frame in enabled)
        if len(identities) != 1:
            return False
        event_id = enabled[0].event_id
        frames = {}
        for link, frame in enumerate(self.links):
            if frame is None or frame.open:
                continue
            if (mask >> link) & 1 or frame.event_id == event_id:
                frames[link] = frame
                self.links[link] = None
        record = EventRecord(event_id=event_id, close=cycle - CLOSE_TAKE_OFFSET)
        self.events.append(record)
        self.closing.append((record, frames))
        return True

    def end_frame(self, cycle, frame):
        frame.open = False
        if frame.received != frame.count:
            frame.flags |= 1 << FLAG_FRAMING
            self.set_sticky(cycle + 1, FLAG_FRAMING)

    def apply_word(self, cycle, link, tdata, tlast):
        if link >= self.sizes.regions:
            return
        frame = self.links[link]
        if tdata >> 63:
            if frame is not None:
                self.framing_discard(cycle)
            frame = Frame(link, tdata & 0xFFFF, (tdata >> 19) & 0x3F)
            if (tdata >> 25) & 0x1FF & self.active.region_flag_mask:
                frame.flags |= 1 << FLAG_REGION_FLAG
                self.set_sticky(cycle + 1, FLAG_REGION_FLAG)
            self.links[link] = frame
            if tlast:
                self.end_frame(cycle, frame)
            return
        if frame is None or not frame.open:
            return
        frame.received += 1
        pt = tdata & 0xFFFF
        if frame.previous_pt is not None and pt > frame.previous_pt:
            frame.flags |= 1 << FLAG_ORDER
            self.set_sticky(cycle + 1, FLAG_ORDER)
        frame.previous_pt = pt
        if out_of_range(tdata):
            frame.flags |= 1 << FLAG_RANGE
            self.set_sticky(cycle + 1, FLAG_RANGE)
        elif frame.accepted >= FRAME_CAPACITY:
            frame.flags |= 1 << FLAG_CAPACITY
            self.set_sticky(cycle + 1, FLAG_CAPACITY)
        else:
            frame.accepted += 1
            self.store_queue.setdefault(cycle - 1 + STORE_OFFSET, []).append((frame, tdata))
        if tlast:
            self.end_frame(cycle, frame)

    def input_stage(self, cycle):
        for frame, tdata in self.store_queue.pop(cycle, []):
            if len(frame.kept) >= self.sizes.kept:
                continue
            candidate = keep_candidate(tdata, frame.link, len(frame.kept), self.active)
            if candidate is not None:
                frame.kept.append(candidate)

    # Event result
    def accept(self, record, frames):
        mask = self.active.region_enable
        flags = 0
        kept_by_region = []
        for region in range(self.sizes.regions):
            frame = frames.get(region)
            if frame is None or not (mask >> region) & 1:
                kept_by_region.append([])
                continue
            flags |= frame.flags
            kept_by_region.append(list(frame.kept))
        flags |= self.accepted_flags()
        record.mask = mask
        record.parameters = self.active.parameters()
        record.kept_by_region = kept_by_region
        record.result = event_result(kept_by_region, record.parameters)
        record.flags = flags | record.result.flags
        record.words = frame_words(record.event_id, record.flags, record.result)
        record.fate = "in flight"
        self.in_flight.append(record)
        first = record.close + LATENCY - len(record.words) + 1
        for index, word in enumerate(record.words):
            self.outputs[first + index] = (word, int(index == len(record.words) - 1), record)
        self.at_edge(record.close + LATENCY, ("emit", record))

    def emit(self, record):
        result = record.result
        self.last_event = record.event_id | (len(result.jets) << 16) | (record.flags << 20)
        self.last_met = result.met[2] | (result.met[3] << 16)
        self.last_ht = result.ht
        return record.flags & ((1 << FLAG_SEED_LIMIT) | (1 << FLAG_SATURATE))
