# =============================================================================
# fu_vtx_model.py
# Bit-exact cycle model of the vertex finder
# =============================================================================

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

LATENCY     = 84
HIST_OFFSET = 3
BANKS       = 2

BINS             = 256
BIN_OFFSET       = 512
PARTIAL_MAXIMUM  = 4095
WINDOW_MAXIMUM   = 4
SUM_MASK         = (1 << 19) - 1
Z0_MAXIMUM       = 511
CENTROID_ORIGIN  = 4084
RECIPROCAL_SHIFT = 10
COORD_RESERVED   = 0x200
RESERVED_MASK    = ((1 << 13) - 1) << 50

FLAG_HIST_SATURATE = 4
FLAG_NO_VERTEX     = 5
FLAG_BITS          = 6
FLAG_MASK          = (1 << FLAG_BITS) - 1

FLAG_NAMES = ("CAPACITY", "RANGE", "FRAMING", "DISCARD", "HIST_SATURATE", "NO_VERTEX")

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------

LAST_VERTEX        = 0x024
LAST_SUM0          = 0x028
LAST_SUM1          = 0x02C
TRACK_SELECT       = 0x040
PT_CAP             = 0x044
WINDOW             = 0x048
VERTEX_MIN_SUM     = 0x04C
OUTPUT_MODE        = 0x050
ACTIVE_OFFSET      = 0x040
ACTIVE_SELECT      = 0x080
ACTIVE_PT_CAP      = 0x084
ACTIVE_WINDOW      = 0x088
ACTIVE_MIN_SUM     = 0x08C
ACTIVE_OUTPUT_MODE = 0x090

STAGING_RESET = {
    TRACK_SELECT:   0x00000000,
    PT_CAP:         0x0000FFFF,
    WINDOW:         0x00000003,
    VERTEX_MIN_SUM: 0x00000001,
    OUTPUT_MODE:    0x00000000,
}

REGISTER_NAMES = {
    CONTROL: "CONTROL", STATUS: "STATUS", STICKY: "STICKY", IRQ_ENABLE: "IRQ_ENABLE",
    EVENT_COUNT: "EVENT_COUNT", DISCARD_COUNT: "DISCARD_COUNT", CONFIG_ID: "CONFIG_ID",
    LAST_EVENT: "LAST_EVENT", LAST_VERTEX: "LAST_VERTEX", LAST_SUM0: "LAST_SUM0", LAST_SUM1: "LAST_SUM1",
    TRACK_SELECT: "TRACK_SELECT", PT_CAP: "PT_CAP", WINDOW: "WINDOW", VERTEX_MIN_SUM: "VERTEX_MIN_SUM",
    OUTPUT_MODE: "OUTPUT_MODE", ACTIVE_SELECT: "ACTIVE_SELECT", ACTIVE_PT_CAP: "ACTIVE_PT_CAP",
    ACTIVE_WINDOW: "ACTIVE_WINDOW", ACTIVE_MIN_SUM: "ACTIVE_MIN_SUM", ACTIVE_OUTPUT_MODE: "ACTIVE_OUTPUT_MODE",
}


def staging_mask(address, output_links):
    if address == TRACK_SELECT:
        return 0xFFFF000F
    if address == PT_CAP:
        return 0x0000FFFF
    if address == WINDOW:
        return 0x00000007
    if address == VERTEX_MIN_SUM:
        return SUM_MASK
    if address == OUTPUT_MODE:
        return (1 << (2 * output_links)) - 1
    raise KeyError(address)


# -----------------------------------------------------------------------------
# Sizes and configuration
# -----------------------------------------------------------------------------

@dataclass
class Sizes:
    track_links: int = 18
    link_tracks: int = 48
    output_links: int = 3


@dataclass
class Config:
    """One copy of the configuration fields, held as register values."""
    registers: dict = field(default_factory=lambda: dict(STAGING_RESET))

    def copy(self):
        return Config(dict(self.registers))

    @property
    def quality_min(self):
        return self.registers[TRACK_SELECT] & 0xF

    @property
    def pt_min(self):
        return (self.registers[TRACK_SELECT] >> 16) & 0xFFFF

    @property
    def pt_cap(self):
        return self.registers[PT_CAP] & 0xFFFF

    @property
    def window(self):
        return self.registers[WINDOW] & 0x7

    @property
    def vertex_min_sum(self):
        return self.registers[VERTEX_MIN_SUM] & SUM_MASK

    def output_mode(self, link):
        return (self.registers[OUTPUT_MODE] >> (2 * link)) & 3


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------

def reciprocal_entry(index):
    # floor(2^24 / (2i + 513) + 0.5), in integers
    denominator = 2 * index + 513
    return (2 * (1 << 24) + denominator) // (2 * denominator)


RECIPROCAL = tuple(reciprocal_entry(index) for index in range(256))


def track_fields(word):
    return {
        "pt":       word & 0xFFFF,
        "eta":      (word >> 16) & 0x3FF,
        "phi":      (word >> 26) & 0x3FF,
        "z0":       (word >> 36) & 0x3FF,
        "quality":  (word >> 46) & 0xF,
        "reserved": (word >> 50) & 0x1FFF,
    }


def out_of_range(word):
    fields = track_fields(word)
    return (fields["reserved"] != 0 or fields["eta"] == COORD_RESERVED or fields["phi"] == COORD_RESERVED
            or fields["z0"] == COORD_RESERVED)


def track_bin(word):
    return (signed((word >> 36) & 0x3FF, 10) + BIN_OFFSET) >> 2


def track_weight(word, config):
    """Weight of a kept track word under config, or None when not selected."""
    fields = track_fields(word)
    if fields["quality"] < config.quality_min or fields["pt"] < config.pt_min:
        return None
    return min(fields["pt"], config.pt_cap) >> 1


def window_sums(histogram, width):
    return [sum(histogram[position:position + width]) for position in range(BINS - width + 1)]


def find_peaks(histogram, width, minimum):
    """Every peak position with its window sum."""
    sums = window_sums(histogram, width)
    last = BINS - width

    def at(position):
        return sums[position] if 0 <= position <= last else 0

    threshold = max(minimum, 1)
    peaks = []
    for position in range(last + 1):
        value = sums[position]
        if value < threshold:
            continue
        if all(value > at(position - step) for step in range(1, width + 1)) and \
                all(value >= at(position + step) for step in range(1, width + 1)):
            peaks.append((position, value))
    return peaks


def top_two(peaks):
    ordered = sorted(peaks, key=lambda peak: (-peak[1], peak[0]))
    return ordered[:2]


def msb(value):
    return value.bit_length() - 1


def centroid(histogram, position, width):
    """Integer z0 of a window by the datasheet's rule."""
    bins = histogram[position:position + width]
    total = sum(bins)
    moment = sum(index * value for index, value in enumerate(bins))
    exponent = msb(total)
    normalised = total << (8 - exponent) if exponent <= 8 else total >> (exponent - 8)
    reciprocal = RECIPROCAL[normalised - 256]
    fraction = (moment * reciprocal) >> (exponent + RECIPROCAL_SHIFT)
    z8 = 32 * position - CENTROID_ORIGIN + fraction
    z = (z8 + 4) >> 3
    return max(-Z0_MAXIMUM, min(Z0_MAXIMUM, z))


@dataclass
class VertexResult:
    valid: tuple = (0, 0)
    position: tuple = (None, None)
    sums: tuple = (0, 0)
    z0: tuple = (0, 0)


def find_vertices(histogram, width, minimum):
    result = VertexResult()
    chosen = top_two(find_peaks(histogram, width, minimum))
    valid, positions, sums, z0 = [0, 0], [None, None], [0, 0], [0, 0]
    for index, (position, total) in enumerate(chosen):
        valid[index] = 1
        positions[index] = position
        sums[index] = total
        z0[index] = centroid(histogram, position, width)
    result.valid, result.position, result.sums, result.z0 = tuple(valid), tuple(positions), tuple(sums), tuple(z0)
    return result


def vertex_word(result):
    return ((result.z0[0] & 0x3FF) | (result.valid[0] << 10)
            | ((result.z0[1] & 0x3FF) << 16) | (result.valid[1] << 26))


def header_word(event_id, mode, flags, sum0, sum1):
    return ((1 << 63) | ((sum1 & SUM_MASK) << 43) | ((sum0 & SUM_MASK) << 24)
            | ((flags & FLAG_MASK) << 18) | ((mode & 3) << 16) | (event_id & 0xFFFF))


# -----------------------------------------------------------------------------
# Frames and events
# -----------------------------------------------------------------------------

class Frame:
    """One link's frame, open or pending, with its partial histogram."""

    def __init__(self, link, event_id, start):
        self.link = link
        self.event_id = event_id
        self.start = start
        self.open = True
        self.kept = 0
        self.flags = 0
        self.histogram = [0] * BINS
        self.saturated = False

    def add(self, bin_index, weight):
        total = self.histogram[bin_index] + weight
        if total > PARTIAL_MAXIMUM:
            self.histogram[bin_index] = PARTIAL_MAXIMUM
            self.saturated = True
        else:
            self.histogram[bin_index] = total


@dataclass
class EventRecord:
    event_id: int
    close: int
    fate: str = "pending"
    flags: int = 0
    result: VertexResult = None
    histogram: list = None
    window: int = 0
    vertex_min_sum: int = 0
    modes: tuple = ()
    words: dict = None
    end: int = None


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------

class VtxModel(BlockModel):
    """Cycle model of fu_vtx_top, stepped once per clock cycle.

    step(cycle, rst_n, words, apb) takes the port values of one cycle and
    returns what the outputs show in that cycle and the expected response
    of an APB transfer decided in it, then applies the edge that ends the cycle.
    The outputs map an output link to (tdata, tlast, record).
    """

    latency   = LATENCY
    banks     = BANKS
    flag_mask = FLAG_MASK

    def __init__(self, sizes=None):
        BlockModel.__init__(self, sizes or Sizes())

    # Reset
    def reset_block(self):
        self.staging = Config()
        self.active = Config()
        self.last_vertex = 0
        self.last_sum0 = 0
        self.last_sum1 = 0
        self.hist_queue = {}

    def link_count(self):
        return self.sizes.track_links

    def link_present(self, link):
        return True

    def no_output(self):
        return {}

    # Registers as read
    def register_values(self, cycle):
        values = {
            CONTROL:       self.enable | (self.commit_pending << 1),
            STATUS:        self.status_value(cycle),
            STICKY:        self.sticky,
            IRQ_ENABLE:    self.irq_enable,
            EVENT_COUNT:   self.event_count,
            DISCARD_COUNT: self.discard_count,
            CONFIG_ID:     (self.sizes.track_links | (self.sizes.link_tracks << 8)
                            | (self.sizes.output_links << 16)),
            LAST_EVENT:    self.last_event,
            LAST_VERTEX:   self.last_vertex,
            LAST_SUM0:     self.last_sum0,
            LAST_SUM1:     self.last_sum1,
        }
        for address in STAGING_RESET:
            values[address] = self.staging.registers[address]
            values[address + ACTIVE_OFFSET] = self.active.registers[address]
        return values

    def read_value(self, cycle, address):
        values = self.register_values(cycle)
        if address & 3 or address not in values:
            return None
        return values[address]

    # APB
    def unmapped_note(self, address):
        return "unmapped"

    def is_staging(self, address):
        return address in STAGING_RESET

    def value_note(self, address, data, strobes):
        if address == WINDOW and strobes & 1 and (data & 7) not in (1, 2, 3, 4):
            return "window value"
        return None

    def write_staging(self, address, data, strobes):
        mask = strobe_mask(strobes)
        keep = self.staging.registers[address]
        written = (keep & ~mask) | (data & mask)
        self.staging.registers[address] = written & staging_mask(address, self.sizes.output_links)

    # Input framing, applied with the edge ending cycle
    def take_close(self, cycle):
        frames = self.links
        if not all(frame is not None and not frame.open for frame in frames):
            return False
        identities = set(frame.event_id for frame in frames)
        if len(identities) != 1:
            return False
        if not self.enable_history[-2]:
            return False
        close = cycle - CLOSE_TAKE_OFFSET
        record = EventRecord(event_id=frames[0].event_id, close=close)
        self.events.append(record)
        self.closing.append((record, list(frames)))
        self.links = [None] * self.sizes.track_links
        return True

    def apply_word(self, cycle, link, tdata, tlast):
        frame = self.links[link]
        if tdata >> 63:
            if frame is not None:
                self.framing_discard(cycle)
            frame = Frame(link, tdata & 0xFFFF, cycle - 1)
            frame.open = not tlast
            self.links[link] = frame
            return
        if frame is None or not frame.open:
            return
        if out_of_range(tdata):
            frame.flags |= 1 << FLAG_RANGE
            self.set_sticky(cycle + 1, FLAG_RANGE)
        elif frame.kept >= self.sizes.link_tracks:
            frame.flags |= 1 << FLAG_CAPACITY
            self.set_sticky(cycle + 1, FLAG_CAPACITY)
        else:
            frame.kept += 1
            self.hist_queue.setdefault(cycle - 1 + HIST_OFFSET, []).append((frame, tdata))
        if tlast:
            frame.open = False

    def input_stage(self, cycle):
        for frame, tdata in self.hist_queue.pop(cycle, []):
            weight = track_weight(tdata, self.active)
            if weight is not None:
                frame.add(track_bin(tdata), weight)

    # Event result
    def accept(self, record, frames):
        histogram = [sum(frame.histogram[index] for frame in frames) for index in range(BINS)]
        flags = 0
        for frame in frames:
            flags |= frame.flags
            if frame.saturated:
                flags |= 1 << FLAG_HIST_SATURATE
        flags |= self.accepted_flags()
        record.window = self.active.window
        record.vertex_min_sum = self.active.vertex_min_sum
        record.modes = tuple(self.active.output_mode(link) for link in range(self.sizes.output_links))
        record.histogram = histogram
        record.result = find_vertices(histogram, record.window, record.vertex_min_sum)
        if not record.result.valid[0]:
            flags |= 1 << FLAG_NO_VERTEX
        record.flags = flags
        vertex = vertex_word(record.result)
        record.words = {}
        for link, mode in enumerate(record.modes):
            header = header_word(record.event_id, mode, flags, *record.result.sums)
            record.words[link] = (header, vertex)
        record.fate = "in flight"
        self.in_flight.append(record)
        header_cycle = record.close + LATENCY - 1
        for link in range(self.sizes.output_links):
            self.outputs.setdefault(header_cycle, {})[link] = (record.words[link][0], 0, record)
            self.outputs.setdefault(header_cycle + 1, {})[link] = (record.words[link][1], 1, record)
        self.at_edge(record.close + LATENCY, ("emit", record))

    def emit(self, record):
        self.last_event = record.event_id | (record.flags << 16)
        self.last_vertex = vertex_word(record.result)
        self.last_sum0 = record.result.sums[0]
        self.last_sum1 = record.result.sums[1]
        return record.flags & ((1 << FLAG_HIST_SATURATE) | (1 << FLAG_NO_VERTEX))
