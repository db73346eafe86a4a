# =============================================================================
# fu_block_model.py
# Event rules shared by the block models
# =============================================================================

from dataclasses import dataclass

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------

EVENT_SPACING       = 63
CLOSE_TAKE_OFFSET   = 2
ACCEPT_OFFSET       = 3
RESET_RELEASE_EDGES = 2

FLAG_CAPACITY = 0
FLAG_RANGE    = 1
FLAG_FRAMING  = 2
FLAG_DISCARD  = 3

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------

CONTROL       = 0x000
STATUS        = 0x004
STICKY        = 0x008
IRQ_ENABLE    = 0x00C
EVENT_COUNT   = 0x010
DISCARD_COUNT = 0x014
CONFIG_ID     = 0x018
LAST_EVENT    = 0x020

CONTROL_ENABLE = 0x1
CONTROL_COMMIT = 0x2


def strobe_mask(strobes):
    mask = 0
    for byte in range(4):
        if (strobes >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------

def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def id_older(first, second):
    """First is older than second, modulo 65,536."""
    return 1 <= ((second - first) & 0xFFFF) <= 32767


def newest_pending_id(identities):
    """Newest pending ID by the datasheet's tree; identities[link] or None."""
    level = list(identities)
    if not level:
        return None
    while len(level) > 1:
        upper = []
        for index in range(0, len(level) - 1, 2):
            left, right = level[index], level[index + 1]
            if left is not None and right is not None:
                upper.append(right if id_older(left, right) else left)
            elif left is not None:
                upper.append(left)
            else:
                upper.append(right)
        if len(level) % 2:
            upper.append(level[-1])
        level = upper
    return level[0]


@dataclass
class ApbExpect:
    write: bool
    address: int
    error: int = 0
    data: int = 0
    note: str = ""


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------

class BlockModel:
    """Reset, framing, accept, commit, APB and sticky rules of a block model.

    A block's model sets latency, banks and flag_mask and gives the methods
    in which the blocks differ: reset_block, link_count, link_present,
    take_close, apply_word, input_stage, accept, emit (the sticky bits that
    an emit sets), no_output, read_value (None for an address that returns
    PSLVERR), unmapped_note, is_staging, value_note (the note of a refused
    staging write, or None) and write_staging.
    """

    latency   = None
    banks     = None
    flag_mask = None

    def __init__(self, sizes):
        self.sizes = sizes
        self.events = []
        self.release = None
        self.rst_n = 0
        self.reset_stages = [0] * RESET_RELEASE_EDGES
        self.reset_state()

    # Reset
    def reset_state(self):
        for record in getattr(self, "in_flight", []):
            record.fate = "reset"
        for record, _ in getattr(self, "closing", []):
            record.fate = "reset"
        self.enable = 0
        self.enable_history = [0, 0, 0]
        self.enable_set_edge = None
        self.commit_pending = 0
        self.fill_bank = 0
        self.sticky = 0
        self.irq_enable = 0
        self.event_count = 0
        self.discard_count = 0
        self.last_event = 0
        self.links = [None] * self.link_count()
        self.previous_words = {}
        self.closing = []
        self.in_flight = []
        self.outputs = {}
        self.edge_actions = {}
        self.last_accepted_close = None
        self.framing_since_accept = 0
        self.discard_since_accept = 0
        self.commit_request = False
        self.sticky_clear = 0
        self.reset_block()

    def active_logic(self, cycle):
        return self.rst_n == 1 and self.release is not None and cycle >= self.release

    def active_next(self):
        """The logic is out of reset in the cycle after the last one stepped."""
        return self.reset_stages[0] == 1

    # Scheduling of edge effects
    def at_edge(self, cycle, action):
        self.edge_actions.setdefault(cycle, []).append(action)

    def set_sticky(self, cycle, bit):
        self.at_edge(cycle, ("sticky", 1 << bit))

    # Registers as read
    def in_flight_at(self, cycle):
        return any(record.close + ACCEPT_OFFSET < cycle <= record.close + self.latency for record in self.in_flight)

    def idle(self, cycle):
        return (self.enable == 0 and not any(self.enable_history)
                and (cycle is None or not self.in_flight_at(cycle)))

    def status_value(self, cycle):
        empty = 1 if cycle is None else int(not self.in_flight_at(cycle))
        return self.commit_pending | (empty << 1) | (int(self.idle(cycle)) << 2) | (self.fill_bank << 3)

    def irq(self):
        return int((self.sticky & self.irq_enable & self.flag_mask) != 0)

    # APB
    def apb_expect(self, cycle, write, address, data, strobes):
        """Expected response of a transfer taken in cycle and its write, if any."""
        expect = ApbExpect(write=write, address=address)
        value = self.read_value(cycle, address)
        if value is None:
            expect.error = 1
            expect.note = self.unmapped_note(address)
            return expect, None
        if not write:
            expect.data = value
            return expect, None
        if self.is_staging(address):
            if self.commit_pending:
                expect.error = 1
                expect.note = "commit pending"
                return expect, None
            note = self.value_note(address, data, strobes)
            if note is not None:
                expect.error = 1
                expect.note = note
                return expect, None
        return expect, (address, data, strobes)

    def apply_write(self, cycle, address, data, strobes):
        if self.is_staging(address):
            self.write_staging(address, data, strobes)
        elif address == CONTROL and strobes & 1:
            if data & CONTROL_COMMIT:
                self.commit_request = True
            enable = data & CONTROL_ENABLE
            if enable and not self.enable:
                self.enable_set_edge = cycle + 1
            self.enable = enable
        elif address == STICKY and strobes & 1:
            self.sticky_clear |= data & self.flag_mask
        elif address == IRQ_ENABLE and strobes & 1:
            self.irq_enable = data & self.flag_mask

    # Input framing, applied with the edge ending cycle
    def framing_discard(self, cycle):
        self.framing_since_accept = 1
        self.set_sticky(cycle + 1, FLAG_FRAMING)

    def older_discards(self, cycle):
        pending = [frame.event_id if frame is not None and not frame.open and self.link_present(link) else None
                   for link, frame in enumerate(self.links)]
        present = [identity for identity in pending if identity is not None]
        if len(set(present)) <= 1:
            return
        newest = newest_pending_id(pending)
        for link, identity in enumerate(pending):
            if identity is not None and id_older(identity, newest):
                self.links[link] = None
                self.framing_discard(cycle)

    def input_edge(self, cycle):
        words = self.previous_words
        if self.enable_set_edge == cycle:
            self.enable_set_edge = None
            self.links = [None] * self.link_count()
            return
        if not self.take_close(cycle):
            self.older_discards(cycle)
        for link in sorted(words):
            tdata, tlast = words[link]
            self.apply_word(cycle, link, tdata, tlast)

    # Close accept
    def accept_edge(self, cycle):
        accepted = False
        due = [entry for entry in self.closing if entry[0].close + ACCEPT_OFFSET == cycle]
        self.closing = [entry for entry in self.closing if entry[0].close + ACCEPT_OFFSET != cycle]
        for record, frames in due:
            if self.last_accepted_close is not None and record.close - self.last_accepted_close < EVENT_SPACING:
                record.fate = "discarded"
                record.end = cycle
                self.discard_since_accept = 1
                self.at_edge(cycle + 1, ("discard",))
                continue
            accepted = True
            self.last_accepted_close = record.close
            self.fill_bank = (self.fill_bank + 1) % self.banks
            self.accept(record, frames)
        return accepted

    def accepted_flags(self):
        """FRAMING and DISCARD of the closes since the last accept, cleared for the next."""
        flags = (self.framing_since_accept << FLAG_FRAMING) | (self.discard_since_accept << FLAG_DISCARD)
        self.framing_since_accept = 0
        self.discard_since_accept = 0
        return flags

    # Edge effects on registers
    def register_edge(self, cycle):
        sets = 0
        for action in self.edge_actions.pop(cycle, []):
            kind = action[0]
            if kind == "sticky":
                sets |= action[1]
            elif kind == "discard":
                sets |= 1 << FLAG_DISCARD
                self.discard_count = (self.discard_count + 1) & 0xFFFFFFFF
            elif kind == "emit":
                record = action[1]
                self.in_flight.remove(record)
                record.fate = "emitted"
                record.end = cycle
                self.event_count = (self.event_count + 1) & 0xFFFFFFFF
                sets |= self.emit(record)
        self.sticky = ((self.sticky & ~self.sticky_clear) | sets) & self.flag_mask

    # One cycle
    def step(self, cycle, rst_n, words, apb=None):
        """Port values of cycle in, expected outputs of cycle out.

        words: {link: (tdata, tlast)} of the input links with tvalid high
        apb:   (write, address, data, strobes) of a transfer taken in its
               first access cycle, which is this one
        Returns (outputs, irq, apb_expect), outputs as the block gives them;
        apb_expect is None when no transfer may be taken in this cycle.
        """
        # Both edges of rst_n pass the synchronizer's stages, so the logic is
        # in reset in cycle k when rst_n was sampled low at edge k - 2.
        synchronized = self.reset_stages[0]
        self.reset_stages = self.reset_stages[1:] + [rst_n]
        if synchronized == 0:
            self.reset_state()
            self.rst_n = 0
            self.release = None
            return self.no_output(), 0, None
        if self.rst_n == 0:
            self.rst_n = 1
            self.release = cycle

        outputs = self.outputs.pop(cycle, self.no_output())
        irq = self.irq()
        expect = None
        write = None
        if apb is not None:
            expect, write = self.apb_expect(cycle, *apb)

        # Edge ending cycle
        self.commit_request = False
        self.sticky_clear = 0
        idle = self.idle(cycle)
        pending = self.commit_pending
        self.input_stage(cycle)
        self.input_edge(cycle)
        accepted = self.accept_edge(cycle)
        if pending and (accepted or idle):
            self.active = self.staging.copy()
            self.commit_pending = 0
        enable_before = self.enable
        if write is not None:
            self.apply_write(cycle, *write)
        # A second request while one is pending has no further effect, even
        # when the pending one applies with this edge.
        if self.commit_request and not pending:
            self.commit_pending = 1
        self.register_edge(cycle)
        self.enable_history = self.enable_history[1:] + [enable_before]
        self.previous_words = dict(words) if words else {}
        return outputs, irq, expect
